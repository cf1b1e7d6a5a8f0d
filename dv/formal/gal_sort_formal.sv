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
  typedef logic [CandCount-1:0][CandCount-1:0] cand_matrix_t;
  typedef logic [CandCount-1:0][Groups-1:0][GroupCountW-1:0] group_count_t;
  typedef logic [CandCount-1:0][RankW-1:0] cand_rank_t;

  // candidate a ahead of candidate b: a lower metric, or an equal metric and a lower index
  function automatic logic precedes(input cand_metrics_t metric, input int a, input int b);
    return (metric[a] < metric[b]) || ((metric[a] == metric[b]) && (a < b));
  endfunction

  // ahead[c][b]: b is a valid candidate ahead of c, from one comparison per pair
  function automatic cand_matrix_t ahead_matrix(input cand_mask_t valid,
                                                input cand_metrics_t metric);
    cand_matrix_t ahead;
    ahead = '0;
    for (int lo = 0; lo < CandCount; lo++) begin
      for (int hi = lo + 1; hi < CandCount; hi++) begin
        logic lo_first;
        lo_first = metric[lo] <= metric[hi];
        ahead[hi][lo] = valid[lo] && lo_first;
        ahead[lo][hi] = valid[hi] && !lo_first;
      end
    end
    return ahead;
  endfunction

  // valid candidates ahead of each one, by groups
  function automatic group_count_t group_counts(input cand_matrix_t ahead);
    group_count_t counts;
    for (int c = 0; c < CandCount; c++) begin
      for (int g = 0; g < Groups; g++) begin
        counts[c][g] = GroupCountW'($countones(ahead[c][g*BeatGroupSize+:BeatGroupSize]));
      end
    end
    return counts;
  endfunction

  // valid candidates ahead of each one, a count below CandCount
  function automatic cand_rank_t ranks(input group_count_t counts);
    cand_rank_t rank;
    for (int c = 0; c < CandCount; c++) begin
      rank[c] = '0;
      for (int g = 0; g < Groups; g++) rank[c] = rank[c] + RankW'(counts[c][g]);
    end
    return rank;
  endfunction

  // the L lowest: fewer than L valid candidates ahead
  function automatic cand_mask_t lowest(input cand_mask_t valid, input group_count_t counts,
                                        input logic [ListLogSizeW-1:0] list_log2);
    cand_rank_t rank;
    cand_mask_t keep;
    rank = ranks(counts);
    for (int c = 0; c < CandCount; c++) begin
      keep[c] = valid[c] && ({1'b0, rank[c]} < ((RankW + 1)'(1) << list_log2));
    end
    return keep;
  endfunction

  // candidates in a mask, counted by groups
  function automatic logic [RankW:0] mask_count(input cand_mask_t mask);
    logic [RankW:0] count;
    count = '0;
    for (int g = 0; g < Groups; g++) begin
      count = count + (RankW + 1)'($countones(mask[g*BeatGroupSize+:BeatGroupSize]));
    end
    return count;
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
      counts_s1    <= group_counts(ahead_matrix(node_sort_cand_mask, node_sort_cand_metric));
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

  // each group of lemmas below is asserted by one task and assumed by the tasks that rest on
  // it, as the defines of each task select. A lemma holds in every reachable state once its
  // own task passes, so assuming it elsewhere leaves out no input sequence.
`ifdef GAL_SORT_RULE
  `define gal_sort_rule_check assert
`elsif GAL_SORT_RULE_ASSUMED
  `define gal_sort_rule_check assume
`endif
`ifdef GAL_SORT_BRIDGE
  `define gal_sort_bridge_check assert
`elsif GAL_SORT_BRIDGE_ASSUMED
  `define gal_sort_bridge_check assume
`endif
`ifdef GAL_SORT_WITNESS
  `define gal_sort_witness_check assert
`elsif GAL_SORT_WITNESS_ASSUMED
  `define gal_sort_witness_check assume
`endif
`ifdef GAL_SORT_BOUND
  `define gal_sort_bound_check assert
`elsif GAL_SORT_BOUND_ASSUMED
  `define gal_sort_bound_check assume
`endif
`ifdef GAL_SORT_ROW
  `define gal_sort_row_check assert
`elsif GAL_SORT_ROW_ASSUMED
  `define gal_sort_row_check assume
