module gal_sort_chk
  import gal_pkg::*;
#(
    localparam int unsigned GroupSize = 8,
    localparam int unsigned Groups = CandMax / GroupSize,
    localparam int unsigned GroupCountW = $clog2(GroupSize + 1),
    localparam int unsigned SlotCountW = $clog2(ListMax + 1)
) (
    input logic           clk,
    input logic           rst_n,
    input logic           node_sort_cand_valid,
    input gal_cand_set_t  node_sort_cand,
    input logic           sort_eng_surv_valid,
    input gal_survivors_t sort_eng_surv,

    input logic                                                valid_s1,
    input logic [ListLogW-1:0]                                 list_log2_s1,
    input logic [ CandMax-1:0][Groups-1:0][GroupCountW-1:0] beat_count_s1,
    input logic                                                valid_s2,
    input logic [ CandMax-1:0]                                 cand_surv_s2,
    input logic [  Groups-1:0][SlotCountW-1:0]                 group_surv_s2,
    input logic [ CandMax-1:0][SlotCountW-1:0]                 group_prefix_s2
);

  // candidate sets in flight, oldest last

  logic [SortLatency-1:0] hist_valid;
  gal_cand_set_t [SortLatency-1:0] hist_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid <= '0;
      hist_set   <= '0;
    end else begin
      hist_valid <= {hist_valid[SortLatency-2:0], node_sort_cand_valid};
      hist_set   <= {hist_set[SortLatency-2:0], node_sort_cand};
    end
  end

  gal_cand_set_t set;
  assign set = hist_set[SortLatency-1];

  // a is ahead of b: lower metric, then lower candidate index
  function automatic logic ahead(input gal_cand_set_t cands, input int a, input int b);
    return (cands.cand[a].metric < cands.cand[b].metric) ||
        ((cands.cand[a].metric == cands.cand[b].metric) && (a < b));
  endfunction

  logic chosen_exist;
  logic chosen_unique_order;
  logic chosen_count_ok;
  logic chosen_best;
  logic packed_slots;
  logic min_ok;
  logic metrics_ok;
  logic [CandMax-1:0] chosen;

  always_comb begin
    int valid_count;
    int slot_count;
    int list_size;
    logic [PmW-1:0] min_seen;

    list_size   = 1 << set.list_log2;
    valid_count = 0;
    for (int c = 0; c < CandMax; c++) begin
      valid_count += int'(set.cand[c].valid);
    end

    chosen = '0;
    chosen_exist = 1'b1;
    chosen_unique_order = 1'b1;
    packed_slots = 1'b1;
    slot_count = 0;
    min_seen = '1;
    for (int i = 0; i < ListMax; i++) begin
      if (sort_eng_surv.valid[i]) begin
        slot_count++;
        if (!set.cand[sort_eng_surv.source[i]].valid) begin
          chosen_exist = 1'b0;
        end
        if (chosen[sort_eng_surv.source[i]]) begin
          chosen_unique_order = 1'b0;
        end
        if (i > 0 && sort_eng_surv.valid[i-1] &&
            sort_eng_surv.source[i] <= sort_eng_surv.source[i-1]) begin
          chosen_unique_order = 1'b0;
        end
        if (i > 0 && !sort_eng_surv.valid[i-1]) begin
          packed_slots = 1'b0;
        end
        chosen[sort_eng_surv.source[i]] = 1'b1;
        if (set.cand[sort_eng_surv.source[i]].metric < min_seen) begin
          min_seen = set.cand[sort_eng_surv.source[i]].metric;
        end
      end
    end
    chosen_count_ok = slot_count == ((valid_count < list_size) ? valid_count : list_size);

    // every survivor is ahead of every valid candidate left out
    chosen_best = 1'b1;
    for (int a = 0; a < CandMax; a++) begin
      for (int b = 0; b < CandMax; b++) begin
        if (chosen[a] && set.cand[b].valid && !chosen[b] && !ahead(set, a, b)) begin
          chosen_best = 1'b0;
        end
      end
    end

    min_ok = (slot_count == 0) || (sort_eng_surv.min_metric == min_seen);
    metrics_ok = 1'b1;
    for (int i = 0; i < ListMax; i++) begin
      if (sort_eng_surv.valid[i] && (sort_eng_surv.metric[i] !=
              set.cand[sort_eng_surv.source[i]].metric - sort_eng_surv.min_metric)) begin
        metrics_ok = 1'b0;
      end
    end
  end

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
  typedef logic [CandMax-1:0][Groups-1:0][GroupCountW-1:0] group_count_t;

  function automatic group_count_t ahead_counts(input gal_cand_set_t cands);
    group_count_t counts;
    for (int c = 0; c < CandMax; c++) begin
      for (int g = 0; g < Groups; g++) begin
        int count;
        count = 0;
        for (int i = 0; i < GroupSize; i++) begin
          int b;
          b = g * GroupSize + i;
          count += int'((b != c) && cands.cand[b].valid && ahead(cands, b, c));
        end
        counts[c][g] = GroupCountW'(count);
      end
    end
    return counts;
  endfunction

  function automatic logic [CandMax-1:0] lowest(input gal_cand_set_t cands);
    group_count_t counts;
    logic [CandMax-1:0] keep;
    counts = ahead_counts(cands);
    for (int c = 0; c < CandMax; c++) begin
      int rank;
      rank = 0;
      for (int g = 0; g < Groups; g++) rank += int'(counts[c][g]);
      keep[c] = cands.cand[c].valid && (rank < (1 << cands.list_log2));
    end
    return keep;
  endfunction

  a_stage1 :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 |->
      (beat_count_s1 == ahead_counts(hist_set[0])) && (list_log2_s1 == hist_set[0].list_log2))
  else $error("gal_sort_chk: first-stage counts differ from the candidates ahead");

  logic [CandMax-1:0] keep_s2;
  logic [Groups-1:0][SlotCountW-1:0] group_keep_s2;
  logic [CandMax-1:0][SlotCountW-1:0] group_before_s2;

  always_comb begin
    keep_s2 = lowest(hist_set[1]);
    for (int g = 0; g < Groups; g++) begin
      group_keep_s2[g] = SlotCountW'($countones(keep_s2[g*GroupSize+:GroupSize]));
    end
    for (int c = 0; c < CandMax; c++) begin
      group_before_s2[c] = '0;
      for (int b = (c / GroupSize) * GroupSize; b < c; b++) begin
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
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_eng_surv_valid |-> ((chosen & ~lowest(set)) == '0))
  else $error("gal_sort_chk: a survivor has L or more valid candidates ahead of it");

  a_node_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_eng_surv_valid |-> (sort_eng_surv.node_last == set.node_last))
  else $error("gal_sort_chk: node_last not passed through");

endmodule

// attached to every gal_sort that is compiled with this file
bind gal_sort gal_sort_chk u_chk (.*);
