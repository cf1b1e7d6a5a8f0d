module gal_sort_formal
  import gal_pkg::*;
#(
    parameter  int unsigned ListSize      = ListMax,
    parameter  int unsigned CandCount     = CandMax,
    parameter  int unsigned MetricW       = PmW,
    parameter  int unsigned BeatGroupSize = 8,
    localparam int unsigned ListLogSizeW  = $clog2($clog2(ListSize) + 1),
    localparam int unsigned SourceW       = $clog2(CandCount)
) (
    input logic                                 clk,
    input logic                                 node_sort_cand_valid,
    input logic [   CandCount-1:0]              node_sort_cand_mask,
    input logic [   CandCount-1:0][MetricW-1:0] node_sort_cand_metric,
    input logic [ListLogSizeW-1:0]              node_sort_list_log2,
    input logic                                 node_sort_node_last
);

  localparam int unsigned Groups = CandCount / BeatGroupSize;
  localparam int unsigned GroupCountW = $clog2(BeatGroupSize + 1);
  localparam int unsigned RankW = $clog2(CandCount);
  localparam int unsigned SlotCountW = $clog2(ListSize + 1);

  logic rst_n;
  logic sort_eng_surv_valid;
  logic [ListSize-1:0] sort_eng_slot_valid;
  logic [ListSize-1:0][SourceW-1:0] sort_eng_slot_source;
  logic [ListSize-1:0][MetricW-1:0] sort_eng_slot_metric;
  logic [MetricW-1:0] sort_eng_min_metric;
  logic sort_eng_node_last;

  gal_sort_core #(
      .ListSize     (ListSize),
      .CandCount    (CandCount),
      .MetricW      (MetricW),
      .BeatGroupSize(BeatGroupSize)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .node_sort_cand_valid (node_sort_cand_valid),
      .node_sort_cand_mask  (node_sort_cand_mask),
      .node_sort_cand_metric(node_sort_cand_metric),
      .node_sort_list_log2  (node_sort_list_log2),
      .node_sort_node_last  (node_sort_node_last),
      .sort_eng_surv_valid  (sort_eng_surv_valid),
      .sort_eng_slot_valid  (sort_eng_slot_valid),
      .sort_eng_slot_source (sort_eng_slot_source),
      .sort_eng_slot_metric (sort_eng_slot_metric),
      .sort_eng_min_metric  (sort_eng_min_metric),
      .sort_eng_node_last   (sort_eng_node_last)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  assign rst_n = !init_q;

  // no list is longer than ListSize
  always_comb begin
    if (node_sort_cand_valid) begin
      assume (node_sort_list_log2 <= ListLogSizeW'($clog2(ListSize)));
    end
  end

  typedef logic [CandCount-1:0] cand_mask_t;
  typedef logic [CandCount-1:0][MetricW-1:0] cand_metrics_t;
  typedef logic [CandCount-1:0][Groups-1:0][GroupCountW-1:0] group_count_t;

  // valid candidates ahead of each one, by groups: a lower metric, or an equal metric and a
  // lower index
  function automatic group_count_t ahead_counts(input cand_mask_t valid,
                                                input cand_metrics_t metric);
    logic [CandCount-1:0][CandCount-1:0] ahead;
    group_count_t counts;
    ahead = '0;
    for (int lo = 0; lo < CandCount; lo++) begin
      for (int hi = lo + 1; hi < CandCount; hi++) begin
        logic lo_first;
        lo_first = metric[lo] <= metric[hi];
        ahead[hi][lo] = valid[lo] && lo_first;
        ahead[lo][hi] = valid[hi] && !lo_first;
      end
    end
    for (int c = 0; c < CandCount; c++) begin
      for (int g = 0; g < Groups; g++) begin
        counts[c][g] = GroupCountW'($countones(ahead[c][g*BeatGroupSize+:BeatGroupSize]));
      end
    end
    return counts;
  endfunction

  // the L lowest: fewer than L valid candidates ahead, a count below CandCount
  function automatic cand_mask_t lowest(input cand_mask_t valid, input group_count_t counts,
                                        input logic [ListLogSizeW-1:0] list_log2);
    cand_mask_t keep;
    for (int c = 0; c < CandCount; c++) begin
      logic [RankW-1:0] rank;
      rank = '0;
      for (int g = 0; g < Groups; g++) rank = rank + RankW'(counts[c][g]);
      keep[c] = valid[c] && ({1'b0, rank} < ((RankW + 1)'(1) << list_log2));
    end
    return keep;
  endfunction

  // the rule applied to every input set, carried with each stage's own enable
  cand_mask_t valid_s1;
  cand_metrics_t metric_s1;
  logic [ListLogSizeW-1:0] list_log2_s1;
  logic node_last_s1;
  group_count_t counts_s1;
  cand_mask_t valid_s2;
  cand_metrics_t metric_s2;
  logic [ListLogSizeW-1:0] list_log2_s2;
  logic node_last_s2;
  cand_mask_t keep_s1;
  cand_mask_t keep_s2;
  logic [Groups-1:0][SlotCountW-1:0] group_keep_s1;
  logic [CandCount-1:0][SlotCountW-1:0] group_before_s1;
  logic [Groups-1:0][SlotCountW-1:0] group_keep_s2;
  logic [CandCount-1:0][SlotCountW-1:0] group_before_s2;
  cand_mask_t valid_out;
  cand_metrics_t metric_out;
  logic [ListLogSizeW-1:0] list_log2_out;
  logic node_last_out;
  cand_mask_t keep_out;

  // survivors in each group, and ahead of each candidate within its group
  assign keep_s1 = lowest(valid_s1, counts_s1, list_log2_s1);

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_keep_s1[g] = SlotCountW'($countones(keep_s1[g*BeatGroupSize+:BeatGroupSize]));
    end
    for (int c = 0; c < CandCount; c++) begin
      group_before_s1[c] = '0;
      for (int b = (c / BeatGroupSize) * BeatGroupSize; b < c; b++) begin
        group_before_s1[c] = group_before_s1[c] + SlotCountW'(keep_s1[b]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (node_sort_cand_valid) begin
      valid_s1     <= node_sort_cand_mask;
      metric_s1    <= node_sort_cand_metric;
      list_log2_s1 <= node_sort_list_log2;
      node_last_s1 <= node_sort_node_last;
      counts_s1    <= ahead_counts(node_sort_cand_mask, node_sort_cand_metric);
    end
    if (u_dut.valid_s1) begin
      valid_s2        <= valid_s1;
      metric_s2       <= metric_s1;
      list_log2_s2    <= list_log2_s1;
      node_last_s2    <= node_last_s1;
      keep_s2         <= keep_s1;
      group_keep_s2   <= group_keep_s1;
      group_before_s2 <= group_before_s1;
    end
    if (u_dut.valid_s2) begin
      valid_out     <= valid_s2;
      metric_out    <= metric_s2;
      list_log2_out <= list_log2_s2;
      node_last_out <= node_last_s2;
      keep_out      <= keep_s2;
    end
  end

`ifdef GAL_SORT_RULE
  // every stage holds its set and the rule's results for it
  always_comb begin
    if (!init_q && u_dut.valid_s1) begin
      assert (u_dut.cand_valid_s1 == valid_s1);
      assert (u_dut.cand_metric_s1 == metric_s1);
      assert (u_dut.list_log2_s1 == list_log2_s1);
      assert (u_dut.node_last_s1 == node_last_s1);
      assert (u_dut.beat_count_s1 == counts_s1);
    end
    if (!init_q && u_dut.valid_s2) begin
      assert (u_dut.cand_metric_s2 == metric_s2);
      assert (u_dut.node_last_s2 == node_last_s2);
      assert (u_dut.cand_surv_s2 == keep_s2);
      assert (u_dut.group_surv_s2 == group_keep_s2);
      assert (u_dut.group_prefix_s2 == group_before_s2);
    end
  end
`endif

  // the survivors at the output
  cand_mask_t chosen;
  logic chosen_exist;
  logic chosen_unique_order;
  logic packed_slots;
  logic chosen_lowest;
  logic chosen_count_ok;
  logic chosen_best;
  logic min_ok;
  logic metrics_ok;

  always_comb begin
    int valid_count;
    int slot_count;
    int list_size;
    logic [MetricW-1:0] min_seen;

    list_size   = 1 << list_log2_out;
    valid_count = 0;
    for (int c = 0; c < CandCount; c++) valid_count += int'(valid_out[c]);

    chosen = '0;
    chosen_exist = 1'b1;
    chosen_unique_order = 1'b1;
    packed_slots = 1'b1;
    slot_count = 0;
    min_seen = '1;
    for (int i = 0; i < ListSize; i++) begin
      if (sort_eng_slot_valid[i]) begin
        slot_count++;
        if (!valid_out[sort_eng_slot_source[i]]) chosen_exist = 1'b0;
        if (chosen[sort_eng_slot_source[i]]) chosen_unique_order = 1'b0;
        if (i > 0 && sort_eng_slot_valid[i-1] &&
            sort_eng_slot_source[i] <= sort_eng_slot_source[i-1]) begin
          chosen_unique_order = 1'b0;
        end
        if (i > 0 && !sort_eng_slot_valid[i-1]) packed_slots = 1'b0;
        chosen[sort_eng_slot_source[i]] = 1'b1;
        if (metric_out[sort_eng_slot_source[i]] < min_seen) begin
          min_seen = metric_out[sort_eng_slot_source[i]];
        end
      end
    end
    chosen_lowest = (chosen & ~keep_out) == '0;
    chosen_count_ok = slot_count == ((valid_count < list_size) ? valid_count : list_size);

    chosen_best = 1'b1;
    for (int a = 0; a < CandCount; a++) begin
      for (int b = 0; b < CandCount; b++) begin
        if (chosen[a] && valid_out[b] && !chosen[b] &&
            !((metric_out[a] < metric_out[b]) || ((metric_out[a] == metric_out[b]) && (a < b)))) begin
          chosen_best = 1'b0;
        end
      end
    end

    min_ok = (slot_count == 0) || (sort_eng_min_metric == min_seen);
    metrics_ok = 1'b1;
    for (int i = 0; i < ListSize; i++) begin
      if (sort_eng_slot_valid[i] &&
          (sort_eng_slot_metric[i] != metric_out[sort_eng_slot_source[i]] - sort_eng_min_metric)) begin
        metrics_ok = 1'b0;
      end
    end
  end

  // the output follows its input by exactly the latency
  logic [SortLatency-1:0] hist_valid_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      hist_valid_q <= '0;
    end else begin
      hist_valid_q <= {hist_valid_q[SortLatency-2:0], node_sort_cand_valid};
    end
  end

  always_comb begin
    if (!init_q) begin
      assert (u_dut.valid_s1 == hist_valid_q[0]);
      assert (u_dut.valid_s2 == hist_valid_q[1]);
      assert (sort_eng_surv_valid == hist_valid_q[SortLatency-1]);
      if (sort_eng_surv_valid) begin
        assert (sort_eng_node_last == node_last_out);
`ifdef GAL_SORT_SLOTS
        assert (chosen_exist);
        assert (metrics_ok);
        assert (chosen_unique_order);
        assert (packed_slots);
        assert (chosen_lowest);
`endif
`ifdef GAL_SORT_SELECTION
        assert (chosen_count_ok);
        assert (chosen_best);
        assert (min_ok);
`endif
      end
    end
  end

endmodule
