module gal_sort_core
  import gal_pkg::*;
#(
    parameter  int unsigned ListSize      = ListMax,
    parameter  int unsigned CandCount     = CandMax,
    parameter  int unsigned MetricW       = PmW,
    parameter  int unsigned BeatGroupSize = 8,
    localparam int unsigned ListLogSizeW  = (ListSize > 1) ? $clog2($clog2(ListSize) + 1) : 1,
    localparam int unsigned SourceW       = $clog2(CandCount)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 node_sort_cand_valid,
    input  logic [   CandCount-1:0]              node_sort_cand_mask,
    input  logic [   CandCount-1:0][MetricW-1:0] node_sort_cand_metric,
    input  logic [ListLogSizeW-1:0]              node_sort_list_log2,
    input  logic                                 node_sort_node_last,
    output logic                                 sort_eng_surv_valid,
    output logic [    ListSize-1:0]              sort_eng_slot_valid,
    output logic [    ListSize-1:0][SourceW-1:0] sort_eng_slot_source,
    output logic [    ListSize-1:0][MetricW-1:0] sort_eng_slot_metric,
    output logic [     MetricW-1:0]              sort_eng_min_metric,
    output logic                                 sort_eng_node_last
);

  localparam int unsigned BeatGroups = CandCount / BeatGroupSize;
  localparam int unsigned BeatGroupCountW = $clog2(BeatGroupSize + 1);
  localparam int unsigned RankW = $clog2(CandCount);
  localparam int unsigned SurvCountW = $clog2(ListSize + 1);

  if (CandCount % BeatGroupSize != 0) begin : g_group_check
    $error("gal_sort_core: CandCount must be a multiple of BeatGroupSize");
  end

  // stage 1: pairwise order and partial ranks

  logic [CandCount-1:0] cand_valid;
  logic [CandCount-1:0][MetricW-1:0] cand_metric;
  logic [CandCount-1:0][CandCount-1:0] metric_le;
  logic [CandCount-1:0][CandCount-1:0] cand_beat;
  logic [CandCount-1:0][BeatGroups-1:0][BeatGroupCountW-1:0] beat_count;

  assign cand_valid  = node_sort_cand_mask;
  assign cand_metric = node_sort_cand_metric;

  always_comb begin
    // one comparator per pair, read in both directions
    metric_le = '0;
    for (int lo = 0; lo < CandCount; lo++) begin
      for (int hi = lo + 1; hi < CandCount; hi++) begin
        metric_le[lo][hi] = cand_metric[lo] <= cand_metric[hi];
      end
    end

    // cand_beat[c][b]: b is ahead of c, lower metric first, then lower index
    for (int c = 0; c < CandCount; c++) begin
      for (int b = 0; b < CandCount; b++) begin
        if (b < c) begin
          cand_beat[c][b] = cand_valid[b] && metric_le[b][c];
        end else if (b > c) begin
          cand_beat[c][b] = cand_valid[b] && !metric_le[c][b];
        end else begin
          cand_beat[c][b] = 1'b0;
        end
      end
    end

    for (int c = 0; c < CandCount; c++) begin
      for (int g = 0; g < BeatGroups; g++) begin
        beat_count[c][g] =
            BeatGroupCountW'($countones(cand_beat[c][g*BeatGroupSize+:BeatGroupSize]));
      end
    end
  end

  logic valid_s1;
  logic [ListLogSizeW-1:0] list_log2_s1;
  logic node_last_s1;
  logic [CandCount-1:0] cand_valid_s1;
  logic [CandCount-1:0][MetricW-1:0] cand_metric_s1;
  logic [CandCount-1:0][BeatGroups-1:0][BeatGroupCountW-1:0] beat_count_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= node_sort_cand_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (node_sort_cand_valid) begin
      list_log2_s1   <= node_sort_list_log2;
      node_last_s1   <= node_sort_node_last;
      cand_valid_s1  <= cand_valid;
      cand_metric_s1 <= cand_metric;
      beat_count_s1  <= beat_count;
    end
  end

  // stage 2: rank, survivors, minimum

  logic [RankW:0] list_size_s1;
  logic [CandCount-1:0][RankW-1:0] cand_rank_s1;
  logic [CandCount-1:0] cand_surv_s1;
  logic [CandCount-1:0] cand_best_s1;
  logic [MetricW-1:0] min_metric_s1;
  logic [BeatGroups-1:0][SurvCountW-1:0] group_surv_s1;
  logic [CandCount-1:0][SurvCountW-1:0] group_prefix_s1;

  assign list_size_s1 = (RankW + 1)'(1) << list_log2_s1;

  always_comb begin
    min_metric_s1 = '0;
    for (int c = 0; c < CandCount; c++) begin
      cand_rank_s1[c] = '0;
      for (int g = 0; g < BeatGroups; g++) begin
        cand_rank_s1[c] = cand_rank_s1[c] + RankW'(beat_count_s1[c][g]);
      end
      cand_surv_s1[c] = cand_valid_s1[c] && ({1'b0, cand_rank_s1[c]} < list_size_s1);
      cand_best_s1[c] = cand_valid_s1[c] && (cand_rank_s1[c] == '0);

      // the best candidate is unique, so an or of the masked metrics selects it
      min_metric_s1   = min_metric_s1 | (cand_metric_s1[c] & {MetricW{cand_best_s1[c]}});
    end

    // survivor counts within each group of candidates, finished into slots next stage
    for (int g = 0; g < BeatGroups; g++) begin
      group_surv_s1[g] = SurvCountW'($countones(cand_surv_s1[g*BeatGroupSize+:BeatGroupSize]));
    end
    for (int c = 0; c < CandCount; c++) begin
      group_prefix_s1[c] = '0;
      for (int b = (c / BeatGroupSize) * BeatGroupSize; b < c; b++) begin
        group_prefix_s1[c] = group_prefix_s1[c] + SurvCountW'(cand_surv_s1[b]);
      end
    end
  end

  logic valid_s2;
  logic node_last_s2;
  logic [CandCount-1:0] cand_surv_s2;
  logic [CandCount-1:0][MetricW-1:0] cand_metric_s2;
  logic [MetricW-1:0] min_metric_s2;
  logic [BeatGroups-1:0][SurvCountW-1:0] group_surv_s2;
  logic [CandCount-1:0][SurvCountW-1:0] group_prefix_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      node_last_s2 <= node_last_s1;
      cand_surv_s2 <= cand_surv_s1;
      cand_metric_s2 <= cand_metric_s1;
      min_metric_s2 <= min_metric_s1;
      group_surv_s2 <= group_surv_s1;
      group_prefix_s2 <= group_prefix_s1;
    end
  end

  // stage 3: compaction into slots and minimum subtraction

  logic [BeatGroups-1:0][SurvCountW-1:0] group_offset_s2;
  logic [CandCount-1:0][SurvCountW-1:0] cand_slot_s2;
  logic [CandCount-1:0][MetricW-1:0] cand_reduced_s2;
  logic [ListSize-1:0] slot_valid_s2;
  logic [ListSize-1:0][SourceW-1:0] slot_source_s2;
  logic [ListSize-1:0][MetricW-1:0] slot_metric_s2;

  always_comb begin
    for (int g = 0; g < BeatGroups; g++) begin
      group_offset_s2[g] = '0;
      for (int h = 0; h < g; h++) begin
        group_offset_s2[g] = group_offset_s2[g] + group_surv_s2[h];
      end
    end

    for (int c = 0; c < CandCount; c++) begin
      cand_slot_s2[c] = group_offset_s2[c/BeatGroupSize] + group_prefix_s2[c];
      cand_reduced_s2[c] = cand_metric_s2[c] - min_metric_s2;
    end

    slot_valid_s2  = '0;
    slot_source_s2 = '0;
    slot_metric_s2 = '0;
    for (int i = 0; i < ListSize; i++) begin
      for (int c = 0; c < CandCount; c++) begin
        if (cand_surv_s2[c] && (cand_slot_s2[c] == SurvCountW'(i))) begin
          slot_valid_s2[i]  = 1'b1;
          slot_source_s2[i] = slot_source_s2[i] | SourceW'(c);
          slot_metric_s2[i] = slot_metric_s2[i] | cand_reduced_s2[c];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_eng_surv_valid  <= 1'b0;
      sort_eng_slot_valid  <= '0;
      sort_eng_slot_source <= '0;
      sort_eng_slot_metric <= '0;
      sort_eng_min_metric  <= '0;
      sort_eng_node_last   <= 1'b0;
    end else begin
      sort_eng_surv_valid <= valid_s2;
      if (valid_s2) begin
        sort_eng_slot_valid  <= slot_valid_s2;
        sort_eng_slot_source <= slot_source_s2;
        sort_eng_slot_metric <= slot_metric_s2;
        sort_eng_min_metric  <= min_metric_s2;
        sort_eng_node_last   <= node_last_s2;
      end
    end
  end

endmodule
