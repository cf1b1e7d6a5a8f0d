module gal_crc_path
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     path_op_valid,
    input  gal_crc_op_t              path_op,
    input  logic        [AbsPmW-1:0] path_op_min_sum,
    output logic                     path_op_ready,

    // decode context
    input logic [EnginePairW-1:0]            decode_buffer,
    input logic [    HypTagW-1:0]            decode_tag,
    input logic [      DciAW-1:0]            decode_a,
    input logic [      DciKW-1:0]            decode_k,
    input logic [ RntiCountW-1:0]            decode_rnti_count,
    input logic [    RntiMax-1:0][RntiW-1:0] decode_rnti,
    input logic [   AbandonW-1:0]            decode_threshold,
    input logic [      LogNW-1:0]            decode_n_log2,
    input logic [    DciCrcW-1:0]            col_seed,

    output logic path_stop,
    output logic path_stop_rule,

    output logic            path_out_valid,
    input  logic            out_path_ready,
    output gal_crc_winner_t path_out_winner
);

  localparam int unsigned SlotIdxW = ListIdxW;

  typedef struct packed {
    logic [PmW-1:0] metric;
    logic [DciCrcW-1:0] parity;
    logic [RntiMax-1:0] rnti_mask;
    logic fail;
    logic [RelW-1:0] rel;
    logic [CrcChunks-1:0][SlotIdxW-1:0] chunk_row;
    logic [CrcLanes-1:0] open_bits;
  } slot_t;

  logic [ListMax-1:0] slot_valid_q;
  slot_t [ListMax-1:0] slot_q;
  logic [AbsPmW-1:0] acc_q;

  logic op_start;
  logic op_map;
  logic op_bits;
  logic op_end;
  logic op_rel;
  logic op_hold;
  logic node_done_q;
  logic form_busy;
  logic stopped_q;

  // the end waits for the stop test of the last node, and a node's last group waits until the
  // test can take both sides of the node's map in the next cycle
  assign op_hold = path_op_valid && (((path_op.kind == CRC_OP_END) && node_done_q) ||
      ((path_op.kind == CRC_OP_BITS) && path_op.group_last && form_busy && !stopped_q));

  // a stopped decode ignores the rest of its nodes
  assign op_start = path_op_valid && (path_op.kind == CRC_OP_START);
  assign op_map = path_op_valid && (path_op.kind == CRC_OP_MAP) && !stopped_q;
  assign op_bits = path_op_valid && (path_op.kind == CRC_OP_BITS) && !stopped_q && !op_hold;
  assign op_end = path_op_valid && (path_op.kind == CRC_OP_END) && !op_hold;
  assign op_rel = path_op_valid && (path_op.kind == CRC_OP_REL) && !stopped_q;

  // one winner can wait here while the previous verdict is deinterleaved
  assign path_op_ready = !op_hold && (!op_end || !path_out_valid || out_path_ready);

  // decode context, taken at the start so that the next decode can set up behind this one

  logic [EnginePairW-1:0] ctx_buffer_q;
  logic [HypTagW-1:0] ctx_tag_q;
  logic [DciAW-1:0] ctx_a_q;
  logic [DciKW-1:0] ctx_k_q;
  logic [RntiMax-1:0][RntiW-1:0] ctx_rnti_q;
  logic [AbandonW-1:0] ctx_threshold_q;
  logic [LogNW-1:0] ctx_n_log2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_buffer_q <= '0;
      ctx_tag_q <= '0;
      ctx_a_q <= '0;
      ctx_k_q <= '0;
      ctx_rnti_q <= '0;
      ctx_threshold_q <= '0;
      ctx_n_log2_q <= '0;
    end else if (op_start) begin
      ctx_buffer_q <= decode_buffer;
      ctx_tag_q <= decode_tag;
      ctx_a_q <= decode_a;
      ctx_k_q <= decode_k;
      ctx_rnti_q <= decode_rnti;
      ctx_threshold_q <= decode_threshold;
      ctx_n_log2_q <= decode_n_log2;
    end
  end

  // node reliabilities, added to each slot at the node's first survivor map

  logic rel_pending_q;
  logic [ListMax-1:0][RelW-1:0] rel_node_q;
  logic [DecidedW-1:0] decided_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_pending_q <= 1'b0;
      decided_q <= '0;
    end else if (op_start) begin
      rel_pending_q <= 1'b0;
      decided_q <= '0;
    end else if (op_rel) begin
      rel_pending_q <= 1'b1;
      decided_q <= path_op.rel.decided;
    end else if (op_map) begin
      rel_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_rel) begin
      rel_node_q <= path_op.rel.rel;
    end
  end

  // parity fold and crc check of one group

  logic [DciCrcW-1:0] check_mask;
  logic [2*CrcLanes-1:0] place_any;
  logic [ListMax-1:0][DciCrcW-1:0] fold_delta;
  logic [ListMax-1:0][DciCrcW-1:0] check_bits;
  logic [ListMax-1:0][DciCrcW-1:0] fold_parity;
  logic [ListMax-1:0][DciCrcW-1:0] check_miss;
  logic [ListMax-1:0][RntiMax-1:0] rnti_miss;
  logic [ListMax-1:0][RntiMax-1:0] fold_rnti_mask;
  logic [ListMax-1:0] fold_fail;
  logic [ListMax-1:0][2*CrcLanes-1:0] place_bits;
  logic [ListMax-1:0][CrcLanes-1:0] open_fill;
  logic chunk_seal;

  always_comb begin
    check_mask = '0;
    for (int p = 0; p < CrcLanes; p++) begin
      if (path_op.crc[p]) begin
        check_mask = check_mask | path_op.col[p];
      end
    end
    for (int w = 0; w < 2 * CrcLanes; w++) begin
      place_any[w] = |path_op.place[w];
    end

    for (int s = 0; s < ListMax; s++) begin
      fold_delta[s] = '0;
      check_bits[s] = '0;
      for (int p = 0; p < CrcLanes; p++) begin
        if (path_op.u[s][p] && path_op.info[p]) begin
          if (path_op.crc[p]) begin
            check_bits[s] = check_bits[s] | path_op.col[p];
          end else begin
            fold_delta[s] = fold_delta[s] ^ path_op.col[p];
          end
        end
      end
      fold_parity[s] = slot_q[s].parity ^ fold_delta[s];

      // crc bits are checked against the parity after the whole group. the input interleaver
      // puts every payload bit that feeds a crc bit ahead of it, so later bits of the group
      // cannot change the checked position. the first eight crc bits are checked plainly,
      // the last sixteen per rnti.
      check_miss[s]  = (check_bits[s] ^ fold_parity[s] ^ col_seed) & check_mask;
      for (int r = 0; r < RntiMax; r++) begin
        rnti_miss[s][r] = |(check_miss[s][RntiW-1:0] ^ (ctx_rnti_q[r] & check_mask[RntiW-1:0]));
      end
      fold_rnti_mask[s] = slot_q[s].rnti_mask & ~rnti_miss[s];
      fold_fail[s] = slot_q[s].fail || (|check_miss[s][DciCrcW-1:RntiW]) ||
          (fold_rnti_mask[s] == '0);

      for (int w = 0; w < 2 * CrcLanes; w++) begin
        place_bits[s][w] = |(path_op.place[w] & path_op.u[s]);
      end
      for (int p = 0; p < CrcLanes; p++) begin
        open_fill[s][p] = place_any[p] ? place_bits[s][p] : slot_q[s].open_bits[p];
      end
    end
  end

  // a group fills the open chunk from the information count on without gaps, so the chunk is
  // complete once its last position is placed
  assign chunk_seal = place_any[CrcLanes-1];

  // decided bits, one row per slot and chunk. every slot completes a chunk at the same group
  // and writes its own row, and only rows written in this decode are read, so none is reset.
  logic [CrcChunkW-1:0] open_chunk_q;
  logic [CrcChunks-1:0][ListMax-1:0][CrcLanes-1:0] sealed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_chunk_q <= '0;
    end else if (op_start) begin
      open_chunk_q <= '0;
    end else if (op_bits && chunk_seal) begin
      open_chunk_q <= path_op.chunk + CrcChunkW'(1);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CrcChunks; c++) begin
      for (int s = 0; s < ListMax; s++) begin
        if (op_bits && chunk_seal && slot_valid_q[s] && (path_op.chunk == CrcChunkW'(c))) begin
          sealed_q[c][s] <= open_fill[s];
        end
      end
    end
  end

  // slot state

  logic [RntiMax-1:0] start_rnti_mask;

  always_comb begin
    for (int r = 0; r < RntiMax; r++) begin
      start_rnti_mask[r] = RntiCountW'(r) < decode_rnti_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      acc_q <= '0;
    end else if (op_start) begin
      slot_valid_q <= ListMax'(1);
      acc_q <= '0;
    end else if (op_map) begin
      slot_valid_q <= path_op.surv.valid;
      if ({1'b0, acc_q} + (AbsPmW + 1)'(path_op_min_sum) > (AbsPmW + 1)'({AbsPmW{1'b1}})) begin
        acc_q <= '1;
      end else begin
        acc_q <= acc_q + path_op_min_sum;
      end
    end
  end

  // slot contents are written at every start, so they need no reset
  always_ff @(posedge clk) begin
    if (op_start) begin
      for (int s = 0; s < ListMax; s++) begin
        slot_q[s] <= '0;
        slot_q[s].rnti_mask <= start_rnti_mask;
      end
    end else if (op_map) begin
      for (int s = 0; s < ListMax; s++) begin
        if (path_op.surv.valid[s]) begin
          slot_q[s] <= slot_q[path_op.surv.source[s][CandIdxW-1-:SlotIdxW]];
          slot_q[s].metric <= path_op.surv.metric[s];
          if (rel_pending_q) begin
            slot_q[s].rel <= slot_q[path_op.surv.source[s][CandIdxW-1-:SlotIdxW]].rel +
                rel_node_q[path_op.surv.source[s][CandIdxW-1-:SlotIdxW]];
          end
        end
      end
    end else if (op_bits) begin
      for (int s = 0; s < ListMax; s++) begin
        if (slot_valid_q[s]) begin
          slot_q[s].parity <= fold_parity[s];
          slot_q[s].rnti_mask <= fold_rnti_mask[s];
          slot_q[s].fail <= fold_fail[s];
          if (chunk_seal) begin
            slot_q[s].chunk_row[path_op.chunk] <= SlotIdxW'(s);
            slot_q[s].open_bits <= place_bits[s][2*CrcLanes-1:CrcLanes];
          end else begin
            slot_q[s].open_bits <= open_fill[s];
          end
        end
      end
    end
  end

  logic [ListMax-1:0] slot_fail;

  always_comb begin
    for (int s = 0; s < ListMax; s++) begin
      slot_fail[s] = slot_q[s].fail;
    end
  end

  // winner: lowest metric among valid unflagged slots, ties to the lower slot

  logic [ListMax-1:0] contender;
  logic [ListMax-1:0] winner;

  always_comb begin
    contender = slot_valid_q & ~slot_fail;
    for (int s = 0; s < ListMax; s++) begin
      winner[s] = contender[s];
      for (int t = 0; t < ListMax; t++) begin
        if (t < s && contender[t] && (slot_q[t].metric <= slot_q[s].metric)) begin
          winner[s] = 1'b0;
        end
        if (t > s && contender[t] && (slot_q[t].metric < slot_q[s].metric)) begin
          winner[s] = 1'b0;
        end
      end
    end
  end

  // stop test after every node's crc update, on the best unflagged slot

  logic all_flagged;
  logic [ListMax-1:0][PmW-1:0] slot_metric;
  logic [ListMax-1:0][RelW-1:0] slot_rel;
  logic [CrcChunks-1:0][SlotIdxW-1:0] winner_row;
  logic [CrcLanes-1:0] winner_open;
  logic test_valid;
  logic test_stop;
  logic test_rule;

  assign all_flagged = (|slot_valid_q) && ((slot_valid_q & ~slot_fail) == '0);

  always_comb begin
    winner_row  = '0;
    winner_open = '0;
    for (int s = 0; s < ListMax; s++) begin
      slot_metric[s] = slot_q[s].metric;
      slot_rel[s] = slot_q[s].rel;
      if (winner[s]) begin
        winner_row  = winner_row | slot_q[s].chunk_row;
        winner_open = winner_open | slot_q[s].open_bits;
      end
    end
  end

  // the slots hold the node's bits in the cycle after its last group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_done_q <= 1'b0;
    end else begin
      node_done_q <= op_bits && path_op.group_last;
    end
  end

  gal_crc_abandon u_abandon (
      .clk          (clk),
      .rst_n        (rst_n),
      .calc_clear   (op_start),
      .slots_changed(op_map),
      .slot_metric  (slot_metric),
      .slot_rel     (slot_rel),
      .acc          (acc_q),
      .threshold    (ctx_threshold_q),
      .n_log2       (ctx_n_log2_q),
      .decided      (decided_q),
      .form_busy    (form_busy),
      .test_start   (node_done_q),
      .winner       (winner),
      .all_flagged  (all_flagged),
      .result_valid (test_valid),
      .result_stop  (test_stop),
      .result_rule  (test_rule)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else if (op_start) begin
      stopped_q <= 1'b0;
    end else if (test_valid && test_stop) begin
      stopped_q <= 1'b1;
    end
  end

  assign path_stop = test_valid && test_stop && !stopped_q;
  assign path_stop_rule = path_stop && test_rule;

  gal_crc_winner_t end_winner;

  always_comb begin
    end_winner = '0;
    end_winner.buffer = ctx_buffer_q;
    end_winner.tag = ctx_tag_q;
    end_winner.a = ctx_a_q;
    end_winner.k = ctx_k_q;
    end_winner.aborted = path_op.aborted;
    end_winner.hit = |winner && !path_op.aborted && !stopped_q;
    end_winner.acc = acc_q;
    for (int s = 0; s < ListMax; s++) begin
      if (winner[s]) begin
        end_winner.rnti_mask = end_winner.rnti_mask | slot_q[s].rnti_mask;
        end_winner.metric = end_winner.metric | slot_q[s].metric;
      end
    end
    for (int c = 0; c < CrcChunks; c++) begin
      if (CrcChunkW'(c) < open_chunk_q) begin
        end_winner.bits[c*CrcLanes+:CrcLanes] = sealed_q[c][winner_row[c]];
      end else if (CrcChunkW'(c) == open_chunk_q) begin
        end_winner.bits[c*CrcLanes+:CrcLanes] = winner_open;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_out_valid  <= 1'b0;
      path_out_winner <= '0;
    end else begin
      if (op_end && path_op_ready) begin
        path_out_valid  <= 1'b1;
        path_out_winner <= end_winner;
      end else if (out_path_ready) begin
        path_out_valid <= 1'b0;
      end
    end
  end

endmodule
