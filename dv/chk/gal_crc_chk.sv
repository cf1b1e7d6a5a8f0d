module gal_crc_chk
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ports of gal_crc
    input logic                                                        tree_crc_start_valid,
    input logic                                                        tree_crc_end_valid,
    input logic                                                        tree_crc_end_aborted,
    input logic                                                        sort_eng_surv_valid,
    input logic                                                        node_crc_bits_valid,
    input gal_node_bits_t                                              node_crc_bits,
    input logic                                                        node_crc_rel_valid,
    input gal_hyp_ctx_t   [PairsPerEngine-1:0]                         cons_eng_ctx,
    input logic           [PairsPerEngine-1:0][DciKMax-1:0][DciKW-1:0] cons_crc_pi,
    input logic                                                        crc_srch_verdict_valid,
    input logic                                                        srch_crc_verdict_ready,
    input gal_verdict_t                                                crc_srch_verdict,

    // internal
    input logic                             event_push,
    input logic                             event_push_ready,
    input logic                             map_pending,
    input logic              [AbandonW-1:0] path_threshold,
    input logic                             path_stop,
    input logic                             path_stopped,
    input logic                             path_end_hit,
    input logic              [   DciKW-1:0] decode_k,
    input logic              [   DciKW-1:0] info_count,
    input logic                             path_end,
    input logic                             path_start,
    input logic                             path_map,
    input logic                             path_node_done,
    input logic                             path_rel_pending,
    input logic              [ ListMax-1:0] path_slot_valid,
    input logic              [ ListMax-1:0] path_slot_fail,
    input logic              [ ListMax-1:0] path_winner,
    input logic                             out_push,
    input gal_verdict_t                     out_verdict,
    input gal_crc_winner_t                  out_winner,
    input logic                             seq_start,
    input gal_engine_start_t                seq_start_event
);

  // crc24c of 24 ones and the payload, computed bit-serially, with the rnti on the last 16 bits
  function automatic logic [DciCrcW-1:0] dci_crc(input logic [PayloadW-1:0] payload, input int a,
                                                 input logic [RntiW-1:0] rnti);
    logic [DciCrcW-1:0] rem;
    logic feedback;
    rem = '0;
    for (int i = 0; i < DciCrcW + a; i++) begin
      feedback = rem[DciCrcW-1] ^ ((i < DciCrcW) ? 1'b1 : payload[i-DciCrcW]);
      rem = {rem[DciCrcW-2:0], 1'b0} ^ (feedback ? CrcPoly : '0);
    end
    return rem ^ DciCrcW'(rnti);
  endfunction

  // a reported hit: its decided crc bits match the payload under the reported rnti

  logic hit_crc_ok;
  logic hit_payload_ok;

  always_comb begin
    logic [DciCrcW-1:0] parity;
    int a;
    int k;
    int index;

    a = int'(out_winner.a);
    k = int'(out_winner.k);
    parity = dci_crc(out_verdict.payload, a,
                     cons_eng_ctx[out_winner.buffer].rnti[out_verdict.rnti_index]);
    hit_crc_ok = 1'b1;
    hit_payload_ok = 1'b1;
    for (int j = 0; j < CrcKMax; j++) begin
      if (j < k) begin
        index = int'(cons_crc_pi[out_winner.buffer][j]);
        if (index >= a) begin
          if (out_winner.bits[j] != parity[DciCrcW-1-(index-a)]) begin
            hit_crc_ok = 1'b0;
          end
        end else if (out_verdict.payload[index] != out_winner.bits[j]) begin
          hit_payload_ok = 1'b0;
        end
      end
    end
    for (int i = 0; i < PayloadW; i++) begin
      if (i >= a && out_verdict.payload[i]) begin
        hit_payload_ok = 1'b0;
      end
    end
  end

  a_hit_crc :
  assert property (@(posedge clk) disable iff (!rst_n) (out_push && out_verdict.hit) |-> hit_crc_ok)
  else $error("gal_crc_chk: hit reported without a full CRC and RNTI match");

  a_hit_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_push && out_verdict.hit) |-> hit_payload_ok)
  else $error("gal_crc_chk: payload is not the deinterleaved information bits of the winner");

  a_hit_rnti_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_push && out_verdict.hit) |-> out_winner.rnti_mask[out_verdict.rnti_index])
  else $error("gal_crc_chk: reported RNTI was cleared from the winner's mask");

  a_hit_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_push |-> !(out_verdict.hit && out_verdict.aborted))
  else $error("gal_crc_chk: aborted verdict reports a hit");

  // the winner: never flagged, and there is one whenever an unflagged path is valid

  a_winner_unflagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_end |-> ((path_winner & (path_slot_fail | ~path_slot_valid)) == '0))
  else $error("gal_crc_chk: a flagged or invalid path was chosen");

  a_winner_one :
  assert property (@(posedge clk) disable iff (!rst_n) path_end |-> ($countones(
      path_winner
  ) == ((|(path_slot_valid & ~path_slot_fail)) ? 1 : 0)))
  else $error("gal_crc_chk: not exactly one winner among the unflagged paths");

  // engine protocol

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_push_ready)
  else $error("gal_crc_chk: engine event queue overflow");

  a_bits_after_last_map :
  assert property (@(posedge clk) disable iff (!rst_n) node_crc_bits_valid |-> !map_pending)
  else $error("gal_crc_chk: node bits while a survivor map of the node is still merging");

  // a stopped decode reports no hit, and a verdict without a hit carries no payload

  a_stop_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (path_end && path_stopped) |-> !path_end_hit)
  else $error("gal_crc_chk: a stopped decode reports a hit");

  a_miss_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_push && !out_verdict.hit) |->
          (out_verdict.payload == '0 && out_verdict.rnti_index == '0 &&
           out_verdict.abs_metric == '0))
  else $error("gal_crc_chk: a verdict without a hit carries a payload, RNTI or metric");

  // flags are sticky and inherited, so a stop without the rule leaves every path flagged
  a_no_rule_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (path_stop && (path_threshold == '0)) |->
          ((path_slot_valid != '0) && ((path_slot_valid & ~path_slot_fail) == '0)))
  else $error("gal_crc_chk: a decode with threshold 0 stopped on the abandonment rule");

  a_bits_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(node_crc_bits_valid && (sort_eng_surv_valid || tree_crc_start_valid)))
  else $error("gal_crc_chk: node bits in the same cycle as survivors or a start");

  a_end_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tree_crc_end_valid && !tree_crc_end_aborted) |->
          !(node_crc_bits_valid || sort_eng_surv_valid || tree_crc_start_valid))
  else $error("gal_crc_chk: a decode end in the same cycle as another engine event");

  a_rel_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_crc_rel_valid |->
          !(node_crc_bits_valid || sort_eng_surv_valid || tree_crc_start_valid || tree_crc_end_valid))
  else $error("gal_crc_chk: node reliabilities in the same cycle as another engine event");

  // every node's first survivor map finds that node's reliabilities waiting
  logic node_first_map_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_first_map_q <= 1'b0;
    end else if (path_start || path_node_done) begin
      node_first_map_q <= 1'b1;
    end else if (path_map) begin
      node_first_map_q <= 1'b0;
    end
  end

  a_rel_before_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      (path_map && node_first_map_q) |-> path_rel_pending)
  else $error("gal_crc_chk: a node's first survivor map came before its reliabilities");

  a_info_count :
  assert property (@(posedge clk) disable iff (!rst_n) info_count <= decode_k)
  else $error("gal_crc_chk: more information bits than K");

  a_info_in_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_crc_bits_valid |-> ((node_crc_bits.size > NodeMax) ||
          ((node_crc_bits.info_mask >> node_crc_bits.size) == '0)))
  else $error("gal_crc_chk: information mask beyond the node size");

  // verdict handshake, and one verdict per decode with at most one per buffer pair waiting

  a_verdict_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (crc_srch_verdict_valid && !srch_crc_verdict_ready) |=>
          (crc_srch_verdict_valid && $stable(
      crc_srch_verdict
  )))
  else $error("gal_crc_chk: verdict dropped or changed before it was taken");

  int unsigned starts;
  int unsigned verdicts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts   <= 0;
      verdicts <= 0;
    end else begin
      starts   <= starts + (tree_crc_start_valid ? 1 : 0);
      verdicts <= verdicts + ((crc_srch_verdict_valid && srch_crc_verdict_ready) ? 1 : 0);
    end
  end

  a_verdict_count :
  assert property (@(posedge clk) disable iff (!rst_n) verdicts <= starts)
  else $error("gal_crc_chk: more verdicts than decodes");

  a_decodes_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_crc_start_valid |-> (starts - verdicts < 2))
  else $error("gal_crc_chk: a decode started with two verdicts outstanding");

  // the context and interleaver table that gal_crc reads belong to the decode it works on,
  // also while the engine runs the next decode in the other buffer pair
  start_reads_own_context :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_start |-> cons_eng_ctx[seq_start_event.buffer].tag == seq_start_event.tag)
  else $error("%m: decode start reads the context of another hypothesis");

  verdict_reads_own_context :
  assert property (@(posedge clk) disable iff (!rst_n)
                   crc_srch_verdict_valid |->
                   cons_eng_ctx[crc_srch_verdict.buffer].tag == crc_srch_verdict.tag)
  else $error("%m: verdict leaves after its buffer pair was given to another hypothesis");

