module gal_tree
  import gal_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          srch_tree_start_valid,
    output logic                                                          tree_srch_start_ready,
    input  gal_engine_start_t                                             srch_tree_start,
    input  logic                                                          srch_eng_abort,
    input  gal_hyp_ctx_t      [PairsPerEngine-1:0]                        cons_eng_ctx,
    output logic                                                          tree_cons_sched_rd_en,
    output logic              [   EnginePairW-1:0]                        tree_cons_sched_rd_buffer,
    output logic              [    SchedAddrW-1:0]                        tree_cons_sched_rd_addr,
    input  gal_sched_rec_t                                                cons_tree_sched_rd_data,
    input  gal_sched_rec_t    [PairsPerEngine-1:0]                        cons_tree_sched_first,
    output logic                                                          tree_rrec_root_rd_en,
    output logic              [   EnginePairW-1:0]                        tree_rrec_root_rd_buffer,
    output logic              [      RootRowW-1:0]                        tree_rrec_root_rd_row_a,
    output logic              [      RootRowW-1:0]                        tree_rrec_root_rd_row_b,
    input  logic              [       FgWidth-1:0][   LlrW-1:0]           rrec_tree_root_rd_data_a,
    input  logic              [       FgWidth-1:0][   LlrW-1:0]           rrec_tree_root_rd_data_b,
    input  logic                                                          sort_eng_surv_valid,
    // metrics are kept in gal_node
    // verilator lint_off UNUSEDSIGNAL
    input  gal_survivors_t                                                sort_eng_surv,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                          crc_tree_room,
    input  logic                                                          crc_tree_stop,
    output logic                                                          tree_crc_start_valid,
    output gal_engine_start_t                                             tree_crc_start,
    output logic                                                          tree_crc_end_valid,
    output logic                                                          tree_crc_end_aborted,
    output logic                                                          tree_srch_end_valid,
    output logic                                                          tree_node_start,
    output gal_node_cmd_t                                                 tree_node_cmd,
    output logic                                                          tree_node_go,
    output logic                                                          tree_node_flush,
    output logic                                                          tree_node_llr_valid,
    output logic                                                          tree_node_llr_first,
    output logic                                                          tree_node_llr_last,
    output logic              [       ListMax-1:0][FgWidth-1:0][LlrW-1:0] tree_node_llr,
    input  logic                                                          node_tree_x_valid,
    input  logic              [       ListMax-1:0][NodeMax-1:0]           node_tree_x,
    input  logic                                                          node_tree_bits_valid,
    input  logic                                                          node_tree_busy
);

  logic exec_fg_op_valid;
  gal_fg_op_t exec_fg_op;
  logic [LogNW-1:0] exec_fg_parent_level;
  logic [LlrRowW-1:0] exec_fg_rd_row_a;
  logic [LlrRowW-1:0] exec_fg_rd_row_b;
  logic fg_busy;
  logic exec_ptr_claim_valid;
  logic [LogNW-1:0] exec_ptr_claim_low;
  logic [LogNW-1:0] exec_ptr_claim_high;
  logic [LogNW-1:0] exec_psum_merge_level;
  logic [LogNW-1:0] exec_psum_merge_top;
  logic [ListMax-1:0][ListIdxW-1:0] ptr_fg_parent;
  logic [ListMax-1:0][FgWidth-1:0] psum_fg_left;
  logic [LogNW-1:0] fg_psum_read_level;
  logic [FgChunkSelW-1:0] fg_psum_read_chunk;
  // verilator lint_off UNUSEDSIGNAL
  // decode cycle and list-step counts, read by the engine testbench
  logic [CycleCountW-1:0] exec_cycle_count;
  logic [StepCountW-1:0] exec_step_count;
  logic exec_decode_done;
  // verilator lint_on UNUSEDSIGNAL
  logic [ListMax-1:0] slot_valid_q;
  logic [ListMax-1:0][ListIdxW-1:0] surv_parent;

  always_comb begin
    for (int slot = 0; slot < ListMax; slot++) begin
      surv_parent[slot] = sort_eng_surv.source[slot][CandIdxW-1-:ListIdxW];
    end
  end

  // slot validity, also kept by gal_node and gal_crc
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else if (tree_node_start) begin
      slot_valid_q <= ListMax'(1);
    end else if (sort_eng_surv_valid) begin
      slot_valid_q <= sort_eng_surv.valid;
    end
  end

  assign tree_srch_end_valid = tree_crc_end_valid;

  gal_tree_exec u_exec (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .srch_tree_start_valid    (srch_tree_start_valid),
      .tree_srch_start_ready    (tree_srch_start_ready),
      .srch_tree_start          (srch_tree_start),
      .srch_eng_abort           (srch_eng_abort),
      .cons_eng_ctx             (cons_eng_ctx),
      .tree_cons_sched_rd_en    (tree_cons_sched_rd_en),
      .tree_cons_sched_rd_buffer(tree_cons_sched_rd_buffer),
      .tree_cons_sched_rd_addr  (tree_cons_sched_rd_addr),
      .cons_tree_sched_rd_data  (cons_tree_sched_rd_data),
      .cons_tree_sched_first    (cons_tree_sched_first),
      .tree_rrec_root_rd_en     (tree_rrec_root_rd_en),
      .tree_rrec_root_rd_buffer (tree_rrec_root_rd_buffer),
      .tree_rrec_root_rd_row_a  (tree_rrec_root_rd_row_a),
      .tree_rrec_root_rd_row_b  (tree_rrec_root_rd_row_b),
      .sort_eng_surv_valid      (sort_eng_surv_valid),
      .sort_eng_surv_node_last  (sort_eng_surv.node_last),
      .crc_tree_room            (crc_tree_room),
      .crc_tree_stop            (crc_tree_stop),
      .tree_crc_start_valid     (tree_crc_start_valid),
      .tree_crc_start           (tree_crc_start),
      .tree_crc_end_valid       (tree_crc_end_valid),
      .tree_crc_end_aborted     (tree_crc_end_aborted),
      .exec_fg_op_valid         (exec_fg_op_valid),
      .exec_fg_op               (exec_fg_op),
      .exec_fg_parent_level     (exec_fg_parent_level),
      .exec_fg_rd_row_a         (exec_fg_rd_row_a),
      .exec_fg_rd_row_b         (exec_fg_rd_row_b),
      .fg_busy                  (fg_busy),
      .exec_ptr_claim_valid     (exec_ptr_claim_valid),
      .exec_ptr_claim_low       (exec_ptr_claim_low),
      .exec_ptr_claim_high      (exec_ptr_claim_high),
      .exec_psum_merge_level    (exec_psum_merge_level),
      .exec_psum_merge_top      (exec_psum_merge_top),
      .tree_node_start          (tree_node_start),
      .tree_node_cmd            (tree_node_cmd),
      .tree_node_go             (tree_node_go),
      .tree_node_flush          (tree_node_flush),
      .node_tree_busy           (node_tree_busy),
      .node_tree_bits_valid     (node_tree_bits_valid),
      .exec_cycle_count         (exec_cycle_count),
      .exec_step_count          (exec_step_count),
      .exec_decode_done         (exec_decode_done)
  );

  gal_tree_ptr u_ptr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .surv_valid          (sort_eng_surv_valid),
      .surv_slot_valid     (sort_eng_surv.valid),
      .surv_parent         (surv_parent),
      .exec_ptr_claim_valid(exec_ptr_claim_valid),
      .exec_ptr_claim_low  (exec_ptr_claim_low),
      .exec_ptr_claim_high (exec_ptr_claim_high),
      .exec_ptr_read_level (exec_fg_parent_level),
      .ptr_fg_parent       (ptr_fg_parent)
  );

  gal_tree_psum u_psum (
      .clk                  (clk),
      .surv_valid           (sort_eng_surv_valid),
      .surv_slot_valid      (sort_eng_surv.valid),
      .surv_parent          (surv_parent),
      .exec_psum_merge_valid(node_tree_x_valid),
      .exec_psum_merge_level(exec_psum_merge_level),
      .exec_psum_merge_top  (exec_psum_merge_top),
      .node_tree_x          (node_tree_x),
      .fg_psum_read_level   (fg_psum_read_level),
      .fg_psum_read_chunk   (fg_psum_read_chunk),
      .psum_fg_left         (psum_fg_left)
  );

  gal_tree_fg u_fg (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .exec_fg_op_valid        (exec_fg_op_valid),
      .exec_fg_op              (exec_fg_op),
      .exec_fg_rd_row_a        (exec_fg_rd_row_a),
      .exec_fg_rd_row_b        (exec_fg_rd_row_b),
      .slot_valid              (slot_valid_q),
      .ptr_fg_parent           (ptr_fg_parent),
      .psum_fg_left            (psum_fg_left),
      .rrec_tree_root_rd_data_a(rrec_tree_root_rd_data_a),
      .rrec_tree_root_rd_data_b(rrec_tree_root_rd_data_b),
      .fg_node_llr_valid       (tree_node_llr_valid),
      .fg_node_llr_first       (tree_node_llr_first),
      .fg_node_llr_last        (tree_node_llr_last),
      .fg_node_llr             (tree_node_llr),
      .fg_psum_read_level      (fg_psum_read_level),
      .fg_psum_read_chunk      (fg_psum_read_chunk),
      .fg_busy                 (fg_busy)
  );

endmodule
