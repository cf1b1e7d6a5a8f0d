module gal_tree_exec
  import gal_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                srch_tree_start_valid,
    output logic                                tree_srch_start_ready,
    input  gal_engine_start_t                   srch_tree_start,
    input  logic                                srch_eng_abort,
    input  gal_hyp_ctx_t      [            1:0] cons_eng_ctx,
    output logic                                tree_cons_sched_rd_en,
    output logic                                tree_cons_sched_rd_buffer,
    output logic              [ SchedAddrW-1:0] tree_cons_sched_rd_addr,
    input  gal_sched_rec_t                      cons_tree_sched_rd_data,
    input  gal_sched_rec_t    [            1:0] cons_tree_sched_first,
    output logic                                tree_rrec_root_rd_en,
    output logic                                tree_rrec_root_rd_buffer,
    output logic              [   RootRowW-1:0] tree_rrec_root_rd_row_a,
    output logic              [   RootRowW-1:0] tree_rrec_root_rd_row_b,
    input  logic                                sort_eng_surv_valid,
    input  logic                                sort_eng_surv_node_last,
    input  logic                                crc_tree_room,
    input  logic                                crc_tree_stop,
    output logic                                tree_crc_start_valid,
    output gal_engine_start_t                   tree_crc_start,
    output logic                                tree_crc_end_valid,
    output logic                                tree_crc_end_aborted,
    output logic                                exec_fg_op_valid,
    output gal_fg_op_t                          exec_fg_op,
    output logic              [      LogNW-1:0] exec_fg_parent_level,
    output logic              [    LlrRowW-1:0] exec_fg_rd_row_a,
    output logic              [    LlrRowW-1:0] exec_fg_rd_row_b,
    input  logic                                fg_busy,
    output logic                                exec_ptr_claim_valid,
    output logic              [      LogNW-1:0] exec_ptr_claim_low,
    output logic              [      LogNW-1:0] exec_ptr_claim_high,
    output logic              [      LogNW-1:0] exec_psum_merge_level,
    output logic              [      LogNW-1:0] exec_psum_merge_top,
    output logic                                tree_node_start,
    output gal_node_cmd_t                       tree_node_cmd,
    output logic                                tree_node_go,
    output logic                                tree_node_flush,
    input  logic                                node_tree_busy,
    input  logic                                node_tree_bits_valid,
    output logic              [CycleCountW-1:0] exec_cycle_count,
    output logic              [ StepCountW-1:0] exec_step_count,
    output logic                                exec_decode_done
);

  localparam int unsigned BaseBitW = $clog2(DecLogNMax);

  typedef enum logic [2:0] {
    EXEC_IDLE,
    EXEC_FETCH,
    EXEC_DESCEND,
    EXEC_EVAL,
    EXEC_LAST,
    EXEC_DRAIN
  } exec_state_e;

  exec_state_e state_q;
  logic start_buffer_q;
  logic [ListLogW-1:0] start_list_log2_q;
  logic [LogNW-1:0] n_log2_q;
  logic [SchedCountW-1:0] node_count_q;
  logic aborted_q;

  // schedule prefetch

  logic [SchedCountW-1:0] rd_index_q;
  logic rd_pending_q;
  logic next_valid_q;
  gal_sched_rec_t next_rec_q;
  // the class of the current node travels to gal_node in tree_node_cmd
  // verilator lint_off UNUSEDSIGNAL
  gal_sched_rec_t cur_rec_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [SchedCountW-1:0] cur_index_q;
  logic rd_issue;
  logic start_take;
  logic advance;

  assign rd_issue = (state_q != EXEC_IDLE) && (state_q != EXEC_DRAIN) && !next_valid_q
      && !rd_pending_q && !tree_cons_sched_rd_en && (rd_index_q < node_count_q);

  assign start_take = (state_q == EXEC_IDLE) && srch_tree_start_valid && tree_srch_start_ready;

  // the first record comes with the start from gal_cons's register, and the reads go on from
  // the second
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_cons_sched_rd_en <= 1'b0;
      tree_cons_sched_rd_buffer <= 1'b0;
      tree_cons_sched_rd_addr <= '0;
      rd_pending_q <= 1'b0;
      rd_index_q <= '0;
      next_valid_q <= 1'b0;
      next_rec_q <= '0;
    end else begin
      tree_cons_sched_rd_en <= rd_issue;
      rd_pending_q <= tree_cons_sched_rd_en;
      if (rd_issue) begin
        tree_cons_sched_rd_buffer <= start_buffer_q;
        tree_cons_sched_rd_addr <= SchedAddrW'(rd_index_q);
        rd_index_q <= rd_index_q + SchedCountW'(1);
      end
      if (rd_pending_q) begin
        next_valid_q <= 1'b1;
        next_rec_q   <= cons_tree_sched_rd_data;
      end else if (advance) begin
        next_valid_q <= 1'b0;
      end
      if (state_q == EXEC_IDLE) begin
        rd_index_q   <= start_take ? SchedCountW'(1) : '0;
        next_valid_q <= start_take;
      end
      if (start_take) begin
        next_rec_q <= cons_tree_sched_first[srch_tree_start.buffer];
      end
    end
  end

  // next node geometry

  logic first_node;
  logic [DecLogNMax-1:0] next_base;
  logic [LogNW-1:0] next_top;
  logic next_is_root;
  logic [DecLogNMax-1:0] cur_base;

  assign first_node   = (cur_index_q == '0) && (state_q == EXEC_FETCH);
  assign next_base    = DecLogNMax'(next_rec_q.index) << next_rec_q.level;
  assign next_is_root = next_rec_q.level == n_log2_q;
  assign cur_base     = DecLogNMax'(cur_rec_q.index) << cur_rec_q.level;

  // top level of a descent: below the root for the first node, else the
  // lowest set bit of the node's first position, where its g step is taken
  always_comb begin
    next_top = n_log2_q - LogNW'(1);
    if (next_is_root) begin
      next_top = n_log2_q;
    end else if (!first_node) begin
      for (int level = DecLogNMax - 1; level >= 0; level--) begin
        if (next_base[level]) begin
          next_top = LogNW'(level);
        end
      end
    end
  end

  // a finished right child completes its parent, so the merge climbs to the
  // first ancestor that is a left child
  logic [LogNW-1:0] merge_top;

  always_comb begin
    merge_top = n_log2_q;
    for (int level = DecLogNMax - 1; level >= 0; level--) begin
      if (LogNW'(level) >= cur_rec_q.level && LogNW'(level) < n_log2_q && !cur_base[level]) begin
        merge_top = LogNW'(level);
      end
    end
  end

  // op sequencer

  logic [LogNW-1:0] op_level_q;
  logic [FgChunkW-1:0] op_chunk_q;
  logic op_first_q;
  logic [FgChunkW-1:0] op_last_chunk;
  logic op_done;
  gal_fg_op_t op_next;
  logic op_issue_valid_q;
  gal_fg_op_t op_issue_q;
  logic [LogNW-1:0] issue_parent_level;
  logic [LlrRowW-1:0] issue_rd_row_a;
  logic [LlrRowW-1:0] issue_rd_row_b;

  always_comb begin
    op_last_chunk = '0;
    if (op_level_q > LogNW'(FgLogWidth)) begin
      op_last_chunk = FgChunkW'((1 << (op_level_q - LogNW'(FgLogWidth))) - 1);
    end
    op_done = (op_level_q == cur_rec_q.level) && (op_chunk_q == op_last_chunk);

    op_next = '0;
    op_next.level = op_level_q;
    op_next.chunk = op_chunk_q;
    if (cur_rec_q.level == n_log2_q) begin
      op_next.op = FG_OP_PASS;
      op_next.from_root = 1'b1;
    end else begin
      op_next.op = cur_base[op_level_q[BaseBitW-1:0]] ? FG_OP_G : FG_OP_F;
      op_next.from_root = (op_level_q + LogNW'(1)) == n_log2_q;
    end
    op_next.fwd_a = !op_first_q && (op_level_q < LogNW'(FgLogWidth));
    op_next.fwd_b = !op_first_q && (op_level_q <= LogNW'(FgLogWidth));
    op_next.to_node = op_level_q == cur_rec_q.level;
    op_next.first_beat = op_next.to_node && (op_chunk_q == '0);
    op_next.last_beat = op_next.to_node && (op_chunk_q == op_last_chunk);
  end

  // stop and queue room from gal_crc

  logic stop_seen;
  logic node_end;

  assign node_end = sort_eng_surv_valid && sort_eng_surv_node_last;
  assign stop_seen = crc_tree_stop && ((state_q == EXEC_FETCH) || (state_q == EXEC_DESCEND)
      || (state_q == EXEC_EVAL) || (state_q == EXEC_LAST));

  // a node whose first step would issue with the stop pulse is held, so the drain does not wait
  // for that step to come back from gal_sort
  assign tree_node_go = crc_tree_room && (state_q != EXEC_DRAIN) && !crc_tree_stop;

  // main sequence

  logic abort_now;

  assign abort_now = srch_eng_abort && (state_q != EXEC_IDLE) && (state_q != EXEC_DRAIN);
  logic cur_node_last;
  logic node_done_q;
  logic node_done;

  assign cur_node_last = (cur_index_q + SchedCountW'(1)) == node_count_q;
  assign node_done = node_end || node_done_q;
  assign advance = !abort_now && next_valid_q
      && ((state_q == EXEC_FETCH) || ((state_q == EXEC_EVAL) && node_done && !cur_node_last));

  // row addresses of the waiting op, registered beside it so that the parent rows are read
  // from registers in gal_tree_fg's first stage

  assign issue_parent_level = op_issue_q.level + LogNW'(1);

  always_comb begin
    issue_rd_row_a = llr_level_row(issue_parent_level, op_issue_q.chunk);
    issue_rd_row_b = issue_rd_row_a + llr_level_half(issue_parent_level);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EXEC_IDLE;
      start_buffer_q <= 1'b0;
      start_list_log2_q <= '0;
      n_log2_q <= '0;
      node_count_q <= '0;
      aborted_q <= 1'b0;
      cur_rec_q <= '0;
      cur_index_q <= '0;
      op_level_q <= '0;
      op_chunk_q <= '0;
      op_first_q <= 1'b0;
      tree_srch_start_ready <= 1'b0;
      tree_crc_start_valid <= 1'b0;
      tree_crc_start <= '0;
      tree_crc_end_valid <= 1'b0;
      tree_crc_end_aborted <= 1'b0;
      op_issue_valid_q <= 1'b0;
      op_issue_q <= '0;
      exec_fg_op_valid <= 1'b0;
      exec_fg_op <= '0;
      exec_fg_parent_level <= '0;
      exec_fg_rd_row_a <= '0;
      exec_fg_rd_row_b <= '0;
      tree_rrec_root_rd_en <= 1'b0;
      tree_rrec_root_rd_buffer <= 1'b0;
      tree_rrec_root_rd_row_a <= '0;
      tree_rrec_root_rd_row_b <= '0;
      exec_ptr_claim_valid <= 1'b0;
      exec_ptr_claim_low <= '0;
      exec_ptr_claim_high <= '0;
      exec_psum_merge_level <= '0;
      exec_psum_merge_top <= '0;
      tree_node_start <= 1'b0;
      tree_node_cmd <= '0;
      tree_node_flush <= 1'b0;
      exec_cycle_count <= '0;
      exec_step_count <= '0;
      exec_decode_done <= 1'b0;
      node_done_q <= 1'b0;
    end else begin
      tree_srch_start_ready <= 1'b0;
      tree_crc_start_valid <= 1'b0;
      tree_crc_end_valid <= 1'b0;
      op_issue_valid_q <= 1'b0;
      tree_rrec_root_rd_en <= 1'b0;
      exec_ptr_claim_valid <= 1'b0;
      tree_node_start <= 1'b0;
      exec_decode_done <= 1'b0;

      if (node_end && state_q == EXEC_EVAL && !advance) begin
        node_done_q <= 1'b1;
      end else if (advance || state_q == EXEC_IDLE) begin
        node_done_q <= 1'b0;
      end

      if (state_q != EXEC_IDLE) begin
        exec_cycle_count <= exec_cycle_count + CycleCountW'(1);
        if (sort_eng_surv_valid) begin
          exec_step_count <= exec_step_count + StepCountW'(1);
        end
      end

      // an op waits one cycle for its root row, so gal_tree_fg takes the row from a register.
      // the waiting op is dropped when the decode ends, so the drain is no longer than before
      exec_fg_op_valid <= op_issue_valid_q && !abort_now && !stop_seen;
      if (op_issue_valid_q) begin
        exec_fg_op <= op_issue_q;
        exec_fg_parent_level <= issue_parent_level;
        exec_fg_rd_row_a <= issue_rd_row_a;
        exec_fg_rd_row_b <= issue_rd_row_b;
      end

      // codeword merge of a finished node, one cycle after its last survivors
      if (node_end) begin
        exec_psum_merge_level <= cur_rec_q.level;
        exec_psum_merge_top   <= merge_top;
      end

      case (state_q)
        EXEC_IDLE: begin
          tree_srch_start_ready <= crc_tree_room;
          if (start_take) begin
            tree_srch_start_ready <= 1'b0;
            start_buffer_q <= srch_tree_start.buffer;
            start_list_log2_q <= srch_tree_start.list_log2;
            n_log2_q <= cons_eng_ctx[srch_tree_start.buffer].n_log2;
            node_count_q <= cons_eng_ctx[srch_tree_start.buffer].node_count;
            aborted_q <= srch_eng_abort;
            cur_index_q <= '0;
            tree_crc_start_valid <= 1'b1;
            tree_crc_start <= srch_tree_start;
            tree_node_start <= 1'b1;
            tree_node_flush <= 1'b0;
            exec_cycle_count <= CycleCountW'(1);
            exec_step_count <= '0;
            state_q <= srch_eng_abort ? EXEC_DRAIN : EXEC_FETCH;
          end
        end

        EXEC_FETCH, EXEC_EVAL: begin
          if (abort_now) begin
            aborted_q <= 1'b1;
            tree_node_flush <= 1'b1;
            state_q <= EXEC_DRAIN;
          end else if (stop_seen) begin
            tree_node_flush <= 1'b1;
            state_q <= EXEC_DRAIN;
          end else if (state_q == EXEC_EVAL && node_done && cur_node_last) begin
            state_q <= EXEC_LAST;
          end else if (advance) begin
            cur_rec_q <= next_rec_q;
            if (state_q == EXEC_EVAL) begin
              cur_index_q <= cur_index_q + SchedCountW'(1);
            end
            op_level_q <= next_top;
            op_chunk_q <= '0;
            op_first_q <= 1'b1;
            tree_node_cmd.node_class <= next_rec_q.node_class;
            tree_node_cmd.level <= next_rec_q.level;
            tree_node_cmd.bit_base <= next_base;
            tree_node_cmd.list_log2 <= start_list_log2_q;
            tree_node_cmd.decode_last <= (state_q == EXEC_EVAL)
                ? ((cur_index_q + SchedCountW'(2)) == node_count_q)
                : (node_count_q == SchedCountW'(1));
            state_q <= EXEC_DESCEND;
          end
        end

        EXEC_DESCEND: begin
          if (abort_now) begin
            aborted_q <= 1'b1;
            tree_node_flush <= 1'b1;
            state_q <= EXEC_DRAIN;
          end else if (stop_seen) begin
            tree_node_flush <= 1'b1;
            state_q <= EXEC_DRAIN;
          end else begin
            op_issue_valid_q <= 1'b1;
            op_issue_q <= op_next;
            if (op_next.from_root) begin
              tree_rrec_root_rd_en <= 1'b1;
              tree_rrec_root_rd_buffer <= start_buffer_q;
              tree_rrec_root_rd_row_a <= RootRowW'(op_chunk_q);
              tree_rrec_root_rd_row_b <= '0;
              if (op_next.op != FG_OP_PASS && n_log2_q > LogNW'(FgLogWidth)) begin
                tree_rrec_root_rd_row_b <= RootRowW'(op_chunk_q)
                    + RootRowW'(1 << (n_log2_q - LogNW'(FgLogWidth + 1)));
              end
            end
            if (op_first_q && op_next.op != FG_OP_PASS) begin
              exec_ptr_claim_valid <= 1'b1;
              exec_ptr_claim_low   <= cur_rec_q.level;
              exec_ptr_claim_high  <= op_level_q;
            end
            op_first_q <= 1'b0;
            if (op_done) begin
              state_q <= EXEC_EVAL;
            end else if (op_chunk_q != op_last_chunk) begin
              op_chunk_q <= op_chunk_q + FgChunkW'(1);
            end else begin
              op_chunk_q <= '0;
              op_level_q <= op_level_q - LogNW'(1);
            end
          end
        end

        EXEC_LAST: begin
          if (srch_eng_abort) begin
            aborted_q <= 1'b1;
          end
          if (stop_seen) begin
            tree_node_flush <= 1'b1;
            state_q <= EXEC_DRAIN;
          end else if (node_tree_bits_valid) begin
            state_q <= EXEC_DRAIN;
          end
        end

        EXEC_DRAIN: begin
          tree_node_flush <= 1'b1;
          if (!fg_busy && !node_tree_busy && !exec_fg_op_valid && !op_issue_valid_q) begin
            tree_crc_end_valid <= 1'b1;
            tree_crc_end_aborted <= aborted_q;
            tree_node_flush <= 1'b0;
            exec_decode_done <= 1'b1;
            state_q <= EXEC_IDLE;
          end
        end

        default: state_q <= EXEC_IDLE;
      endcase
    end
  end

endmodule
