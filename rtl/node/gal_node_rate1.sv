module gal_node_rate1
  import gal_pkg::*;
#(
    localparam int unsigned MagW = LlrW - 1,
    localparam int unsigned FlipMax = (ListMax > 1) ? ListMax - 1 : 1
) (
    input  logic [NodeMax-1:0][      MagW-1:0] prep_mag,
    input  logic [NodeMax-1:0][NodeLogMax-1:0] prep_rank,
    input  logic [NodeMax-1:0]                 prep_least,
    input  logic [  LogNW-1:0]                 level,
    output logic [FlipMax-1:0][NodeLogMax-1:0] flip_pos,
    output logic [FlipMax-1:0][      MagW-1:0] flip_mag,
    output logic [   MagW-1:0]                 least_mag
);

  // flip order: the index of rank t is flipped in step t
  always_comb begin
    least_mag = '0;
    for (int k = 0; k < NodeMax; k++) begin
      if (prep_least[k]) begin
        least_mag = least_mag | prep_mag[k];
      end
    end

    flip_pos = '0;
    flip_mag = '0;
    for (int step = 0; step < FlipMax; step++) begin
      for (int k = 0; k < NodeMax; k++) begin
        if (k < (1 << level) && prep_rank[k] == NodeLogMax'(step)) begin
          flip_pos[step] = flip_pos[step] | NodeLogMax'(k);
          flip_mag[step] = flip_mag[step] | prep_mag[k];
        end
      end
    end
  end

endmodule
