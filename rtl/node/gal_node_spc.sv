module gal_node_spc
  import gal_pkg::*;
#(
    localparam int unsigned MagW = LlrW - 1,
    localparam int unsigned LaneMax = 4,
    localparam int unsigned FlipMax = (ListMax > 1) ? ListMax - 1 : 1,
    localparam int unsigned MetricW = LlrW + NodeLogMax,
    localparam int unsigned CountW = $clog2(CandPerPath + 1)
) (
    input  logic                                                              clk,
    input  logic                                                              load,
    input  logic                                                              load_word,
    input  gal_node_class_e                                                   node_class,
    input  logic            [      LogNW-1:0]                                 level,
    input  logic                                                              list_multi,
    input  logic            [    NodeMax-1:0][      MagW-1:0]                 prep_mag,
    input  logic            [    NodeMax-1:0]                                 prep_hard,
    input  logic            [    NodeMax-1:0][NodeLogMax-1:0]                 prep_rank,
    input  logic            [    NodeMax-1:0][NodeLogMax-1:0]                 prep_rank2,
    input  logic            [    NodeMax-1:0][NodeLogMax-1:0]                 prep_rank4,
    output logic            [    LaneMax-1:0][NodeLogMax-1:0]                 spc_least_pos,
    output logic            [    LaneMax-1:0][      MagW-1:0]                 spc_least_mag,
    output logic            [    LaneMax-1:0]                                 spc_least_hard,
    output logic            [    LaneMax-1:0][   FlipMax-1:0][NodeLogMax-1:0] spc_flip_pos,
    output logic            [    LaneMax-1:0][   FlipMax-1:0][      MagW-1:0] spc_flip_mag,
    output logic            [CandPerPath-1:0][   NodeMax-1:0]                 spc_word,
    output logic            [CandPerPath-1:0][   MetricW-1:0]                 spc_metric,
    output logic            [     CountW-1:0]                                 spc_count
);

  logic [1:0] lane_mask;
  logic [NodeMax-1:0][NodeLogMax-1:0] lane_rank;
  logic [NodeMax-1:0] used;
  logic [LaneMax-1:0][NodeLogMax-1:0] least_pos;
  logic [LaneMax-1:0][MagW-1:0] least_mag;
  logic [LaneMax-1:0] least_hard;
  logic [LaneMax-1:0] parity;
  logic [LaneMax-1:0][FlipMax-1:0][NodeLogMax-1:0] flip_pos;
  logic [LaneMax-1:0][FlipMax-1:0][MagW-1:0] flip_mag;
  logic [1:0][MetricW-1:0] cost;
  logic [1:0][NodeMax-1:0] wagner;
  logic best_parity;
  logic [CandPerPath-1:0][NodeMax-1:0] word;
  logic [CandPerPath-1:0][MetricW-1:0] metric;
  logic [CountW-1:0] count;
  logic [MetricW-1:0] pair_metric;
  logic [1:0][MetricW-1:0] pair_increment;
  logic [NodeMax-1:0] pair_flip;

  // lanes k mod P, with P = 1, 2 or 4
  always_comb begin
    case (node_class)
      NODE_TYPE3: begin
        lane_mask = 2'b01;
        lane_rank = prep_rank2;
      end
      NODE_TYPE4: begin
        lane_mask = 2'b11;
        lane_rank = prep_rank4;
      end
      default: begin
        lane_mask = 2'b00;
        lane_rank = prep_rank;
      end
    endcase
    for (int k = 0; k < NodeMax; k++) begin
      used[k] = (level > LogNW'(NodeLogMax)) || (k < (1 << level));
    end
  end

  // least reliable index of each lane and the lane's flip list after it
  always_comb begin
    least_pos = '0;
    least_mag = '0;
    least_hard = '0;
    parity = '0;
    flip_pos = '0;
    flip_mag = '0;
    for (int k = 0; k < NodeMax; k++) begin
      if (used[k]) begin
        for (int r = 0; r < LaneMax; r++) begin
          if ((k[1:0] & lane_mask) == (r[1:0] & lane_mask) && (r[1:0] & ~lane_mask) == 2'b00) begin
            parity[r] = parity[r] ^ prep_hard[k];
            if (lane_rank[k] == '0) begin
              least_pos[r]  = least_pos[r] | NodeLogMax'(k);
              least_mag[r]  = least_mag[r] | prep_mag[k];
              least_hard[r] = least_hard[r] | prep_hard[k];
            end
            for (int entry = 0; entry < FlipMax; entry++) begin
              if (lane_rank[k] == NodeLogMax'(entry + 1)) begin
                flip_pos[r][entry] = flip_pos[r][entry] | NodeLogMax'(k);
                flip_mag[r][entry] = flip_mag[r][entry] | prep_mag[k];
              end
            end
          end
        end
      end
    end
  end

  // The lane tables are registered first, and the codewords and metrics are built from them in
  // the next cycle. The class terms are registered too, so that the second cycle does not wait
  // for the command's fanout.
  logic [LaneMax-1:0] parity_q;
  logic [LaneMax-1:0] lane_live_q;
  logic [NodeMax-1:0] hard_q;
  logic type4_q;

  always_ff @(posedge clk) begin
    if (load) begin
      spc_least_pos  <= least_pos;
      spc_least_mag  <= least_mag;
      spc_least_hard <= least_hard;
      spc_flip_pos   <= flip_pos;
      spc_flip_mag   <= flip_mag;
      parity_q       <= parity;
      for (int r = 0; r < LaneMax; r++) begin
        lane_live_q[r] <= (r[1:0] & ~lane_mask) == 2'b00;
      end
      hard_q  <= prep_hard & used;
      type4_q <= node_class == NODE_TYPE4;
    end
  end

  // Wagner codewords for both common parities, and the best parity for TYPE4
  logic [1:0][LaneMax-1:0][MetricW-1:0] cost_term;
  logic [1:0][MetricW-1:0] cost_pair;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      wagner[q] = hard_q;
      for (int r = 0; r < LaneMax; r++) begin
        cost_term[q][r] = '0;
        if (lane_live_q[r] && parity_q[r] != q[0]) begin
          cost_term[q][r] = MetricW'(spc_least_mag[r]);
          wagner[q][spc_least_pos[r]] = !wagner[q][spc_least_pos[r]];
        end
      end
      cost[q] = (cost_term[q][0] + cost_term[q][1]) + (cost_term[q][2] + cost_term[q][3]);
    end
    best_parity = type4_q && (cost[1] < cost[0]);
  end

  // step 0: each Wagner codeword and its first pair flip (lane 0, entry 0)
  always_comb begin
    pair_flip = '0;
    pair_flip[spc_flip_pos[0][0]] = 1'b1;
    pair_flip[spc_least_pos[0]] = 1'b1;
    pair_metric = MetricW'(spc_flip_mag[0][0]);
    for (int q = 0; q < 2; q++) begin
      if (parity_q[0] == q[0]) begin
        pair_increment[q] = pair_metric + MetricW'(spc_least_mag[0]);
      end else begin
        pair_increment[q] = pair_metric - MetricW'(spc_least_mag[0]);
      end
      cost_pair[q] = cost[q] + pair_increment[q];
    end
    word[0] = wagner[best_parity];
    metric[0] = cost[best_parity];
    word[1] = wagner[best_parity] ^ pair_flip;
    metric[1] = cost_pair[best_parity];
    word[2] = wagner[!best_parity];
    metric[2] = cost[!best_parity];
    word[3] = wagner[!best_parity] ^ pair_flip;
    metric[3] = cost_pair[!best_parity];
    count = CountW'(1);
    if (list_multi) begin
      count = type4_q ? CountW'(4) : CountW'(2);
    end
  end

  always_ff @(posedge clk) begin
    if (load_word) begin
      spc_word   <= word;
      spc_metric <= metric;
      spc_count  <= count;
    end
  end

endmodule