endmodule

// attached to every gal_crc that is compiled with this file
bind gal_crc gal_crc_chk u_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .tree_crc_start_valid  (tree_crc_start_valid),
    .tree_crc_end_valid    (tree_crc_end_valid),
    .tree_crc_end_aborted  (tree_crc_end_aborted),
    .sort_eng_surv_valid   (sort_eng_surv_valid),
    .node_crc_bits_valid   (node_crc_bits_valid),
    .node_crc_bits         (node_crc_bits),
    .node_crc_rel_valid    (node_crc_rel_valid),
    .cons_eng_ctx          (cons_eng_ctx),
    .cons_crc_pi           (cons_crc_pi),
    .crc_srch_verdict_valid(crc_srch_verdict_valid),
    .srch_crc_verdict_ready(srch_crc_verdict_ready),
    .crc_srch_verdict      (crc_srch_verdict),
    .event_push            (intake_push),
    .event_push_ready      (event_push_ready),
    .map_pending           (map_pending_q),
    .path_threshold        (u_path.ctx_threshold_q),
    .path_stop             (u_path.path_stop),
    .path_stopped          (u_path.stopped_q),
    .path_end_hit          (u_path.end_winner.hit),
    .decode_k              (decode_k_q),
    .info_count            (info_count_q),
    .path_end              (u_path.op_end && u_path.path_op_ready),
    .path_start            (u_path.op_start),
    .path_map              (u_path.op_map),
    .path_node_done        (u_path.op_bits && u_path.path_op.group_last),
    .path_rel_pending      (u_path.rel_pending_q),
    .path_slot_valid       (u_path.slot_valid_q),
    .path_slot_fail        (u_path.slot_fail),
    .path_winner           (u_path.winner),
    .out_push              (u_out.verdict_push),
    .out_verdict           (u_out.verdict_q),
    .out_winner            (u_out.winner_q),
    .seq_start             (seq_advance && (event_head.kind == CRC_OP_START)),
    .seq_start_event       (head_start)
);
