module gal_tree_exec
  import gal_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   srch_tree_start_valid,
    output logic                                   tree_srch_start_ready,
    input  gal_engine_start_t                      srch_tree_start,
    input  logic                                   srch_eng_abort,
    input  gal_hyp_ctx_t      [PairsPerEngine-1:0] cons_eng_ctx,
    output logic                                   tree_cons_sched_rd_en,
    output logic              [   EnginePairW-1:0] tree_cons_sched_rd_buffer,
    output logic              [    SchedAddrW-1:0] tree_cons_sched_rd_addr,
    input  gal_sched_rec_t                         cons_tree_sched_rd_data,
    input  gal_sched_rec_t    [PairsPerEngine-1:0] cons_tree_sched_first,
    output logic                                   tree_rrec_root_rd_en,
    output logic              [   EnginePairW-1:0] tree_rrec_root_rd_buffer,
    output logic              [      RootRowW-1:0] tree_rrec_root_rd_row_a,
    output logic              [      RootRowW-1:0] tree_rrec_root_rd_row_b,
    input  logic                                   sort_eng_surv_valid,
    input  logic                                   sort_eng_surv_node_last,
    input  logic                                   crc_tree_room,
    input  logic                                   crc_tree_stop,
    output logic                                   tree_crc_start_valid,
    output gal_engine_start_t                      tree_crc_start,
    output logic                                   tree_crc_end_valid,
    output logic                                   tree_crc_end_aborted,
    output logic                                   exec_fg_op_valid,
    output gal_fg_op_t                             exec_fg_op,
    output logic              [         LogNW-1:0] exec_fg_parent_level,
    output logic              [       LlrRowW-1:0] exec_fg_rd_row_a,
    output logic              [       LlrRowW-1:0] exec_fg_rd_row_b,
    input  logic                                   fg_busy,
    output logic                                   exec_ptr_claim_valid,
    output logic              [         LogNW-1:0] exec_ptr_claim_low,
    output logic              [         LogNW-1:0] exec_ptr_claim_high,
    output logic              [         LogNW-1:0] exec_psum_merge_level,
    output logic              [         LogNW-1:0] exec_psum_merge_top,
    output logic                                   tree_node_start,
    output gal_node_cmd_t                          tree_node_cmd,
    output logic                                   tree_node_go,
    output logic                                   tree_node_flush,
    input  logic                                   node_tree_busy,
    input  logic                                   node_tree_bits_valid,
    output logic              [   CycleCountW-1:0] exec_cycle_count,
    output logic              [    StepCountW-1:0] exec_step_count,
    output logic                                   exec_decode_done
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

  // one f/g operation of a descent and the position of the next one
  typedef struct packed {
    gal_fg_op_t op;
    logic done;
    logic [LogNW-1:0] next_level;
    logic [FgChunkW-1:0] next_chunk;
    logic next_from_root;
  } exec_step_t;

  function automatic exec_step_t step_make(
      input logic [LogNW-1:0] level, input logic [FgChunkW-1:0] chunk, input logic first,
      input logic [LogNW-1:0] node_level, input logic [DecLogNMax-1:0] node_base,
      input logic [LogNW-1:0] n_log2);
    exec_step_t step;
    logic [FgChunkW-1:0] last_chunk;
    last_chunk = '0;
    if (level > LogNW'(FgLogWidth)) begin
      last_chunk = FgChunkW'((1 << (level - LogNW'(FgLogWidth))) - 1);
    end
    step = '0;
    step.op.level = level;
    step.op.chunk = chunk;
    if (node_level == n_log2) begin
      step.op.op = FG_OP_PASS;
      step.op.from_root = 1'b1;
    end else begin
      step.op.op = node_base[level[BaseBitW-1:0]] ? FG_OP_G : FG_OP_F;
      step.op.from_root = (level + LogNW'(1)) == n_log2;
    end
    step.op.fwd_a = !first && (level < LogNW'(FgLogWidth));
    step.op.fwd_b = !first && (level <= LogNW'(FgLogWidth));
    step.op.to_node = level == node_level;
    step.op.first_beat = step.op.to_node && (chunk == '0);
    step.op.last_beat = step.op.to_node && (chunk == last_chunk);
    step.done = step.op.last_beat;
    if (chunk != last_chunk) begin
      step.next_level = level;
      step.next_chunk = chunk + FgChunkW'(1);
      step.next_from_root = step.op.from_root;
    end else begin
      step.next_level = level - LogNW'(1);
      step.next_chunk = '0;
      step.next_from_root = 1'b0;
    end
    return step;
  endfunction

  // second root row of a step, the upper half of its parent, and none for a pass
  function automatic logic [RootRowW-1:0] root_row_b(
      input logic [FgChunkW-1:0] chunk, input logic pass, input logic [LogNW-1:0] n_log2);
    if (pass || n_log2 <= LogNW'(FgLogWidth)) begin
      return '0;
    end
    return RootRowW'(chunk) + RootRowW'(1 << (n_log2 - LogNW'(FgLogWidth + 1)));
  endfunction

  exec_state_e state_q;
  logic [EnginePairW-1:0] start_buffer_q;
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
      tree_cons_sched_rd_buffer <= '0;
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

  logic [DecLogNMax-1:0] next_base;
  logic [LogNW-1:0] next_top;
  logic [DecLogNMax-1:0] cur_base;

  assign next_base = DecLogNMax'(next_rec_q.index) << next_rec_q.level;
  assign cur_base  = DecLogNMax'(cur_rec_q.index) << cur_rec_q.level;

  // top level of a descent: the root for a one-node code, else the lowest set bit of the
  // node's first position, where its g step is taken, and below the root for the first node
  always_comb begin
    next_top = n_log2_q - LogNW'(1);
    if (next_rec_q.level == n_log2_q) begin
      next_top = n_log2_q;
    end else begin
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

  // op sequencer: the first step of a node issues with the advance, the rest from the descent

  logic [LogNW-1:0] op_level_q;
  logic [FgChunkW-1:0] op_chunk_q;
  exec_step_t lead_step;
  exec_step_t desc_step;
  gal_fg_op_t issue_op;
  logic [FgChunkW-1:0] issue_next_chunk;
  logic issue_next_from_root;
  logic issue;
  logic [LogNW-1:0] issue_parent_level;
  logic [LlrRowW-1:0] issue_rd_row_a;
  logic [LlrRowW-1:0] issue_rd_row_b;

  assign lead_step = step_make(next_top, '0, 1'b1, next_rec_q.level, next_base, n_log2_q);
  assign desc_step = step_make(op_level_q, op_chunk_q, 1'b0, cur_rec_q.level, cur_base, n_log2_q);
  assign issue_op = advance ? lead_step.op : desc_step.op;
  assign issue_next_chunk = advance ? lead_step.next_chunk : desc_step.next_chunk;
  assign issue_next_from_root = advance ? lead_step.next_from_root : desc_step.next_from_root;

  assign issue_parent_level = issue_op.level + LogNW'(1);

  always_comb begin
    issue_rd_row_a = llr_level_row(issue_parent_level, issue_op.chunk);
    issue_rd_row_b = issue_rd_row_a + llr_level_half(issue_parent_level);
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
  logic cur_node_last;
  logic node_done_q;
  logic node_done;
  logic root_ready_q;
  logic lead_prefetch;
  logic drain_empty;

  assign abort_now = srch_eng_abort && (state_q != EXEC_IDLE) && (state_q != EXEC_DRAIN);

  assign cur_node_last = (cur_index_q + SchedCountW'(1)) == node_count_q;
  assign node_done = node_end || node_done_q;

  // the root read of a node's first step goes out in the cycle before the step, so a node
  // that starts at the root waits until the read is under way
  assign advance = !abort_now && next_valid_q && ((state_q == EXEC_FETCH) ||
      ((state_q == EXEC_EVAL) && node_done && !cur_node_last &&
       (!lead_step.op.from_root || root_ready_q)));

  assign issue = !abort_now && !stop_seen && (advance || (state_q == EXEC_DESCEND));

  assign lead_prefetch = (state_q == EXEC_EVAL) && next_valid_q && lead_step.op.from_root
      && !advance && !abort_now && !stop_seen;

  // nothing of the decode is left in the f/g pipeline or gal_node after this cycle
  assign drain_empty = !fg_busy && !node_tree_busy && !exec_fg_op_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EXEC_IDLE;
      start_buffer_q <= '0;
      start_list_log2_q <= '0;
      n_log2_q <= '0;
      node_count_q <= '0;
      aborted_q <= 1'b0;
      cur_rec_q <= '0;
      cur_index_q <= '0;
      op_level_q <= '0;
      op_chunk_q <= '0;
      tree_srch_start_ready <= 1'b0;
      tree_crc_start_valid <= 1'b0;
      tree_crc_start <= '0;
      tree_crc_end_valid <= 1'b0;
      tree_crc_end_aborted <= 1'b0;
      exec_fg_op_valid <= 1'b0;
      exec_fg_op <= '0;
      exec_fg_parent_level <= '0;
      exec_fg_rd_row_a <= '0;
      exec_fg_rd_row_b <= '0;
      tree_rrec_root_rd_en <= 1'b0;
      tree_rrec_root_rd_buffer <= '0;
      tree_rrec_root_rd_row_a <= '0;
      tree_rrec_root_rd_row_b <= '0;
      root_ready_q <= 1'b0;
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

      // f/g step, with its parent level and row addresses registered beside it
      exec_fg_op_valid <= issue;
      if (issue) begin
        exec_fg_op <= issue_op;
        exec_fg_parent_level <= issue_parent_level;
        exec_fg_rd_row_a <= issue_rd_row_a;
        exec_fg_rd_row_b <= issue_rd_row_b;
      end

      // root rows of the step that issues in the next cycle
      root_ready_q <= lead_prefetch;
      if (issue && issue_next_from_root) begin
        tree_rrec_root_rd_en <= 1'b1;
        tree_rrec_root_rd_buffer <= start_buffer_q;
        tree_rrec_root_rd_row_a <= RootRowW'(issue_next_chunk);
        tree_rrec_root_rd_row_b <= root_row_b(
            issue_next_chunk, issue_op.op == FG_OP_PASS, n_log2_q
        );
      end else if (lead_prefetch) begin
        tree_rrec_root_rd_en <= 1'b1;
        tree_rrec_root_rd_buffer <= start_buffer_q;
        tree_rrec_root_rd_row_a <= '0;
        tree_rrec_root_rd_row_b <= root_row_b('0, lead_step.op.op == FG_OP_PASS, n_log2_q);
      end

      // codeword merge of a finished node, one cycle after its last survivors
      if (node_end) begin
        exec_psum_merge_level <= cur_rec_q.level;
        exec_psum_merge_top   <= merge_top;
      end

      case (state_q)
        EXEC_IDLE: begin
          tree_srch_start_ready <= crc_tree_room;
          tree_node_flush <= 1'b0;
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
            exec_cycle_count <= CycleCountW'(1);
            exec_step_count <= '0;
            state_q <= srch_eng_abort ? EXEC_DRAIN : EXEC_FETCH;
            // the first step always reads the root, so its rows go out with the start
            tree_rrec_root_rd_en <= !srch_eng_abort;
            tree_rrec_root_rd_buffer <= srch_tree_start.buffer;
            tree_rrec_root_rd_row_a <= '0;
            tree_rrec_root_rd_row_b <= root_row_b(
                '0,
                cons_tree_sched_first[srch_tree_start.buffer].level
                    == cons_eng_ctx[srch_tree_start.buffer].n_log2,
                cons_eng_ctx[srch_tree_start.buffer].n_log2
            );
          end
        end

        EXEC_FETCH, EXEC_EVAL, EXEC_DESCEND: begin
          if (abort_now) begin
            aborted_q <= 1'b1;
            tree_node_flush <= 1'b1;
            state_q <= EXEC_DRAIN;
          end else if (stop_seen) begin
            tree_node_flush <= 1'b1;
            state_q <= EXEC_DRAIN;
            if (drain_empty) begin
              tree_crc_end_valid <= 1'b1;
              tree_crc_end_aborted <= aborted_q;
              exec_decode_done <= 1'b1;
              state_q <= EXEC_IDLE;
            end
          end else if (state_q == EXEC_EVAL && node_done && cur_node_last) begin
            state_q <= EXEC_LAST;
          end else if (advance) begin
            cur_rec_q <= next_rec_q;
            if (state_q == EXEC_EVAL) begin
              cur_index_q <= cur_index_q + SchedCountW'(1);
            end
            op_level_q <= lead_step.next_level;
            op_chunk_q <= lead_step.next_chunk;
            if (lead_step.op.op != FG_OP_PASS) begin
              exec_ptr_claim_valid <= 1'b1;
              exec_ptr_claim_low   <= next_rec_q.level;
              exec_ptr_claim_high  <= next_top;
            end
            tree_node_cmd.node_class <= next_rec_q.node_class;
            tree_node_cmd.level <= next_rec_q.level;
            tree_node_cmd.bit_base <= next_base;
            tree_node_cmd.list_log2 <= start_list_log2_q;
            tree_node_cmd.decode_last <= (state_q == EXEC_EVAL)
                ? ((cur_index_q + SchedCountW'(2)) == node_count_q)
                : (node_count_q == SchedCountW'(1));
            state_q <= lead_step.done ? EXEC_EVAL : EXEC_DESCEND;
          end else if (state_q == EXEC_DESCEND) begin
            op_level_q <= desc_step.next_level;
            op_chunk_q <= desc_step.next_chunk;
            if (desc_step.done) begin
              state_q <= EXEC_EVAL;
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
            if (drain_empty) begin
              tree_crc_end_valid <= 1'b1;
              tree_crc_end_aborted <= aborted_q || srch_eng_abort;
              exec_decode_done <= 1'b1;
              state_q <= EXEC_IDLE;
            end
          end else if (node_tree_bits_valid) begin
            // the last node's bits leave gal_node in this cycle, so the end follows them
            tree_crc_end_valid <= 1'b1;
            tree_crc_end_aborted <= aborted_q || srch_eng_abort;
            exec_decode_done <= 1'b1;
            state_q <= EXEC_IDLE;
          end
        end

        EXEC_DRAIN: begin
          tree_node_flush <= 1'b1;
          if (srch_eng_abort) begin
            aborted_q <= 1'b1;
          end
          if (drain_empty) begin
            tree_crc_end_valid <= 1'b1;
            tree_crc_end_aborted <= aborted_q || srch_eng_abort;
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