`endif
`ifdef GAL_SORT_COUNT
  `define gal_sort_count_check assert
`elsif GAL_SORT_COUNT_ASSUMED
  `define gal_sort_count_check assume
`endif

  // a task with GAL_SORT_FREE_STAGE2 runs one step and checks its stage-2 lemmas at step 0,
  // where the stage-2 registers hold any value. It thus proves them for every stage-2 state
  // that meets its assumptions, reachable or not.
`ifdef GAL_SORT_FREE_STAGE2
  `define gal_sort_stage2_valid 1'b1
`else
  `define gal_sort_stage2_valid (!init_q && u_dut.valid_s2)
`endif

`ifdef gal_sort_rule_check
  // every stage holds its set and the rule's results for it
  always_comb begin
    if (!init_q && u_dut.valid_s1) begin
      `gal_sort_rule_check (u_dut.cand_valid_s1 == valid_s1);
      `gal_sort_rule_check (u_dut.cand_metric_s1 == metric_s1);
      `gal_sort_rule_check (u_dut.list_log2_s1 == list_log2_s1);
      `gal_sort_rule_check (u_dut.node_last_s1 == node_last_s1);
      `gal_sort_rule_check (u_dut.beat_count_s1 == counts_s1);
    end
    if (!init_q && u_dut.valid_s2) begin
      `gal_sort_rule_check (u_dut.cand_metric_s2 == metric_s2);
      `gal_sort_rule_check (u_dut.node_last_s2 == node_last_s2);
      `gal_sort_rule_check (u_dut.cand_surv_s2 == keep_s2);
      `gal_sort_rule_check (u_dut.group_surv_s2 == group_keep_s2);
      `gal_sort_rule_check (u_dut.group_prefix_s2 == group_before_s2);
    end
  end
