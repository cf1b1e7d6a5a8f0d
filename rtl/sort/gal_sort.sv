module gal_sort
  import gal_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           node_sort_cand_valid,
    input  gal_cand_set_t  node_sort_cand,
    output logic           sort_eng_surv_valid,
    output gal_survivors_t sort_eng_surv
);

  localparam int unsigned GroupSize = (CandMax < 8) ? CandMax : 8;
  localparam int unsigned SourceW = $clog2(CandMax);

  logic [CandMax-1:0] cand_mask;
  logic [CandMax-1:0][PmW-1:0] cand_metric;
  logic [ListMax-1:0][SourceW-1:0] slot_source;

  always_comb begin
    for (int c = 0; c < CandMax; c++) begin
      cand_mask[c]   = node_sort_cand.cand[c].valid;
      cand_metric[c] = node_sort_cand.cand[c].metric;
    end
  end

  // a one-path build has no path bits in its candidate numbers
  for (genvar slot = 0; slot < ListMax; slot++) begin : g_slot
    assign sort_eng_surv.source[slot] = CandIdxW'(slot_source[slot]);
  end

  gal_sort_core #(
      .BeatGroupSize(GroupSize)
  ) u_core (
      .clk                  (clk),
      .rst_n                (rst_n),
      .node_sort_cand_valid (node_sort_cand_valid),
      .node_sort_cand_mask  (cand_mask),
      .node_sort_cand_metric(cand_metric),
      .node_sort_list_log2  (node_sort_cand.list_log2),
      .node_sort_node_last  (node_sort_cand.node_last),
      .sort_eng_surv_valid  (sort_eng_surv_valid),
      .sort_eng_slot_valid  (sort_eng_surv.valid),
      .sort_eng_slot_source (slot_source),
      .sort_eng_slot_metric (sort_eng_surv.metric),
      .sort_eng_min_metric  (sort_eng_surv.min_metric),
      .sort_eng_node_last   (sort_eng_surv.node_last)
  );

endmodule
