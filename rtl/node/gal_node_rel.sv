module gal_node_rel
  import gal_pkg::*;
#(
    localparam int unsigned SumW = LlrW - 1 + FgLogWidth
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       node_first_beat,
    input  logic                                       prep_valid,
    input  logic                                       prep_last,
    input  logic            [   ListMax-1:0][SumW-1:0] prep_mag_sum,
    input  logic                                       issue_first,
    input  gal_node_class_e                            node_class,
    input  logic            [     LogNW-1:0]           level,
    input  logic            [DecLogNMax-1:0]           bit_base,
    output logic                                       node_crc_rel_valid,
    output gal_node_rel_t                              node_crc_rel
);

  localparam int unsigned WideW = RelW + NodeLogMax;

  // the magnitude sum of the node llrs, weighted by the frozen share of the node, in three
  // stages behind the first step

  logic [ListMax-1:0][RelW-1:0] sum_q;
  logic [ListMax-1:0][RelW-1:0] total_q;
  logic [ListMax-1:0][WideW-1:0] whole_q;
  logic [ListMax-1:0][WideW-1:0] part_q;
  logic sub_q;
  logic [LogNW-1:0] shift_q;
  logic [1:0] stage_valid_q;
  logic [ListMax-1:0][WideW-1:0] scaled;

  // rate-0 nodes above the f/g width arrive in several beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (node_first_beat) begin
      sum_q <= '0;
    end else if (prep_valid && !prep_last) begin
      for (int slot = 0; slot < ListMax; slot++) begin
        sum_q[slot] <= sum_q[slot] + RelW'(prep_mag_sum[slot]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      node_crc_rel_valid <= 1'b0;
    end else begin
      stage_valid_q <= {stage_valid_q[0], issue_first};
      node_crc_rel_valid <= stage_valid_q[1];
    end
  end

  // total
  always_ff @(posedge clk) begin
    if (issue_first) begin
      for (int slot = 0; slot < ListMax; slot++) begin
        total_q[slot] <= sum_q[slot] + RelW'(prep_mag_sum[slot]);
      end
    end
  end

  // frozen count times the total, as the node size times the total less a small multiple
  always_ff @(posedge clk) begin
    if (stage_valid_q[0]) begin
      sub_q   <= 1'b0;
      shift_q <= level;
      for (int slot = 0; slot < ListMax; slot++) begin
        whole_q[slot] <= WideW'(total_q[slot]) << level;
        case (node_class)
          NODE_RATE0, NODE_REP, NODE_SPC: part_q[slot] <= WideW'(total_q[slot]);
          NODE_TYPE1, NODE_TYPE3: part_q[slot] <= WideW'(total_q[slot]) << 1;
          NODE_TYPE2, NODE_TYPE4:
          part_q[slot] <= WideW'(total_q[slot]) + (WideW'(total_q[slot]) << 1);
          NODE_TYPE5: part_q[slot] <= WideW'(total_q[slot]) << 2;
          default: part_q[slot] <= '0;
        endcase
      end
      case (node_class)
        NODE_REP, NODE_TYPE1, NODE_TYPE2, NODE_TYPE5: sub_q <= 1'b1;
        NODE_RATE0: shift_q <= '0;
        default: ;
      endcase
    end
  end

  always_comb begin
    for (int slot = 0; slot < ListMax; slot++) begin
      scaled[slot] = sub_q ? whole_q[slot] - part_q[slot] : part_q[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      for (int slot = 0; slot < ListMax; slot++) begin
        node_crc_rel.rel[slot] <= RelW'(scaled[slot] >> shift_q);
      end
      node_crc_rel.decided <= DecidedW'(bit_base) + (DecidedW'(1) << level);
    end
  end

endmodule
