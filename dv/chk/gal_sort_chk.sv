module gal_sort_chk
  import gal_pkg::*;
#(
    parameter int unsigned ListSize = ListMax,
    parameter int unsigned CandCount = CandMax,
    parameter int unsigned MetricW = PmW,
    parameter int unsigned BeatGroupSize = 8,
    localparam int unsigned ListLogSizeW = (ListSize > 1) ? $clog2($clog2(ListSize) + 1) : 1,
    localparam int unsigned SourceW = $clog2(CandCount),
    localparam int unsigned Groups = CandCount / BeatGroupSize,
    localparam int unsigned GroupCountW = $clog2(BeatGroupSize + 1),
    localparam int unsigned SlotCountW = $clog2(ListSize + 1)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 node_sort_cand_valid,
    input logic [   CandCount-1:0]              node_sort_cand_mask,
    input logic [   CandCount-1:0][MetricW-1:0] node_sort_cand_metric,
    input logic [ListLogSizeW-1:0]              node_sort_list_log2,
    input logic                                 node_sort_node_last,
    input logic                                 sort_eng_surv_valid,
    input logic [    ListSize-1:0]              sort_eng_slot_valid,
    input logic [    ListSize-1:0][SourceW-1:0] sort_eng_slot_source,
    input logic [    ListSize-1:0][MetricW-1:0] sort_eng_slot_metric,
    input logic [     MetricW-1:0]              sort_eng_min_metric,
    input logic                                 sort_eng_node_last,

    input logic                                                     valid_s1,
    input logic [ListLogSizeW-1:0]                                  list_log2_s1,
    input logic [   CandCount-1:0][    Groups-1:0][GroupCountW-1:0] beat_count_s1,
    input logic                                                     valid_s2,
    input logic [   CandCount-1:0]                                  cand_surv_s2,
    input logic [      Groups-1:0][SlotCountW-1:0]                  group_surv_s2,
    input logic [   CandCount-1:0][SlotCountW-1:0]                  group_prefix_s2
);

  typedef struct packed {
    logic [CandCount-1:0] valid;
    logic [CandCount-1:0][MetricW-1:0] metric;
    logic [ListLogSizeW-1:0] list_log2;
    logic node_last;
  } cand_set_t;

  // candidate sets in flight, oldest last

  cand_set_t in_set;
  logic [SortLatency-1:0] hist_valid;
  cand_set_t [SortLatency-1:0] hist_set;

  assign in_set = '{
          valid: node_sort_cand_mask,
          metric: node_sort_cand_metric,
          list_log2: node_sort_list_log2,
          node_last: node_sort_node_last
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid <= '0;
      hist_set   <= '0;
    end else begin
      hist_valid <= {hist_valid[SortLatency-2:0], node_sort_cand_valid};
      hist_set   <= {hist_set[SortLatency-2:0], in_set};
    end
  end

  cand_set_t set;
  assign set = hist_set[SortLatency-1];

  // a is ahead of b: lower metric, then lower candidate index
  function automatic logic ahead(input cand_set_t cands, input int a, input int b);
    return (cands.metric[a] < cands.metric[b]) || ((cands.metric[a] == cands.metric[b]) && (a < b));
  endfunction

  logic chosen_exist;
  logic chosen_unique_order;
  logic chosen_count_ok;
  logic chosen_best;
  logic packed_slots;
  logic min_ok;
  logic metrics_ok;
  logic [CandCount-1:0] chosen;

  always_comb begin
    int valid_count;
    int slot_count;
    int list_size;
    logic [MetricW-1:0] min_seen;

    list_size   = 1 << set.list_log2;
    valid_count = 0;
    for (int c = 0; c < CandCount; c++) begin
      valid_count += int'(set.valid[c]);
    end

    chosen = '0;
    chosen_exist = 1'b1;
    chosen_unique_order = 1'b1;
    packed_slots = 1'b1;
    slot_count = 0;
    min_seen = '1;
    for (int i = 0; i < ListSize; i++) begin
      if (sort_eng_slot_valid[i]) begin
        slot_count++;
        if (!set.valid[sort_eng_slot_source[i]]) begin
          chosen_exist = 1'b0;
        end
        if (chosen[sort_eng_slot_source[i]]) begin
          chosen_unique_order = 1'b0;
        end
        if (i > 0 && sort_eng_slot_valid[i-1] &&
            sort_eng_slot_source[i] <= sort_eng_slot_source[i-1]) begin
          chosen_unique_order = 1'b0;
        end
        if (i > 0 && !sort_eng_slot_valid[i-1]) begin
          packed_slots = 1'b0;
        end
        chosen[sort_eng_slot_source[i]] = 1'b1;
        if (set.metric[sort_eng_slot_source[i]] < min_seen) begin
          min_seen = set.metric[sort_eng_slot_source[i]];
        end
      end
    end
    chosen_count_ok = slot_count == ((valid_count < list_size) ? valid_count : list_size);

    // every survivor is ahead of every valid candidate left out
    chosen_best = 1'b1;
    for (int a = 0; a < CandCount; a++) begin
      for (int b = 0; b < CandCount; b++) begin
        if (chosen[a] && set.valid[b] && !chosen[b] && !ahead(set, a, b)) begin
          chosen_best = 1'b0;
        end
      end
    end

    min_ok = (slot_count == 0) || (sort_eng_min_metric == min_seen);
    metrics_ok = 1'b1;
    for (int i = 0; i < ListSize; i++) begin
      if (sort_eng_slot_valid[i] && (sort_eng_slot_metric[i] !=
              set.metric[sort_eng_slot_source[i]] - sort_eng_min_metric)) begin
        metrics_ok = 1'b0;
      end
    end
  end

  // no list is longer than ListSize
  a_list_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_sort_cand_valid |-> (int'(node_sort_list_log2) <= $clog2(
      ListSize
  )))
  else $error("gal_sort_chk: list size above the slot count");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_eng_surv_valid == hist_valid[SortLatency-1])
  else $error("gal_sort_chk: survivors not exactly SortLatency cycles after candidates");

  a_chosen_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sort_eng_surv_valid |-> chosen_exist)
  else $error("gal_sort_chk: an invalid candidate survived");

  a_chosen_order :
  assert property (@(posedge clk) disable iff (!rst_n) sort_eng_surv_valid |-> chosen_unique_order)
  else $error("gal_sort_chk: survivors not in strictly ascending candidate index");

  a_slots_packed :
  assert property (@(posedge clk) disable iff (!rst_n) sort_eng_surv_valid |-> packed_slots)
  else $error("gal_sort_chk: survivor slots not packed from slot 0");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) sort_eng_surv_valid |-> chosen_count_ok)
  else $error("gal_sort_chk: survivor count is not min(L, valid candidates)");

  a_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) sort_eng_surv_valid |-> chosen_best)
  else $error("gal_sort_chk: survivors are not the L lowest under the tie rule");

  a_min :
  assert property (@(posedge clk) disable iff (!rst_n) sort_eng_surv_valid |-> min_ok)
  else $error("gal_sort_chk: min_metric is not the lowest survivor metric");

  a_metrics :
  assert property (@(posedge clk) disable iff (!rst_n) sort_eng_surv_valid |-> metrics_ok)
  else $error("gal_sort_chk: survivor metric is not candidate metric minus min_metric");

  // the rule at every stage: a candidate survives when fewer than L valid candidates are ahead
  typedef logic [CandCount-1:0][Groups-1:0][GroupCountW-1:0] group_count_t;

  function automatic group_count_t ahead_counts(input cand_set_t cands);
    group_count_t counts;
    for (int c = 0; c < CandCount; c++) begin
      for (int g = 0; g < Groups; g++) begin
        int count;
        count = 0;
        for (int i = 0; i < BeatGroupSize; i++) begin
          int b;
          b = g * BeatGroupSize + i;
          count += int'((b != c) && cands.valid[b] && ahead(cands, b, c));
        end
        counts[c][g] = GroupCountW'(count);
      end
    end
    return counts;
  endfunction

  function automatic logic [CandCount-1:0] lowest(input cand_set_t cands);
    group_count_t counts;
    logic [CandCount-1:0] keep;
    counts = ahead_counts(cands);
    for (int c = 0; c < CandCount; c++) begin
      int rank;
      rank = 0;
      for (int g = 0; g < Groups; g++) rank += int'(counts[c][g]);
      keep[c] = cands.valid[c] && (rank < (1 << cands.list_log2));
    end
    return keep;
  endfunction

  a_stage1 :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 |-> (beat_count_s1 == ahead_counts(
      hist_set[0]
  )) && (list_log2_s1 == hist_set[0].list_log2))
  else $error("gal_sort_chk: first-stage counts differ from the candidates ahead");

  logic [CandCount-1:0] keep_s2;
  logic [Groups-1:0][SlotCountW-1:0] group_keep_s2;
  logic [CandCount-1:0][SlotCountW-1:0] group_before_s2;

  always_comb begin
    keep_s2 = lowest(hist_set[1]);
    for (int g = 0; g < Groups; g++) begin
      group_keep_s2[g] = SlotCountW'($countones(keep_s2[g*BeatGroupSize+:BeatGroupSize]));
    end
    for (int c = 0; c < CandCount; c++) begin
      group_before_s2[c] = '0;
      for (int b = (c / BeatGroupSize) * BeatGroupSize; b < c; b++) begin
        group_before_s2[c] += SlotCountW'(keep_s2[b]);
      end
    end
  end

  a_stage2 :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |->
      (cand_surv_s2 == keep_s2) && (group_surv_s2 == group_keep_s2) &&
      (group_prefix_s2 == group_before_s2))
  else $error("gal_sort_chk: second-stage survivors or their group counts differ from the rule");

  a_rule :
  assert property (@(posedge clk) disable iff (!rst_n) sort_eng_surv_valid |-> ((chosen & ~lowest(
      set
  )) == '0))
  else $error("gal_sort_chk: a survivor has L or more valid candidates ahead of it");

  a_node_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_eng_surv_valid |-> (sort_eng_node_last == set.node_last))
  else $error("gal_sort_chk: node_last not passed through");

endmodule

// attached to every gal_sort_core that is compiled with this file, at its own sizes
bind gal_sort_core gal_sort_chk #(
    .ListSize     (ListSize),
    .CandCount    (CandCount),
    .MetricW      (MetricW),
    .BeatGroupSize(BeatGroupSize)
) u_chk (.*);
