module gal_tree_chk
  import gal_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         srch_tree_start_valid,
    input logic                         tree_srch_start_ready,
    input logic                         tree_crc_start_valid,
    input logic                         tree_crc_end_valid,
    input logic                         tree_crc_end_aborted,
    input logic                         crc_tree_room,
    input logic                         crc_tree_stop,
    input logic                         srch_eng_abort,
    input logic                         sort_eng_surv_valid,
    input gal_survivors_t               sort_eng_surv,
    input logic                         node_tree_bits_valid,
    input logic                         tree_node_cmd_decode_last,
    input logic                         tree_rrec_root_rd_en,
    input logic                         tree_cons_sched_rd_en,
    input logic                         tree_node_go,
    input logic                         stop_seen,
    input logic                         tree_node_flush,
    input logic           [ListMax-1:0] slot_valid_q,
    input logic           [        2:0] fg_stage_valid,
    input gal_engine_start_t            srch_tree_start,
    input gal_hyp_ctx_t      [     1:0] cons_eng_ctx
);

  // cycles from a stop to the decode's end, as given in the decoder chapter
  localparam int unsigned StopEndMax = 8;

  logic open_q;
  logic last_bits_q;
  logic abort_seen_q;
  logic stop_reported_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      last_bits_q <= 1'b0;
      abort_seen_q <= 1'b0;
      stop_reported_q <= 1'b0;
    end else begin
      if (tree_crc_start_valid) begin
        open_q <= 1'b1;
        last_bits_q <= 1'b0;
        abort_seen_q <= srch_eng_abort;
        stop_reported_q <= 1'b0;
      end else if (tree_crc_end_valid) begin
        open_q <= 1'b0;
      end
      if (open_q && srch_eng_abort) begin
        abort_seen_q <= 1'b1;
      end
      if (node_tree_bits_valid && tree_node_cmd_decode_last) begin
        last_bits_q <= 1'b1;
      end
      if (open_q && crc_tree_stop) begin
        stop_reported_q <= 1'b1;
      end
    end
  end

  // one end for every start
  a_start_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) tree_crc_start_valid |-> !open_q);
  a_end_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) tree_crc_end_valid |-> open_q);
  a_accept_starts_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (srch_tree_start_valid && tree_srch_start_ready) |=> tree_crc_start_valid);
  a_ready_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (open_q || tree_crc_start_valid) |-> !tree_srch_start_ready);

  // nothing moves outside a decode
  a_no_surv_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !open_q |-> !sort_eng_surv_valid);
  // the first root read goes out with the start
  a_no_root_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(open_q || tree_crc_start_valid) |-> !tree_rrec_root_rd_en);
  a_no_sched_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !open_q |-> !tree_cons_sched_rd_en);

  // a normal end comes after the final node, an early one after a stop
  a_end_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tree_crc_end_valid && !tree_crc_end_aborted) |-> (last_bits_q || stop_reported_q));
  a_abort_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tree_crc_end_valid && abort_seen_q) |-> tree_crc_end_aborted);

  // a node starts only with room in the crc queue
  a_go_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) tree_node_go |-> crc_tree_room);

  // a stop ends the decode like an abort, within a fixed number of cycles
  int unsigned stop_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_age_q <= 0;
    end else if (tree_crc_end_valid || !open_q) begin
      stop_age_q <= 0;
    end else if (crc_tree_stop || stop_age_q != 0) begin
      stop_age_q <= stop_age_q + 1;
    end
  end

  // a stop taken by the running decode flushes gal_node from the next cycle, as an abort does
  a_stop_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) stop_seen |=> tree_node_flush);

  a_stop_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stop_age_q <= StopEndMax)
  else $error("gal_tree_chk: decode still open %0d cycles after a stop", stop_age_q);

  // the drain leaves no f/g operation of the ended decode in flight, waiting or issued
  logic [1:0] fg_idle_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fg_idle_history_q <= '0;
    end else begin
      fg_idle_history_q <= {fg_idle_history_q[0], fg_stage_valid == '0};
    end
  end

  a_drain_fg_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_crc_end_valid |-> fg_idle_history_q[0] && (fg_stage_valid == '0))
  else $error("gal_tree_chk: decode ended with an f/g operation in flight");

  // survivors come from live slots and fill the lowest slots
  function automatic logic parents_live(input gal_survivors_t surv, input logic [ListMax-1:0] live);
    for (int slot = 0; slot < ListMax; slot++) begin
      if (surv.valid[slot] && !live[surv.source[slot][CandIdxW-1-:ListIdxW]]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_surv_parent_live :
  assert property (@(posedge clk) disable iff (!rst_n) sort_eng_surv_valid |-> parents_live(
      sort_eng_surv, slot_valid_q
  ));
  a_surv_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_eng_surv_valid |-> (sort_eng_surv.valid != '0
      && ((sort_eng_surv.valid & (sort_eng_surv.valid + ListMax'(1))) == '0)));

  start_reads_own_context :
  assert property (@(posedge clk) disable iff (!rst_n)
                   srch_tree_start_valid && tree_srch_start_ready |->
                   cons_eng_ctx[srch_tree_start.buffer].tag == srch_tree_start.tag)
  else $error("%m: start accepted on a buffer pair that holds another hypothesis");

endmodule

// attached to every gal_tree that is compiled with this file
bind gal_tree gal_tree_chk u_tree_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .srch_tree_start_valid    (srch_tree_start_valid),
    .tree_srch_start_ready    (tree_srch_start_ready),
    .tree_crc_start_valid     (tree_crc_start_valid),
    .tree_crc_end_valid       (tree_crc_end_valid),
    .tree_crc_end_aborted     (tree_crc_end_aborted),
    .crc_tree_room            (crc_tree_room),
    .crc_tree_stop            (crc_tree_stop),
    .srch_eng_abort           (srch_eng_abort),
    .sort_eng_surv_valid      (sort_eng_surv_valid),
    .sort_eng_surv            (sort_eng_surv),
    .node_tree_bits_valid     (node_tree_bits_valid),
    .tree_node_cmd_decode_last(tree_node_cmd.decode_last),
    .tree_rrec_root_rd_en     (tree_rrec_root_rd_en),
    .tree_cons_sched_rd_en    (tree_cons_sched_rd_en),
    .tree_node_go             (tree_node_go),
    .stop_seen                (u_exec.stop_seen),
    .tree_node_flush          (tree_node_flush),
    .slot_valid_q             (slot_valid_q),
    .fg_stage_valid           ({
      u_exec.exec_fg_op_valid, u_fg.s1_valid_q, u_fg.s2_valid_q
    }),
    .srch_tree_start          (srch_tree_start),
    .cons_eng_ctx             (cons_eng_ctx)
);
