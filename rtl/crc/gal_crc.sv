module gal_crc
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // engine
    input  logic              tree_crc_start_valid,
    input  gal_engine_start_t tree_crc_start,
    input  logic              tree_crc_end_valid,
    input  logic              tree_crc_end_aborted,
    input  logic              sort_eng_surv_valid,
    input  gal_survivors_t    sort_eng_surv,
    input  logic              node_crc_bits_valid,
    input  gal_node_bits_t    node_crc_bits,
    output logic              crc_tree_room,
    input  logic              node_crc_rel_valid,
    input  gal_node_rel_t     node_crc_rel,
    output logic              crc_tree_stop,

    // hypothesis context
    input gal_hyp_ctx_t [PairsPerEngine-1:0]                         cons_eng_ctx,
    input logic         [PairsPerEngine-1:0][DciKMax-1:0][DciKW-1:0] cons_crc_pi,

    // job manager
    input  logic         srch_eng_abort,
    output logic         crc_srch_verdict_valid,
    input  logic         srch_crc_verdict_ready,
    output gal_verdict_t crc_srch_verdict
);

  // a node leaves at most three events (reliabilities, merged survivor map, bits). the room
  // flag is a cycle late, and a decode's end is not held back, so room means five free entries.
  localparam int unsigned EventDepth = 8;
  localparam int unsigned EventReserve = 5;
  localparam int unsigned EventCountW = $clog2(EventDepth + 1);
  localparam int unsigned GroupCount = NodeMax / CrcLanes;
  localparam int unsigned GroupIdxW = $clog2(GroupCount);
  localparam int unsigned LaneIdxW = $clog2(CrcLanes);
  localparam int unsigned LaneCountW = $clog2(CrcLanes + 1);
  localparam int unsigned WindowIdxW = LaneIdxW + 1;

  // node bits with the rank of each information bit within its group of u positions
  typedef struct packed {
    logic [ListMax-1:0][NodeMax-1:0] u;
    logic [NodeMax-1:0] info_mask;
    logic [GroupCount-1:0] group_any;
    logic [GroupCount-1:0][LaneCountW-1:0] group_count;
    logic [NodeMax-1:0][LaneIdxW-1:0] rank;
  } bits_event_t;

  localparam int unsigned EventDataW = $bits(bits_event_t);

  typedef struct packed {
    gal_crc_op_e kind;
    logic [EventDataW-1:0] data;
  } event_t;

  // the list steps of a node merged into one map, with the sum of their minimum metrics
  typedef struct packed {
    logic [AbsPmW-1:0] min_sum;
    gal_survivors_t surv;
  } map_event_t;

  // intake: every engine event is queued in arrival order

  bits_event_t intake_bits;

  always_comb begin
    intake_bits.u = node_crc_bits.u;
    intake_bits.info_mask = node_crc_bits.info_mask;
    for (int g = 0; g < GroupCount; g++) begin
      intake_bits.group_any[g] = |node_crc_bits.info_mask[g*CrcLanes+:CrcLanes];
      intake_bits.group_count[g] =
          LaneCountW'($countones(node_crc_bits.info_mask[g*CrcLanes+:CrcLanes]));
      for (int p = 0; p < CrcLanes; p++) begin
        intake_bits.rank[g*CrcLanes+p] = '0;
        for (int q = 0; q < p; q++) begin
          intake_bits.rank[g*CrcLanes+p] = intake_bits.rank[g*CrcLanes+p] +
              LaneIdxW'(node_crc_bits.info_mask[g*CrcLanes+q]);
        end
      end
    end
  end

  logic   intake_active_q;
  logic   intake_abort_q;
  logic   intake_stop_q;
  logic   intake_decode_q;
  logic   intake_drop;
  event_t intake_event;
  logic   intake_push;
  logic   event_push_ready;

  assign intake_drop = !intake_active_q || intake_abort_q || intake_stop_q;

  // survivor maps of one node merged: parents compose and the minimum metrics add up, so the
  // slots leave the node exactly as they would after each step in turn
  logic map_pending_q;
  map_event_t map_held_q;
  map_event_t map_merged;

  always_comb begin
    map_merged.surv = sort_eng_surv;
    map_merged.min_sum = AbsPmW'(sort_eng_surv.min_metric);
    if (map_pending_q) begin
      for (int s = 0; s < ListMax; s++) begin
        map_merged.surv.source[s][CandIdxW-1-:ListIdxW] =
            map_held_q.surv.source[sort_eng_surv.source[s][CandIdxW-1-:ListIdxW]]
            [CandIdxW-1-:ListIdxW];
      end
      if ({1'b0, map_held_q.min_sum} + (AbsPmW + 1)'(sort_eng_surv.min_metric)
          > (AbsPmW + 1)'({AbsPmW{1'b1}})) begin
        map_merged.min_sum = '1;
      end else begin
        map_merged.min_sum = map_held_q.min_sum + AbsPmW'(sort_eng_surv.min_metric);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_pending_q <= 1'b0;
    end else if (tree_crc_start_valid || tree_crc_end_valid || intake_drop) begin
      map_pending_q <= 1'b0;
    end else if (sort_eng_surv_valid) begin
      map_pending_q <= !sort_eng_surv.node_last;
    end
  end

  always_ff @(posedge clk) begin
    if (sort_eng_surv_valid) begin
      map_held_q <= map_merged;
    end
  end

  always_comb begin
    intake_event = '0;
    intake_push  = 1'b0;
    if (tree_crc_start_valid) begin
      intake_event.kind = CRC_OP_START;
      intake_event.data = EventDataW'(tree_crc_start);
      intake_push = 1'b1;
    end else if (tree_crc_end_valid) begin
      intake_event.kind = CRC_OP_END;
      intake_event.data = EventDataW'(tree_crc_end_aborted || intake_abort_q || srch_eng_abort);
      intake_push = intake_active_q;
    end else if (sort_eng_surv_valid) begin
      intake_event.kind = CRC_OP_MAP;
      intake_event.data = EventDataW'(map_merged);
      intake_push = !intake_drop && sort_eng_surv.node_last;
    end else if (node_crc_bits_valid) begin
      intake_event.kind = CRC_OP_BITS;
      intake_event.data = intake_bits;
      intake_push = !intake_drop;
    end else if (node_crc_rel_valid) begin
      intake_event.kind = CRC_OP_REL;
      intake_event.data = EventDataW'(node_crc_rel);
      intake_push = !intake_drop;
    end
  end

  logic stop_current;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_active_q <= 1'b0;
      intake_abort_q  <= 1'b0;
      intake_stop_q   <= 1'b0;
      intake_decode_q <= 1'b0;
    end else begin
      if (tree_crc_start_valid) begin
        intake_active_q <= 1'b1;
        intake_abort_q  <= srch_eng_abort;
        intake_stop_q   <= 1'b0;
        intake_decode_q <= !intake_decode_q;
      end else if (tree_crc_end_valid) begin
        intake_active_q <= 1'b0;
      end else begin
        if (srch_eng_abort && intake_active_q) begin
          intake_abort_q <= 1'b1;
        end
        if (stop_current) begin
          intake_stop_q <= 1'b1;
        end
      end
    end
  end

  logic event_valid;
  logic event_pop;
  event_t event_head;
  logic [EventCountW-1:0] event_count;

  gal_fifo #(
      .Width($bits(event_t)),
      .Depth(EventDepth)
  ) u_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(intake_push),
      .push_ready(event_push_ready),
      .push_data (intake_event),
      .pop_valid (event_valid),
      .pop_ready (event_pop),
      .pop_data  (event_head),
      .count     (event_count)
  );

  // sequencer: splits node bits into groups of CrcLanes u positions

  logic [EnginePairW-1:0] decode_buffer_q;
  logic [HypTagW-1:0] decode_tag_q;
  logic [DciAW-1:0] decode_a_q;
  logic [DciKW-1:0] decode_k_q;
  logic [RntiCountW-1:0] decode_rnti_count_q;
  logic [RntiMax-1:0][RntiW-1:0] decode_rnti_q;
  logic [AbandonW-1:0] decode_threshold_q;
  logic [LogNW-1:0] decode_n_log2_q;
  logic seq_decode_q;
  logic [DciKW-1:0] info_count_q;
  logic [GroupIdxW-1:0] group_q;

  gal_engine_start_t head_start;
  bits_event_t head_bits;
  logic [CrcLanes-1:0] group_info;
  logic [LaneCountW-1:0] group_count;
  logic [CrcLanes-1:0][LaneIdxW-1:0] group_rank;
  logic [LaneIdxW-1:0] lane_offset;
  logic [WindowIdxW:0] window_end;

  logic col_head_pop;
  logic [1:0] col_chunk_valid;
  logic [1:0][CrcLanes-1:0] col_chunk_crc;
  logic [1:0][CrcLanes-1:0][DciCrcW-1:0] col_chunk_vec;
  logic [DciCrcW-1:0] col_seed;

  map_event_t head_map;

  assign head_start  = gal_engine_start_t'(event_head.data[$bits(gal_engine_start_t)-1:0]);
  assign head_map    = map_event_t'(event_head.data[$bits(map_event_t)-1:0]);
  assign head_bits   = bits_event_t'(event_head.data);
  assign lane_offset = info_count_q[LaneIdxW-1:0];

  // groups without an information bit are skipped
  logic [GroupCount-1:0] group_left;
  logic [GroupIdxW-1:0] group_cur;
  logic group_more;

  always_comb begin
    for (int g = 0; g < GroupCount; g++) begin
      group_left[g] = head_bits.group_any[g] && (GroupIdxW'(g) >= group_q);
    end
    group_cur = '0;
    for (int g = GroupCount - 1; g >= 0; g--) begin
      if (group_left[g]) begin
        group_cur = GroupIdxW'(g);
      end
    end
    group_more = 1'b0;
    for (int g = 0; g < GroupCount; g++) begin
      if (group_left[g] && (GroupIdxW'(g) > group_cur)) begin
        group_more = 1'b1;
      end
    end

    group_info  = head_bits.info_mask[group_cur*CrcLanes+:CrcLanes];
    group_count = head_bits.group_count[group_cur];
    group_rank  = head_bits.rank[group_cur*CrcLanes+:CrcLanes];
  end

  assign window_end = (WindowIdxW + 1)'(lane_offset) + (WindowIdxW + 1)'(group_count);

  // a group needs the head chunk, and the next one when it runs past the head
  logic group_cols_ready;
  logic path_op_ready;
  logic seq_valid_q;
  gal_crc_op_t seq_op_q;
  logic [AbsPmW-1:0] seq_min_sum_q;
  logic seq_advance;
  logic head_done;

  // the column unit restarts the cycle after a start, and its old chunks are not used meanwhile
  logic col_start_q;

  assign group_cols_ready = (group_count == '0) || (!col_start_q && col_chunk_valid[0] &&
      ((window_end <= (WindowIdxW + 1)'(CrcLanes)) || col_chunk_valid[1]));
  assign seq_advance = event_valid && (!seq_valid_q || path_op_ready) &&
      ((event_head.kind != CRC_OP_BITS) || group_cols_ready);
  assign head_done = (event_head.kind != CRC_OP_BITS) || !group_more;
  assign event_pop = seq_advance && head_done;
  assign col_head_pop = seq_advance && (event_head.kind == CRC_OP_BITS) && (group_count != '0) &&
      (window_end >= (WindowIdxW + 1)'(CrcLanes));

  gal_crc_op_t seq_op;

  // the column window is aligned to the information count before the group arrives
  logic [2*CrcLanes-1:0][DciCrcW-1:0] window_col;
  logic [2*CrcLanes-1:0] window_crc;
  logic [CrcLanes-1:0][DciCrcW-1:0] lane_col;
  logic [CrcLanes-1:0] lane_crc;

  assign window_col = {col_chunk_vec[1], col_chunk_vec[0]};
  assign window_crc = {col_chunk_crc[1], col_chunk_crc[0]};

  always_comb begin
    for (int x = 0; x < CrcLanes; x++) begin
      lane_col[x] = window_col[WindowIdxW'(lane_offset)+WindowIdxW'(x)];
      lane_crc[x] = window_crc[WindowIdxW'(lane_offset)+WindowIdxW'(x)];
    end
  end

  always_comb begin
    logic [WindowIdxW-1:0] slot;

    seq_op = '0;
    seq_op.kind = event_head.kind;
    seq_op.surv = head_map.surv;
    seq_op.rel = gal_node_rel_t'(event_head.data[$bits(gal_node_rel_t)-1:0]);
    seq_op.aborted = event_head.data[0];
    seq_op.chunk = CrcChunkW'(info_count_q >> LaneIdxW);
    seq_op.group_last = !group_more;
    seq_op.info = group_info;
    for (int s = 0; s < ListMax; s++) begin
      seq_op.u[s] = head_bits.u[s][group_cur*CrcLanes+:CrcLanes];
    end
    for (int p = 0; p < CrcLanes; p++) begin
      slot = WindowIdxW'(lane_offset) + WindowIdxW'(group_rank[p]);
      seq_op.col[p] = lane_col[group_rank[p]];
      seq_op.crc[p] = group_info[p] && lane_crc[group_rank[p]];
      for (int w = 0; w < 2 * CrcLanes; w++) begin
        seq_op.place[w][p] = group_info[p] && (slot == WindowIdxW'(w));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_valid_q <= 1'b0;
      group_q <= '0;
      info_count_q <= '0;
      seq_decode_q <= 1'b0;
      decode_buffer_q <= '0;
      decode_tag_q <= '0;
      decode_a_q <= '0;
      decode_k_q <= '0;
      decode_rnti_count_q <= '0;
      decode_rnti_q <= '0;
      decode_threshold_q <= '0;
      decode_n_log2_q <= '0;
    end else begin
      if (seq_advance) begin
        seq_valid_q <= 1'b1;
      end else if (path_op_ready) begin
        seq_valid_q <= 1'b0;
      end

      if (seq_advance) begin
        case (event_head.kind)
          CRC_OP_START: begin
            seq_decode_q <= !seq_decode_q;
            info_count_q <= '0;
            group_q <= '0;
            decode_buffer_q <= head_start.buffer;
            decode_tag_q <= head_start.tag;
            decode_a_q <= cons_eng_ctx[head_start.buffer].a;
            decode_k_q <= cons_eng_ctx[head_start.buffer].k;
            decode_rnti_count_q <= cons_eng_ctx[head_start.buffer].rnti_count;
            decode_rnti_q <= cons_eng_ctx[head_start.buffer].rnti;
            decode_threshold_q <= cons_eng_ctx[head_start.buffer].threshold;
            decode_n_log2_q <= cons_eng_ctx[head_start.buffer].n_log2;
          end
          CRC_OP_BITS: begin
            info_count_q <= info_count_q + DciKW'(group_count);
            group_q <= head_done ? '0 : group_cur + GroupIdxW'(1);
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_advance) begin
      seq_op_q <= seq_op;
      seq_min_sum_q <= head_map.min_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_start_q <= 1'b0;
    end else begin
      col_start_q <= seq_advance && (event_head.kind == CRC_OP_START);
    end
  end

  // the patterns hold no entry past the build's K
  logic [PairsPerEngine-1:0][CrcKMax-1:0][DciKW-1:0] pi_used;

  always_comb begin
    for (int b = 0; b < PairsPerEngine; b++) begin
      pi_used[b] = cons_crc_pi[b][CrcKMax-1:0];
    end
  end

  if (CrcKMax < DciKMax) begin : g_pi_tail
    logic [PairsPerEngine-1:0] unused_pi_tail;

    for (genvar b = 0; b < PairsPerEngine; b++) begin : g_buffer
      assign unused_pi_tail[b] = ^cons_crc_pi[b][DciKMax-1:CrcKMax];
    end
  end

  gal_crc_col u_col (
      .clk            (clk),
      .rst_n          (rst_n),
      .decode_start   (col_start_q),
      .decode_buffer  (decode_buffer_q),
      .decode_a       (decode_a_q),
      .decode_k       (decode_k_q),
      .crc_pi         (pi_used),
      .col_seed       (col_seed),
      .col_head_pop   (col_head_pop),
      .col_chunk_valid(col_chunk_valid),
      .col_chunk_crc  (col_chunk_crc),
      .col_chunk_vec  (col_chunk_vec)
  );

  // path state, checks and winner

  logic path_stop;
  logic path_stop_rule;
  logic path_out_valid;
  logic out_path_ready;
  gal_crc_winner_t path_out_winner;

  gal_crc_path u_path (
      .clk              (clk),
      .rst_n            (rst_n),
      .path_op_valid    (seq_valid_q),
      .path_op          (seq_op_q),
      .path_op_min_sum  (seq_min_sum_q),
      .path_op_ready    (path_op_ready),
      .decode_buffer    (decode_buffer_q),
      .decode_tag       (decode_tag_q),
      .decode_a         (decode_a_q),
      .decode_k         (decode_k_q),
      .decode_rnti_count(decode_rnti_count_q),
      .decode_rnti      (decode_rnti_q),
      .decode_threshold (decode_threshold_q),
      .decode_n_log2    (decode_n_log2_q),
      .col_seed         (col_seed),
      .path_stop        (path_stop),
      .path_stop_rule   (path_stop_rule),
      .path_out_valid   (path_out_valid),
      .out_path_ready   (out_path_ready),
      .path_out_winner  (path_out_winner)
  );

  // a stop only speaks for the decode that the tree is running now
  logic path_decode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_decode_q <= 1'b0;
    end else if (seq_valid_q && path_op_ready && (seq_op_q.kind == CRC_OP_START)) begin
      path_decode_q <= seq_decode_q;
    end
  end

  assign stop_current = path_stop && intake_active_q && !tree_crc_end_valid &&
      (path_decode_q == intake_decode_q);

  // engine flow control and stop, both registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_tree_room <= 1'b0;
      crc_tree_stop <= 1'b0;
    end else begin
      crc_tree_room <= event_count <= EventCountW'(EventDepth - EventReserve);
      crc_tree_stop <= stop_current;
    end
  end

  gal_crc_out u_out (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .path_out_valid        (path_out_valid),
      .out_path_ready        (out_path_ready),
      .path_out_winner       (path_out_winner),
      .crc_pi                (pi_used),
      .crc_srch_verdict_valid(crc_srch_verdict_valid),
      .srch_crc_verdict_ready(srch_crc_verdict_ready),
      .crc_srch_verdict      (crc_srch_verdict)
  );

  // the size, bit base and last flag of node bits follow from the info mask and the end event;
  // queue fill is watched by the bound checker
  logic unused_intake;

  assign unused_intake = ^{event_push_ready, path_stop_rule, node_crc_bits.size,
      node_crc_bits.bit_base, node_crc_bits.decode_last, head_start.list_log2,
      map_merged.surv.min_metric};

endmodule
