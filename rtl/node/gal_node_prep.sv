module gal_node_prep
  import gal_pkg::*;
#(
    localparam int unsigned MagW = LlrW - 1,
    localparam int unsigned SumW = MagW + FgLogWidth,
    localparam int unsigned LaneMax = 8,
    localparam int unsigned LaneSumW = LlrW + 2,
    localparam int unsigned GroupMax = 8,
    localparam int unsigned GroupW = MagW + $clog2(FgWidth / GroupMax)
) (
    input  logic                               clk,
    input  logic                               beat_valid,
    input  logic                               second_load,
    input  logic [FgWidth-1:0][      LlrW-1:0] beat_llr,
    input  logic [  LogNW-1:0]                 level,
    output logic [NodeMax-1:0][      MagW-1:0] prep_mag,
    output logic [NodeMax-1:0]                 prep_hard,
    output logic [NodeMax-1:0][NodeLogMax-1:0] prep_rank,
    output logic [NodeMax-1:0][NodeLogMax-1:0] prep_rank2,
    output logic [NodeMax-1:0][NodeLogMax-1:0] prep_rank4,
    output logic [NodeMax-1:0][NodeLogMax-1:0] prep_rank_q,
    output logic [NodeMax-1:0]                 prep_least_q,
    output logic [   SumW-1:0]                 prep_neg_sum,
    output logic [   SumW-1:0]                 prep_mag_sum,
    output logic [LaneMax-1:0][  LaneSumW-1:0] prep_lane_zero,
    output logic [LaneMax-1:0][  LaneSumW-1:0] prep_lane_one
);

  // balanced adder trees, so the depth does not grow with the operand count
  function automatic logic [GroupW-1:0] group_tree(
      input logic [FgWidth/GroupMax-1:0][MagW-1:0] terms);
    logic [FgWidth/GroupMax-1:0][GroupW-1:0] level_sum;
    for (int i = 0; i < FgWidth / GroupMax; i++) begin
      level_sum[i] = GroupW'(terms[i]);
    end
    for (int width = FgWidth / GroupMax / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level_sum[i] = level_sum[2*i] + level_sum[2*i+1];
      end
    end
    return level_sum[0];
  endfunction

  function automatic logic [SumW-1:0] sum_tree(input logic [GroupMax-1:0][GroupW-1:0] terms);
    logic [GroupMax-1:0][SumW-1:0] level_sum;
    for (int i = 0; i < GroupMax; i++) begin
      level_sum[i] = SumW'(terms[i]);
    end
    for (int width = GroupMax / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level_sum[i] = level_sum[2*i] + level_sum[2*i+1];
      end
    end
    return level_sum[0];
  endfunction

  function automatic logic [NodeLogMax:0] count_tree(input logic [NodeMax-1:0] bits);
    logic [NodeMax-1:0][NodeLogMax:0] level_count;
    for (int i = 0; i < NodeMax; i++) begin
      level_count[i] = (NodeLogMax + 1)'(bits[i]);
    end
    for (int width = NodeMax / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level_count[i] = level_count[2*i] + level_count[2*i+1];
      end
    end
    return level_count[0];
  endfunction

  logic [FgWidth-1:0][MagW-1:0] neg_term;
  logic [LaneMax-1:0][LaneSumW-1:0] lane_zero;
  logic [LaneMax-1:0][LaneSumW-1:0] lane_one;
  logic [FgWidth-1:0] lane_used;
  logic [FgWidth-1:0][MagW-1:0] mag;
  logic [FgWidth-1:0] hard;
  logic [FgWidth-1:0][MagW-1:0] mag_term;
  logic [FgWidth-1:0] flip_count;
  logic [GroupMax-1:0][GroupW-1:0] neg_group;
  logic [GroupMax-1:0][GroupW-1:0] mag_group;
  logic [FgLogWidth:0] flip_total;
  logic [NodeMax-1:0] used_q;
  logic [NodeMax-1:0][NodeMax-1:0] beaten_by;
  logic [NodeMax-1:0][NodeMax-1:0] same_lane2;
  logic [NodeMax-1:0][NodeMax-1:0] same_lane4;
  logic [NodeMax-1:0] least;

  always_comb begin
    for (int lane = 0; lane < FgWidth; lane++) begin
      lane_used[lane] = (level >= LogNW'(FgLogWidth)) || (lane < (1 << level));
      hard[lane] = beat_llr[lane][LlrW-1];
      mag[lane] = hard[lane] ? MagW'(-beat_llr[lane]) : beat_llr[lane][MagW-1:0];
    end

    // The sums take the ones' complement of a negative LLR and add the count of such lanes,
    // which keeps the negation's carry chain off the adder tree. The most negative code has a
    // magnitude of zero in MagW bits, so it is left out of both.
    for (int lane = 0; lane < FgWidth; lane++) begin
      logic flip;
      flip = lane_used[lane] && hard[lane] && (beat_llr[lane][MagW-1:0] != '0);
      neg_term[lane] = flip ? ~beat_llr[lane][MagW-1:0] : '0;
      mag_term[lane] = !lane_used[lane] ? '0 : (flip ? ~beat_llr[lane][MagW-1:0]
          : (hard[lane] ? '0 : beat_llr[lane][MagW-1:0]));
      flip_count[lane] = flip;
    end
    for (int group = 0; group < GroupMax; group++) begin
      neg_group[group] = group_tree(neg_term[group*(FgWidth/GroupMax)+:FgWidth/GroupMax]);
      mag_group[group] = group_tree(mag_term[group*(FgWidth/GroupMax)+:FgWidth/GroupMax]);
    end
    flip_total = (FgLogWidth + 1)'($countones(flip_count));

    // magnitudes by lane k mod 8, for the repetition classes
    lane_zero  = '0;
    lane_one   = '0;
    for (int k = 0; k < NodeMax; k++) begin
      if (lane_used[k] && hard[k]) begin
        lane_zero[k%LaneMax] = lane_zero[k%LaneMax] + LaneSumW'(mag[k]);
      end else if (lane_used[k]) begin
        lane_one[k%LaneMax] = lane_one[k%LaneMax] + LaneSumW'(mag[k]);
      end
    end

  end

  logic [GroupMax-1:0][GroupW-1:0] neg_group_q;
  logic [GroupMax-1:0][GroupW-1:0] mag_group_q;
  logic [FgLogWidth:0] flip_total_q;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      for (int k = 0; k < NodeMax; k++) begin
        prep_mag[k]  <= mag[k];
        prep_hard[k] <= hard[k] && lane_used[k];
        used_q[k]    <= lane_used[k];
      end
      prep_lane_zero <= lane_zero;
      prep_lane_one <= lane_one;
      neg_group_q <= neg_group;
      mag_group_q <= mag_group;
      flip_total_q <= flip_total;
    end
  end

  // The ranks are taken from the registered magnitudes, because the compare and its count do
  // not fit in the cycle of the node LLR ports. The parity classes read them unregistered in the
  // cycle after the beat, and the rate-1 flip order reads them registered a cycle later.

  // beaten_by[k][j]: lane j is less reliable than lane k, ties to the lower lane. One compare
  // serves both orders of a pair.
  always_comb begin
    for (int k = 0; k < NodeMax; k++) begin
      beaten_by[k][k] = 1'b0;
      for (int j = 0; j < k; j++) begin
        logic lower;
        lower = prep_mag[j] <= prep_mag[k];
        beaten_by[k][j] = used_q[j] && lower;
        beaten_by[j][k] = used_q[k] && !lower;
      end
    end
  end

  for (genvar k = 0; k < NodeMax; k++) begin : g_rank
    always_comb begin
      for (int j = 0; j < NodeMax; j++) begin
        // lanes k mod 2 and k mod 4, for the parity classes
        same_lane2[k][j] = (j % 2) == (k % 2);
        same_lane4[k][j] = (j % 4) == (k % 4);
      end
      prep_rank[k] = NodeLogMax'(count_tree(beaten_by[k]));
      prep_rank2[k] = NodeLogMax'(count_tree(beaten_by[k] & same_lane2[k]));
      prep_rank4[k] = NodeLogMax'(count_tree(beaten_by[k] & same_lane4[k]));
      least[k] = used_q[k] && (beaten_by[k] == '0);
    end
  end

  // the sums and the rank register take a second cycle
  always_ff @(posedge clk) begin
    if (second_load) begin
      prep_neg_sum <= sum_tree(neg_group_q) + SumW'(flip_total_q);
      prep_mag_sum <= sum_tree(mag_group_q) + SumW'(flip_total_q);
      prep_rank_q  <= prep_rank;
      prep_least_q <= least;
    end
  end

endmodule
