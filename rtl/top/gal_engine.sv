module gal_engine
  import gal_pkg::*;
#(
    parameter logic [8:0] NodeClassEnable = ConsClassEnable
) (
    input logic clk,
    input logic rst_n,

    // search manager
    input  logic              srch_tree_start_valid,
    output logic              tree_srch_start_ready,
    input  gal_engine_start_t srch_tree_start,
    input  logic              srch_eng_abort,
    output logic              tree_srch_end_valid,
    output logic              crc_srch_verdict_valid,
    input  logic              srch_crc_verdict_ready,
    output gal_verdict_t      crc_srch_verdict,

    // root llr buffers
    output logic                             tree_rrec_root_rd_en,
    output logic [EnginePairW-1:0]           tree_rrec_root_rd_buffer,
    output logic [   RootRowW-1:0]           tree_rrec_root_rd_row_a,
    output logic [   RootRowW-1:0]           tree_rrec_root_rd_row_b,
    input  logic [    FgWidth-1:0][LlrW-1:0] rrec_tree_root_rd_data_a,
    input  logic [    FgWidth-1:0][LlrW-1:0] rrec_tree_root_rd_data_b,

    // schedule buffers and hypothesis context
    output logic                                                        tree_cons_sched_rd_en,
    output logic           [   EnginePairW-1:0]                         tree_cons_sched_rd_buffer,
    output logic           [    SchedAddrW-1:0]                         tree_cons_sched_rd_addr,
    input  gal_sched_rec_t                                              cons_tree_sched_rd_data,
    input  gal_sched_rec_t [PairsPerEngine-1:0]                         cons_tree_sched_first,
    input  gal_hyp_ctx_t   [PairsPerEngine-1:0]                         cons_eng_ctx,
    input  logic           [PairsPerEngine-1:0][DciKMax-1:0][DciKW-1:0] cons_crc_pi
);

  logic node_sort_cand_valid;
  gal_cand_set_t node_sort_cand;
  logic sort_eng_surv_valid;
  gal_survivors_t sort_eng_surv;
  logic node_crc_bits_valid;
  gal_node_bits_t node_crc_bits;
  logic node_crc_rel_valid;
  gal_node_rel_t node_crc_rel;
  logic tree_crc_start_valid;
  gal_engine_start_t tree_crc_start;
  logic tree_crc_end_valid;
  logic tree_crc_end_aborted;
  logic crc_tree_room;
  logic crc_tree_stop;
  logic tree_node_start;
  gal_node_cmd_t tree_node_cmd;
  logic tree_node_go;
  logic tree_node_flush;
  logic tree_node_llr_valid;
  logic tree_node_llr_first;
  logic tree_node_llr_last;
  logic [ListMax-1:0][FgWidth-1:0][LlrW-1:0] tree_node_llr;
  logic node_tree_x_valid;
  logic [ListMax-1:0][NodeMax-1:0] node_tree_x;
  logic node_tree_bits_valid;
  logic node_tree_busy;

  gal_tree u_tree (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .srch_tree_start_valid    (srch_tree_start_valid),
      .tree_srch_start_ready    (tree_srch_start_ready),
      .srch_tree_start          (srch_tree_start),
      .srch_eng_abort           (srch_eng_abort),
      .tree_rrec_root_rd_en     (tree_rrec_root_rd_en),
      .tree_rrec_root_rd_buffer (tree_rrec_root_rd_buffer),
      .tree_rrec_root_rd_row_a  (tree_rrec_root_rd_row_a),
      .tree_rrec_root_rd_row_b  (tree_rrec_root_rd_row_b),
      .rrec_tree_root_rd_data_a (rrec_tree_root_rd_data_a),
      .rrec_tree_root_rd_data_b (rrec_tree_root_rd_data_b),
      .tree_cons_sched_rd_en    (tree_cons_sched_rd_en),
      .tree_cons_sched_rd_buffer(tree_cons_sched_rd_buffer),
      .tree_cons_sched_rd_addr  (tree_cons_sched_rd_addr),
      .cons_tree_sched_rd_data  (cons_tree_sched_rd_data),
      .cons_tree_sched_first    (cons_tree_sched_first),
      .cons_eng_ctx             (cons_eng_ctx),
      .sort_eng_surv_valid      (sort_eng_surv_valid),
      .sort_eng_surv            (sort_eng_surv),
      .tree_crc_start_valid     (tree_crc_start_valid),
      .tree_crc_start           (tree_crc_start),
      .tree_crc_end_valid       (tree_crc_end_valid),
      .tree_crc_end_aborted     (tree_crc_end_aborted),
      .tree_srch_end_valid      (tree_srch_end_valid),
      .crc_tree_room            (crc_tree_room),
      .crc_tree_stop            (crc_tree_stop),
      .tree_node_start          (tree_node_start),
      .tree_node_cmd            (tree_node_cmd),
      .tree_node_go             (tree_node_go),
      .tree_node_flush          (tree_node_flush),
      .tree_node_llr_valid      (tree_node_llr_valid),
      .tree_node_llr_first      (tree_node_llr_first),
      .tree_node_llr_last       (tree_node_llr_last),
      .tree_node_llr            (tree_node_llr),
      .node_tree_x_valid        (node_tree_x_valid),
      .node_tree_x              (node_tree_x),
      .node_tree_bits_valid     (node_tree_bits_valid),
      .node_tree_busy           (node_tree_busy)
  );

  gal_node #(
      .ClassEnable(NodeClassEnable)
  ) u_node (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tree_node_start     (tree_node_start),
      .tree_node_cmd       (tree_node_cmd),
      .tree_node_go        (tree_node_go),
      .tree_node_flush     (tree_node_flush),
      .tree_node_llr_valid (tree_node_llr_valid),
      .tree_node_llr_first (tree_node_llr_first),
      .tree_node_llr_last  (tree_node_llr_last),
      .tree_node_llr       (tree_node_llr),
      .node_tree_x_valid   (node_tree_x_valid),
      .node_tree_x         (node_tree_x),
      .node_tree_bits_valid(node_tree_bits_valid),
      .node_tree_busy      (node_tree_busy),
      .node_sort_cand_valid(node_sort_cand_valid),
      .node_sort_cand      (node_sort_cand),
      .sort_eng_surv_valid (sort_eng_surv_valid),
      .sort_eng_surv       (sort_eng_surv),
      .node_crc_bits_valid (node_crc_bits_valid),
      .node_crc_bits       (node_crc_bits),
      .node_crc_rel_valid  (node_crc_rel_valid),
      .node_crc_rel        (node_crc_rel)
  );

  gal_sort u_sort (
      .clk                 (clk),
      .rst_n               (rst_n),
      .node_sort_cand_valid(node_sort_cand_valid),
      .node_sort_cand      (node_sort_cand),
      .sort_eng_surv_valid (sort_eng_surv_valid),
      .sort_eng_surv       (sort_eng_surv)
  );

  gal_crc u_crc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tree_crc_start_valid  (tree_crc_start_valid),
      .tree_crc_start        (tree_crc_start),
      .tree_crc_end_valid    (tree_crc_end_valid),
      .tree_crc_end_aborted  (tree_crc_end_aborted),
      .sort_eng_surv_valid   (sort_eng_surv_valid),
      .sort_eng_surv         (sort_eng_surv),
      .node_crc_bits_valid   (node_crc_bits_valid),
      .node_crc_bits         (node_crc_bits),
      .node_crc_rel_valid    (node_crc_rel_valid),
      .node_crc_rel          (node_crc_rel),
      .cons_eng_ctx          (cons_eng_ctx),
      .cons_crc_pi           (cons_crc_pi),
      .srch_eng_abort        (srch_eng_abort),
      .crc_tree_room         (crc_tree_room),
      .crc_tree_stop         (crc_tree_stop),
      .crc_srch_verdict_valid(crc_srch_verdict_valid),
      .srch_crc_verdict_ready(srch_crc_verdict_ready),
      .crc_srch_verdict      (crc_srch_verdict)
  );

endmodule
