module gal_srch_front
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                             top_front_job_valid,
    input  logic          [ SrchJobIdxW-1:0] top_front_job_index,
    input  gal_srch_job_t                    job_table               [SrchJobSlots],
    input  logic          [SrchJobSlots-1:0] job_stop,
    output logic                             front_top_issue_done,
    output logic                             front_top_bad_desc_valid,
    output logic          [ SrchJobIdxW-1:0] front_top_bad_desc_job,
    output logic                             front_top_bus_err_valid,
    output logic          [ SrchJobIdxW-1:0] front_top_bus_err_job,
    output logic          [SrchJobSlots-1:0] front_top_job_busy,

    output logic                               front_cand_fetch_valid,
    input  logic                               cand_front_list_done,
    output logic            [CandListIdxW-1:0] front_cand_index,
    // verilator lint_off UNUSEDSIGNAL
    // the reserved bytes of an entry are not used
    input  gal_cand_entry_t                    cand_front_entry,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               cand_front_duplicate,

    output gal_srch_hyp_t front_hit_pair_hyp      [SrchPairs],
    input  logic          hit_front_verdict_take,
    input  logic          hit_front_verdict_buffer,

    output logic           srch_cons_code_req_valid,
    input  logic           cons_srch_code_req_ready,
    output gal_code_req_t  srch_cons_code_req,
    input  logic           cons_srch_code_rsp_valid,
    output logic           srch_cons_code_rsp_ready,
    input  gal_code_rsp_t  cons_srch_code_rsp,
    output logic           srch_cons_build_valid,
    input  logic           cons_srch_build_ready,
    output gal_build_req_t srch_cons_build,
    input  logic           cons_srch_built_valid,
    output logic           srch_cons_built_ready,
    // verilator lint_off UNUSEDSIGNAL
    // done tags are compared with the pair by the bound checker, not by the logic
    input  gal_buf_done_t  cons_srch_built,
    // verilator lint_on UNUSEDSIGNAL

    output logic           srch_rrec_fill_valid,
    input  logic           rrec_srch_fill_ready,
    output gal_fill_req_t  srch_rrec_fill,
    input  logic           rrec_srch_filled_valid,
    output logic           srch_rrec_filled_ready,
    // verilator lint_off UNUSEDSIGNAL
    input  gal_fill_done_t rrec_srch_filled,
    // verilator lint_on UNUSEDSIGNAL

    output logic            srch_dma_gather_req_valid,
    input  logic            dma_srch_gather_req_ready,
    output gal_gather_req_t srch_dma_gather_req,

    output logic              srch_tree_start_valid,
    input  logic              tree_srch_start_ready,
    output gal_engine_start_t srch_tree_start,
    output logic              srch_eng_abort,
    input  logic              tree_srch_end_valid
);

  localparam logic [DciKW-1:0] CrcLen = DciKW'(DciCrcW);
  localparam int unsigned CceShift = $clog2(CceBytes);
  localparam int unsigned AddrHighW = AxiAddrW - CceShift - CceIdxW;

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_LIST,
    GEN_LOOKUP,
    GEN_CAND,
    GEN_DECODE,
    GEN_FINISH
  } gen_state_e;

  // hypothesis generator
  gen_state_e                       gen_state_q;
  logic          [CandListIdxW-1:0] gen_cand_q;
  logic                             gen_second_q;
  // verilator lint_off UNUSEDSIGNAL
  // each stage reads only the job fields it needs
  gal_srch_job_t                    gen_job;
  // verilator lint_on UNUSEDSIGNAL
  logic                             gen_stop;
  logic          [          EW-1:0] cand_e;
  logic                             size0_fits;
  logic                             size1_fits;
  logic                             size1_distinct;
  logic                             want_size0;
  logic                             want_size1;
  logic                             cand_emit;
  logic                             cand_next;
  logic                             cand_final;
  gal_srch_hyp_t                    emit_hyp;
  logic                             emit;

  // code parameter stage
  logic                             code_full_q;
  logic                             code_have_rsp_q;
  gal_srch_hyp_t                    code_hyp_q;
  gal_code_rsp_t                    code_rsp_q;
  logic          [    AxiAddrW-1:0] code_gather_addr_q;
  logic          [             1:0] addr_step_q;
  logic                             addr_carry_q;
  logic          [     CceIdxW-1:0] addr_low_q;
  logic          [    AbandonW-1:0] code_threshold;
  // verilator lint_off UNUSEDSIGNAL
  gal_srch_job_t                    code_job;
  // verilator lint_on UNUSEDSIGNAL

  // pair issue stage
  logic                             ready_full_q;
  gal_srch_hyp_t                    ready_hyp_q;
  gal_code_rsp_t                    ready_rsp_q;
  logic          [    AxiAddrW-1:0] ready_gather_addr_q;
  logic          [    AbandonW-1:0] ready_threshold_q;
  // verilator lint_off UNUSEDSIGNAL
  gal_srch_job_t                    ready_job;
  // verilator lint_on UNUSEDSIGNAL
  logic                             ready_drop;
  logic                             ready_issue;
  logic                             ready_reuse;
  logic                             reuse_held;
  logic                             verdict_on_alloc;
  logic                             code_to_ready;
  logic          [     HypTagW-1:0] tag_q;

  // buffer pairs
  logic          [   SrchPairs-1:0] pair_busy_q;
  logic          [   SrchPairs-1:0] pair_filled_q;
  logic          [   SrchPairs-1:0] pair_built_q;
  logic          [   SrchPairs-1:0] pair_running_q;
  logic          [   SrchPairs-1:0] pair_ended_q;
  gal_srch_hyp_t                    pair_hyp_q          [SrchPairs];
  logic                             held_valid_q;
  logic                             held_buffer_q;
  gal_srch_hyp_t                    held_hyp_q;
  logic                             build_wait_q;
  logic                             held_verdict;
  logic                             alloc_ptr_q;
  logic                             start_ptr_q;
  logic                             run_ptr_q;
  logic                             engine_busy_q;
  logic                             engine_started_q;
  logic                             engine_end;
  logic                             start_ready;
  logic                             start_discard;
  logic                             start_issue;
  logic                             filled_take;
  logic                             built_take;
  logic                             start_take;

  assign gen_job  = job_table[top_front_job_index];
  assign gen_stop = job_stop[top_front_job_index];

  // candidate sizes
  always_comb begin
    unique case (cand_front_entry.agg_level[AggLevelW-1:0])
      5'd2:    cand_e = EW'(2 * CceLlrs);
      5'd4:    cand_e = EW'(4 * CceLlrs);
      5'd8:    cand_e = EW'(8 * CceLlrs);
      5'd16:   cand_e = EW'(16 * CceLlrs);
      default: cand_e = EW'(CceLlrs);
    endcase
  end

  assign size0_fits = (EW'(gen_job.size0) + EW'(CrcLen)) <= cand_e;
  assign size1_fits = (EW'(gen_job.size1) + EW'(CrcLen)) <= cand_e;
  assign size1_distinct = (gen_job.size1 != '0) && (gen_job.size1 != gen_job.size0);
  assign want_size0 = !cand_front_duplicate && size0_fits && !gen_second_q;
  assign want_size1 = !cand_front_duplicate && size1_distinct && size1_fits;
  assign cand_emit = want_size0 || want_size1;
  assign cand_final = ({1'b0, gen_cand_q} + CandListCountW'(1)) == gen_job.cand_count;
  assign cand_next = !cand_emit || (!code_full_q && !(want_size0 && want_size1));

  always_comb begin
    emit_hyp            = '0;
    emit_hyp.job        = top_front_job_index;
    emit_hyp.cand_index = gen_cand_q;
    if (gen_job.search) begin
      emit_hyp.start_cce = cand_front_entry.start_cce;
      emit_hyp.agg_level = cand_front_entry.agg_level[AggLevelW-1:0];
      emit_hyp.a         = want_size0 ? gen_job.size0 : gen_job.size1;
      emit_hyp.e         = cand_e;
      emit_hyp.cand_last = !(want_size0 && want_size1);
    end else begin
      emit_hyp.a         = gen_job.size0;
      emit_hyp.e         = gen_job.e_len;
      emit_hyp.cand_last = 1'b1;
    end
  end

  assign emit = !code_full_q && !gen_stop &&
      (((gen_state_q == GEN_CAND) && cand_emit) || (gen_state_q == GEN_DECODE));

  assign front_cand_fetch_valid = (gen_state_q == GEN_IDLE) && top_front_job_valid && !gen_stop &&
      gen_job.search;
  assign front_cand_index = gen_cand_q;
  assign front_top_issue_done = (gen_state_q == GEN_FINISH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state_q  <= GEN_IDLE;
      gen_cand_q   <= '0;
      gen_second_q <= 1'b0;
    end else begin
      unique case (gen_state_q)
        GEN_IDLE: begin
          gen_cand_q   <= '0;
          gen_second_q <= 1'b0;
          if (top_front_job_valid) begin
            if (gen_stop) begin
              gen_state_q <= GEN_FINISH;
            end else if (gen_job.search) begin
              gen_state_q <= GEN_LIST;
            end else begin
              gen_state_q <= GEN_DECODE;
            end
          end
        end
        GEN_LIST: begin
          if (cand_front_list_done) begin
            gen_state_q <= GEN_LOOKUP;
          end
        end
        GEN_LOOKUP: begin
          gen_state_q <= gen_stop ? GEN_FINISH : GEN_CAND;
        end
        GEN_CAND: begin
          if (gen_stop) begin
            gen_state_q <= GEN_FINISH;
          end else if (cand_emit && want_size0 && want_size1) begin
            if (!code_full_q) begin
              gen_second_q <= 1'b1;
            end
          end else if (cand_next) begin
            gen_second_q <= 1'b0;
            gen_cand_q   <= gen_cand_q + CandListIdxW'(1);
            gen_state_q  <= cand_final ? GEN_FINISH : GEN_LOOKUP;
          end
        end
        GEN_DECODE: begin
          if (gen_stop || !code_full_q) begin
            gen_state_q <= GEN_FINISH;
          end
        end
        GEN_FINISH: gen_state_q <= GEN_IDLE;
        default: gen_state_q <= GEN_IDLE;
      endcase
    end
  end

  // code parameters
  assign code_job = job_table[code_hyp_q.job];
  assign code_to_ready = code_full_q && code_have_rsp_q && addr_step_q[1] && !ready_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_full_q              <= 1'b0;
      code_have_rsp_q          <= 1'b0;
      code_hyp_q               <= '0;
      code_rsp_q               <= '0;
      srch_cons_code_req_valid <= 1'b0;
      srch_cons_code_req       <= '0;
      srch_cons_code_rsp_ready <= 1'b0;
    end else begin
      if (emit) begin
        code_full_q              <= 1'b1;
        code_hyp_q               <= emit_hyp;
        srch_cons_code_req_valid <= 1'b1;
        srch_cons_code_req.a     <= emit_hyp.a;
        srch_cons_code_req.e     <= emit_hyp.e;
      end
      if (srch_cons_code_req_valid && cons_srch_code_req_ready) begin
        srch_cons_code_req_valid <= 1'b0;
        srch_cons_code_rsp_ready <= 1'b1;
      end
      if (cons_srch_code_rsp_valid && srch_cons_code_rsp_ready) begin
        srch_cons_code_rsp_ready <= 1'b0;
        code_have_rsp_q          <= 1'b1;
        code_rsp_q               <= cons_srch_code_rsp;
      end
      if (code_to_ready) begin
        code_full_q     <= 1'b0;
        code_have_rsp_q <= 1'b0;
      end
    end
  end

  // the gather address is formed in two steps while the code request is out, low bits first
  // and then the carry into the high bits, to keep the wide add out of one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_step_q <= '0;
    end else if (emit) begin
      addr_step_q <= '0;
    end else if (code_full_q && !addr_step_q[1]) begin
      addr_step_q <= addr_step_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (code_full_q && (addr_step_q == 2'd0)) begin
      {addr_carry_q, addr_low_q} <= {1'b0, code_job.src_addr[CceShift+:CceIdxW]} +
          {1'b0, code_hyp_q.start_cce};
    end
    if (code_full_q && (addr_step_q == 2'd1)) begin
      code_gather_addr_q <= {
        code_job.src_addr[AxiAddrW-1:CceShift+CceIdxW] + AddrHighW'(addr_carry_q),
        addr_low_q,
        code_job.src_addr[CceShift-1:0]
      };
    end
  end

  // threshold of the code, chosen as the hypothesis moves to the issue stage so that the issue
  // itself only copies it
  always_comb begin
    code_threshold = code_job.threshold[AbandonW-1:0];
    if ((code_rsp_q.mode != RM_REPETITION) &&
        (code_job.threshold[ThresholdW-1:AbandonW] != '0)) begin
      code_threshold = code_job.threshold[ThresholdW-1:AbandonW];
    end
  end

  // pair issue
  assign ready_job = job_table[ready_hyp_q.job];
  assign ready_drop = ready_full_q && (job_stop[ready_hyp_q.job] || !ready_rsp_q.valid_code);
  // the llr buffer of a pair is free from the end event of its decode, while gal_crc holds the
  // context and interleaver table until the verdict. so a pair whose decode has ended takes the
  // gather and fill of the next hypothesis at once, and its build waits for the verdict.
  assign ready_reuse = pair_busy_q[alloc_ptr_q] && pair_ended_q[alloc_ptr_q] && !held_valid_q;
  assign ready_issue = ready_full_q && !ready_drop &&
      (!pair_busy_q[alloc_ptr_q] || ready_reuse) && !srch_dma_gather_req_valid &&
      !srch_rrec_fill_valid && !srch_cons_build_valid && !build_wait_q;
  assign held_verdict = hit_front_verdict_take && held_valid_q &&
      (hit_front_verdict_buffer == held_buffer_q);
  // a verdict in the cycle of the reuse frees the pair at once, and the build goes out with it
  assign verdict_on_alloc = hit_front_verdict_take && (hit_front_verdict_buffer == alloc_ptr_q);
  assign reuse_held = ready_reuse && !verdict_on_alloc;

  assign front_top_bad_desc_valid = ready_full_q && !job_stop[ready_hyp_q.job] &&
      !ready_rsp_q.valid_code;
  assign front_top_bad_desc_job = ready_hyp_q.job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_full_q              <= 1'b0;
      ready_hyp_q               <= '0;
      ready_rsp_q               <= '0;
      ready_gather_addr_q       <= '0;
      ready_threshold_q         <= '0;
      tag_q                     <= '0;
      srch_dma_gather_req_valid <= 1'b0;
      srch_dma_gather_req       <= '0;
      srch_rrec_fill_valid      <= 1'b0;
      srch_rrec_fill            <= '0;
      srch_cons_build_valid     <= 1'b0;
      srch_cons_build           <= '0;
      build_wait_q              <= 1'b0;
    end else begin
      if (code_to_ready) begin
        ready_full_q        <= 1'b1;
        ready_hyp_q         <= code_hyp_q;
        ready_rsp_q         <= code_rsp_q;
        ready_gather_addr_q <= code_gather_addr_q;
        ready_threshold_q   <= code_threshold;
      end else if (ready_drop || ready_issue) begin
        ready_full_q <= 1'b0;
      end

      if (srch_dma_gather_req_valid && dma_srch_gather_req_ready) begin
        srch_dma_gather_req_valid <= 1'b0;
      end
      if (srch_rrec_fill_valid && rrec_srch_fill_ready) begin
        srch_rrec_fill_valid <= 1'b0;
      end
      if (srch_cons_build_valid && cons_srch_build_ready) begin
        srch_cons_build_valid <= 1'b0;
      end

      if (ready_issue) begin
        tag_q                          <= tag_q + HypTagW'(1);

        srch_dma_gather_req_valid      <= 1'b1;
        srch_dma_gather_req.addr       <= ready_gather_addr_q;
        srch_dma_gather_req.cce_mode   <= ready_job.search;
        srch_dma_gather_req.llr_count  <= ready_hyp_q.e;

        srch_rrec_fill_valid           <= 1'b1;
        srch_rrec_fill.buffer          <= alloc_ptr_q;
        srch_rrec_fill.tag             <= tag_q;
        srch_rrec_fill.n_log2          <= ready_rsp_q.n_log2;
        srch_rrec_fill.mode            <= ready_rsp_q.mode;
        srch_rrec_fill.e               <= ready_hyp_q.e;

        srch_cons_build_valid          <= !reuse_held;
        build_wait_q                   <= reuse_held;
        srch_cons_build.buffer         <= alloc_ptr_q;
        srch_cons_build.ctx.tag        <= tag_q;
        srch_cons_build.ctx.n_log2     <= ready_rsp_q.n_log2;
        srch_cons_build.ctx.mode       <= ready_rsp_q.mode;
        srch_cons_build.ctx.k          <= DciKW'(ready_hyp_q.a) + CrcLen;
        srch_cons_build.ctx.a          <= ready_hyp_q.a;
        srch_cons_build.ctx.e          <= ready_hyp_q.e;
        srch_cons_build.ctx.rnti       <= ready_job.rnti;
        srch_cons_build.ctx.rnti_count <= ready_job.rnti_count;
        srch_cons_build.ctx.list_log2  <= ready_job.list_log2;
        srch_cons_build.ctx.threshold  <= ready_threshold_q;
        srch_cons_build.ctx.node_count <= '0;
      end
      if (held_verdict) begin
        srch_cons_build_valid <= 1'b1;
        build_wait_q          <= 1'b0;
      end
    end
  end

  // pair state
  assign filled_take = rrec_srch_filled_valid && srch_rrec_filled_ready;
  assign built_take = cons_srch_built_valid && srch_cons_built_ready;
  assign start_take = srch_tree_start_valid && tree_srch_start_ready;
  assign engine_end = tree_srch_end_valid && engine_started_q;

  assign front_top_bus_err_valid = filled_take && rrec_srch_filled.err;
  assign front_top_bus_err_job = pair_hyp_q[rrec_srch_filled.buffer].job;

  // the verdict of a refilled pair belongs to the hypothesis held back from it
  always_comb begin
    front_hit_pair_hyp = pair_hyp_q;
    if (held_valid_q) begin
      front_hit_pair_hyp[held_buffer_q] = held_hyp_q;
    end
  end

  // a pair whose job has stopped is released only once its fill and build are both back
  assign start_ready = pair_busy_q[start_ptr_q] && pair_filled_q[start_ptr_q] &&
      pair_built_q[start_ptr_q] && !pair_running_q[start_ptr_q];
  assign start_discard = start_ready && job_stop[pair_hyp_q[start_ptr_q].job];
  // the next start is offered in the cycle that the engine's end event arrives
  assign start_issue = start_ready && !start_discard && (!engine_busy_q || engine_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_busy_q            <= '0;
      pair_filled_q          <= '0;
      pair_built_q           <= '0;
      pair_running_q         <= '0;
      pair_ended_q           <= '0;
      held_valid_q           <= 1'b0;
      held_buffer_q          <= 1'b0;
      held_hyp_q             <= '0;
      alloc_ptr_q            <= 1'b0;
      start_ptr_q            <= 1'b0;
      run_ptr_q              <= 1'b0;
      engine_busy_q          <= 1'b0;
      engine_started_q       <= 1'b0;
      srch_tree_start_valid  <= 1'b0;
      srch_tree_start        <= '0;
      srch_eng_abort         <= 1'b0;
      srch_rrec_filled_ready <= 1'b0;
      srch_cons_built_ready  <= 1'b0;
      for (int b = 0; b < SrchPairs; b++) begin
        pair_hyp_q[b] <= '0;
      end
    end else begin
      srch_rrec_filled_ready <= 1'b1;
      srch_cons_built_ready  <= 1'b1;

      // a refilled pair stays running and ended until the verdict of its previous decode
      if (ready_issue) begin
        pair_busy_q[alloc_ptr_q]    <= 1'b1;
        pair_filled_q[alloc_ptr_q]  <= 1'b0;
        pair_built_q[alloc_ptr_q]   <= 1'b0;
        pair_running_q[alloc_ptr_q] <= reuse_held;
        pair_hyp_q[alloc_ptr_q]     <= ready_hyp_q;
        pair_hyp_q[alloc_ptr_q].tag <= tag_q;
        alloc_ptr_q                 <= !alloc_ptr_q;
      end
      if (ready_issue && reuse_held) begin
        held_valid_q  <= 1'b1;
        held_buffer_q <= alloc_ptr_q;
        held_hyp_q    <= pair_hyp_q[alloc_ptr_q];
      end

      if (filled_take) begin
        pair_filled_q[rrec_srch_filled.buffer] <= 1'b1;
      end
      if (built_take) begin
        pair_built_q[cons_srch_built.buffer] <= 1'b1;
      end

      // the engine takes the next start once its end event is out, while gal_crc still holds
      // the pair for the verdict. the pair is released by the verdict, which gal_crc sends only
      // after that end event
      if (engine_end) begin
        engine_busy_q           <= 1'b0;
        engine_started_q        <= 1'b0;
        pair_ended_q[run_ptr_q] <= 1'b1;
      end

      if (start_discard) begin
        pair_busy_q[start_ptr_q] <= 1'b0;
        start_ptr_q              <= !start_ptr_q;
      end
      if (start_issue) begin
        pair_running_q[start_ptr_q] <= 1'b1;
        start_ptr_q                 <= !start_ptr_q;
        run_ptr_q                   <= start_ptr_q;
        engine_busy_q               <= 1'b1;
        srch_tree_start_valid       <= 1'b1;
        srch_tree_start.buffer      <= start_ptr_q;
        srch_tree_start.tag         <= pair_hyp_q[start_ptr_q].tag;
        srch_tree_start.list_log2   <= job_table[pair_hyp_q[start_ptr_q].job].list_log2;
      end
      if (start_take) begin
        srch_tree_start_valid <= 1'b0;
        engine_started_q      <= 1'b1;
      end

      if (hit_front_verdict_take && !held_verdict && !(ready_issue && verdict_on_alloc)) begin
        pair_busy_q[hit_front_verdict_buffer] <= 1'b0;
      end
      if (hit_front_verdict_take) begin
        pair_running_q[hit_front_verdict_buffer] <= 1'b0;
        pair_ended_q[hit_front_verdict_buffer]   <= 1'b0;
      end
      if (held_verdict) begin
        held_valid_q <= 1'b0;
      end

      // the engine stops on this level and still sends its end event
      srch_eng_abort <= (engine_started_q || start_take) && !engine_end &&
          job_stop[pair_hyp_q[run_ptr_q].job];
    end
  end

  // job references
  always_comb begin
    for (int j = 0; j < SrchJobSlots; j++) begin
      front_top_job_busy[j] = (code_full_q && (code_hyp_q.job == SrchJobIdxW'(j))) ||
          (ready_full_q && (ready_hyp_q.job == SrchJobIdxW'(j))) ||
          (held_valid_q && (held_hyp_q.job == SrchJobIdxW'(j)));
      for (int b = 0; b < SrchPairs; b++) begin
        if (pair_busy_q[b] && (pair_hyp_q[b].job == SrchJobIdxW'(j))) begin
          front_top_job_busy[j] = 1'b1;
        end
      end
    end
  end

endmodule