`endif

  // the rule applied again to the stage-2 set, and the metric the core takes as its minimum
  cand_matrix_t set_ahead_s2;
  cand_rank_t set_rank_s2;
  cand_mask_t set_keep_s2;
  cand_mask_t set_out_s2;
  logic [MetricW-1:0] set_min_s2;
  logic [RankW:0] list_size_s2;

  always_comb begin
    set_ahead_s2 = ahead_matrix(valid_s2, metric_s2);
    set_rank_s2  = ranks(group_counts(set_ahead_s2));
    set_keep_s2  = lowest(valid_s2, group_counts(set_ahead_s2), list_log2_s2);
    set_out_s2   = valid_s2 & ~set_keep_s2;
    list_size_s2 = (RankW + 1)'(1) << list_log2_s2;
    set_min_s2   = '0;
    for (int c = 0; c < CandCount; c++) begin
      set_min_s2 = set_min_s2 | (metric_s2[c] & {MetricW{valid_s2[c] && set_rank_s2[c] == '0}});
    end
  end

`ifdef gal_sort_bridge_check
  always_comb begin
    if (`gal_sort_stage2_valid) begin
      `gal_sort_bridge_check (list_log2_s2 <= ListLogSizeW'($clog2(ListSize)));
      `gal_sort_bridge_check (keep_s2 == set_keep_s2);
      `gal_sort_bridge_check (u_dut.min_metric_s2 == set_min_s2);
    end
  end
`endif

  // three witnesses: the last survivor, the first valid candidate left out, and the first
  // valid candidate
  logic [SourceW-1:0] last_keep_s2;
  logic [SourceW-1:0] first_out_s2;
  logic [SourceW-1:0] first_valid_s2;
  logic last_keep_ok_s2;
  logic first_out_ok_s2;
  logic first_valid_ok_s2;

  always_comb begin
    logic keep_seen;
    logic out_seen;
    logic valid_seen;
    keep_seen = 1'b0;
    out_seen = 1'b0;
    valid_seen = 1'b0;
    last_keep_s2 = '0;
    first_out_s2 = '0;
    first_valid_s2 = '0;
    for (int c = 0; c < CandCount; c++) begin
      if (set_keep_s2[c] && (!keep_seen || precedes(metric_s2, int'(last_keep_s2), c))) begin
        last_keep_s2 = SourceW'(c);
        keep_seen = 1'b1;
      end
      if (set_out_s2[c] && (!out_seen || precedes(metric_s2, c, int'(first_out_s2)))) begin
        first_out_s2 = SourceW'(c);
        out_seen = 1'b1;
      end
      if (valid_s2[c] && (!valid_seen || precedes(metric_s2, c, int'(first_valid_s2)))) begin
        first_valid_s2 = SourceW'(c);
        valid_seen = 1'b1;
      end
    end

    last_keep_ok_s2 = (set_keep_s2 == '0) || set_keep_s2[last_keep_s2];
    first_out_ok_s2 = (set_out_s2 == '0) || set_out_s2[first_out_s2];
    first_valid_ok_s2 = (valid_s2 == '0) || valid_s2[first_valid_s2];
    for (int c = 0; c < CandCount; c++) begin
      if (set_keep_s2[c] && c != int'(last_keep_s2) &&
          !precedes(metric_s2, c, int'(last_keep_s2))) begin
        last_keep_ok_s2 = 1'b0;
      end
      if (set_out_s2[c] && c != int'(first_out_s2) &&
          !precedes(metric_s2, int'(first_out_s2), c)) begin
        first_out_ok_s2 = 1'b0;
      end
      if (valid_s2[c] && c != int'(first_valid_s2) &&
          !precedes(metric_s2, int'(first_valid_s2), c)) begin
        first_valid_ok_s2 = 1'b0;
      end
    end
  end

`ifdef gal_sort_witness_check
  always_comb begin
    if (`gal_sort_stage2_valid) begin
      `gal_sort_witness_check (last_keep_ok_s2);
      `gal_sort_witness_check (first_out_ok_s2);
      `gal_sort_witness_check (first_valid_ok_s2);
    end
  end
`endif

  // at most L survivors, and with a candidate left out they are exactly those ahead of the
  // first one left out
  logic [RankW:0] keep_count_s2;
  logic keep_bound_ok_s2;
  logic keep_row_ok_s2;

  always_comb begin
    keep_count_s2 = mask_count(set_keep_s2);
    keep_bound_ok_s2 = keep_count_s2 <= list_size_s2;
    keep_row_ok_s2 = (set_out_s2 == '0) || (set_ahead_s2[first_out_s2] == set_keep_s2);
  end

`ifdef gal_sort_bound_check
  always_comb begin
    if (`gal_sort_stage2_valid) begin
      `gal_sort_bound_check (keep_bound_ok_s2);
    end
  end
`endif

`ifdef gal_sort_row_check
  always_comb begin
    if (`gal_sort_stage2_valid) begin
      `gal_sort_row_check (keep_row_ok_s2);
    end
  end
`endif

  // the survivor count min(L, valid candidates), every survivor ahead of every valid candidate
  // left out, and the minimum the lowest survivor metric
  logic [RankW:0] set_keep_total_s2;
  logic [RankW:0] set_valid_total_s2;
  logic keep_count_ok_s2;
  logic keep_first_ok_s2;
  logic [MetricW-1:0] keep_min_s2;
  logic keep_min_ok_s2;

  always_comb begin
    set_keep_total_s2 = '0;
    set_valid_total_s2 = '0;
    keep_min_s2 = '1;
    for (int c = 0; c < CandCount; c++) begin
      set_keep_total_s2 = set_keep_total_s2 + (RankW + 1)'(set_keep_s2[c]);
      set_valid_total_s2 = set_valid_total_s2 + (RankW + 1)'(valid_s2[c]);
      if (set_keep_s2[c] && metric_s2[c] < keep_min_s2) keep_min_s2 = metric_s2[c];
    end
    keep_count_ok_s2 = set_keep_total_s2 ==
        ((set_valid_total_s2 < list_size_s2) ? set_valid_total_s2 : list_size_s2);

    keep_first_ok_s2 = 1'b1;
    for (int a = 0; a < CandCount; a++) begin
      for (int b = 0; b < CandCount; b++) begin
        if (set_keep_s2[a] && set_out_s2[b] && !precedes(metric_s2, a, b)) begin
          keep_first_ok_s2 = 1'b0;
        end
      end
    end
    keep_min_ok_s2 = (set_keep_s2 == '0) || (set_min_s2 == keep_min_s2);
  end

`ifdef gal_sort_count_check
  always_comb begin
    if (`gal_sort_stage2_valid) begin
      `gal_sort_count_check (keep_count_ok_s2);
      `gal_sort_count_check (keep_first_ok_s2);
      `gal_sort_count_check (keep_min_ok_s2);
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
        if (chosen[a] && valid_out[b] && !chosen[b] && !precedes(metric_out, a, b)) begin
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
