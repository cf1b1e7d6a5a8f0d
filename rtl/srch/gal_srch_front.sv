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

    output logic          front_store_assign_valid,
    output gal_srch_hyp_t front_store_assign_hyp,
    input  logic          store_front_room,

    output logic         [EngineCount-1:0]              front_store_verdict_valid,
    output logic         [EngineCount-1:0][HypTagW-1:0] front_store_verdict_tag,
    output logic         [EngineCount-1:0]              front_store_verdict_dropped,
    output gal_verdict_t [EngineCount-1:0]              front_store_verdict,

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
    // fill tags are compared with the pair by the bound checker, not by the logic
    input  gal_fill_done_t rrec_srch_filled,
    // verilator lint_on UNUSEDSIGNAL

    output logic            srch_dma_gather_req_valid,
    input  logic            dma_srch_gather_req_ready,
    output gal_gather_req_t srch_dma_gather_req,

    output logic              [EngineCount-1:0] srch_tree_start_valid,
    input  logic              [EngineCount-1:0] tree_srch_start_ready,
    output gal_engine_start_t [EngineCount-1:0] srch_tree_start,
    output logic              [EngineCount-1:0] srch_eng_abort,
    input  logic              [EngineCount-1:0] tree_srch_end_valid,
    input  logic              [EngineCount-1:0] crc_srch_verdict_valid,
    output logic              [EngineCount-1:0] srch_crc_verdict_ready,
    input  gal_verdict_t      [EngineCount-1:0] crc_srch_verdict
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
  // only the job's source address and threshold are read here
  gal_srch_job_t                    code_job;
  // verilator lint_on UNUSEDSIGNAL

  // code a pair was last built for
  typedef struct packed {
    logic [LogNW-1:0] n_log2;
    gal_rm_mode_e     mode;
    logic [DciKW-1:0] k;
    logic [EW-1:0]    e;
  } pair_code_t;

  localparam int unsigned LoadW = $clog2(PairsPerEngine + 1);

  typedef logic [EnginePairW-1:0] buffer_t;
  typedef buffer_t [PairsPerEngine-1:0] start_order_t;
  typedef logic [LoadW-1:0] order_count_t;

  // pair issue stage
  logic                                  ready_full_q;
  gal_srch_hyp_t                         ready_hyp_q;
  gal_code_rsp_t                         ready_rsp_q;
  logic           [   AxiAddrW-1:0]      ready_gather_addr_q;
  logic           [   AbandonW-1:0]      ready_threshold_q;
  pair_code_t                            ready_code_q;
  // verilator lint_off UNUSEDSIGNAL
  // only the job's RNTIs, list size and mode are read here
  gal_srch_job_t                         ready_job;
  // verilator lint_on UNUSEDSIGNAL
  pair_code_t                            code_code;
  pair_code_t                            ready_code_next;
  logic                                  ready_drop;
  logic                                  ready_issue;
  logic                                  ready_reuse;
  logic                                  reuse_held;
  logic                                  verdict_on_alloc;
  logic                                  code_to_ready;
  logic           [    HypTagW-1:0]      tag_q;

  // assignment
  logic           [ EngineIdxW-1:0]      alloc_engine;
  logic           [   PairIdxW-1:0]      alloc_pair;
  buffer_t                               alloc_within;
  logic                                  alloc_found;
  logic           [EngineCount-1:0]      engine_take;
  buffer_t        [EngineCount-1:0]      engine_within;
  logic           [EngineCount-1:0]      engine_reuse;
  logic                                  park_go_any;

  // buffer pairs
  logic           [  SrchPairs-1:0]      pair_busy_q;
  logic           [  SrchPairs-1:0]      pair_filled_q;
  logic           [  SrchPairs-1:0]      pair_built_q;
  logic           [  SrchPairs-1:0]      pair_running_q;
  logic           [  SrchPairs-1:0]      pair_ended_q;
  gal_srch_hyp_t                         pair_hyp_q          [  SrchPairs];
  pair_code_t                            pair_code_q         [  SrchPairs];
  logic           [  SrchPairs-1:0]      pair_code_valid_q;
  logic           [  SrchPairs-1:0]      pair_match_q;

  // engines
  logic           [EngineCount-1:0]      held_valid_q;
  buffer_t        [EngineCount-1:0]      held_buffer_q;
  gal_srch_hyp_t                         held_hyp_q          [EngineCount];
  logic           [EngineCount-1:0]      park_valid_q;
  gal_build_req_t                        park_build_q        [EngineCount];
  logic           [EngineCount-1:0]      park_go;
  logic           [EngineCount-1:0]      held_verdict;
  logic           [      LoadW-1:0]      active_q            [EngineCount];
  start_order_t   [EngineCount-1:0]      order_q;
  order_count_t   [EngineCount-1:0]      order_count_q;
  buffer_t        [EngineCount-1:0]      run_buffer_q;
  logic           [EngineCount-1:0]      engine_busy_q;
  logic           [EngineCount-1:0]      engine_started_q;
  logic           [EngineCount-1:0]      engine_end;
  buffer_t        [EngineCount-1:0]      start_buffer;
  logic           [EngineCount-1:0]      start_ready;
  logic           [EngineCount-1:0]      start_discard;
  logic           [EngineCount-1:0]      start_issue;
  logic           [EngineCount-1:0]      start_take;
  logic           [EngineCount-1:0]      verdict_take;
  gal_srch_hyp_t                         verdict_hyp         [EngineCount];
  logic                                  filled_take;
  logic                                  built_take;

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

  function automatic logic [PairIdxW-1:0] pair_index(int unsigned engine, buffer_t buffer);
    return PairIdxW'(PairsPerEngine * engine + int'(buffer));
  endfunction

  // code of the hypothesis moving to the issue stage
  assign code_code = '{
          n_log2: code_rsp_q.n_log2,
          mode: code_rsp_q.mode,
          k: DciKW'(code_hyp_q.a) + CrcLen,
          e: code_hyp_q.e
      };
  assign ready_code_next = code_to_ready ? code_code : ready_code_q;

  // the code match of each pair is kept in a register, so the wide compare stays off the path
  // from the pair state through the choice to the assignment registers. a pair only changes its
  // code at an assignment, which clears its match.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_match_q <= '0;
    end else begin
      for (int p = 0; p < SrchPairs; p++) begin
        pair_match_q[p] <= !(ready_issue && (alloc_pair == PairIdxW'(p))) &&
            (pair_code_valid_q[p] || (built_take && (cons_srch_built.buffer == PairIdxW'(p)))) &&
            (pair_code_q[p] == ready_code_next);
      end
    end
  end

  // pair choice within each engine: a free pair built for this code, a free pair, then a pair
  // whose decode has ended before its verdict. an engine refills one pair at a time, and not
  // while the build of its last refill is still parked, because the park register holds one
  // build. a free pair can be taken beside a parked build.
  always_comb begin
    for (int e = 0; e < EngineCount; e++) begin
      logic [PairsPerEngine-1:0] free_pair;
      logic [PairsPerEngine-1:0] match_pair;
      logic [PairsPerEngine-1:0] reuse_pair;
      logic [PairIdxW-1:0] p;
      for (int b = 0; b < PairsPerEngine; b++) begin
        p = pair_index(e, EnginePairW'(b));
        free_pair[b] = !pair_busy_q[p];
        match_pair[b] = pair_match_q[p];
        reuse_pair[b] = pair_busy_q[p] && pair_ended_q[p] && !held_valid_q[e] && !park_valid_q[e];
      end
      engine_take[e]   = 1'b1;
      engine_within[e] = 1'b0;
      engine_reuse[e]  = 1'b0;
      if (free_pair[0] && match_pair[0]) begin
        engine_within[e] = 1'b0;
      end else if (free_pair[1] && match_pair[1]) begin
        engine_within[e] = 1'b1;
      end else if (free_pair[0]) begin
        engine_within[e] = 1'b0;
      end else if (free_pair[1]) begin
        engine_within[e] = 1'b1;
      end else if (reuse_pair[0] && (match_pair[0] || !reuse_pair[1] || !match_pair[1])) begin
        engine_within[e] = 1'b0;
        engine_reuse[e]  = 1'b1;
      end else if (reuse_pair[1]) begin
        engine_within[e] = 1'b1;
        engine_reuse[e]  = 1'b1;
      end else begin
        engine_take[e] = 1'b0;
      end
    end
  end

  // engine choice: of the engines that can take the hypothesis, the one with fewer hypotheses
  // loaded or running, the lower engine on a tie
  always_comb begin
    alloc_engine = '0;
    alloc_found  = 1'b0;
    for (int e = 0; e < EngineCount; e++) begin
      if (engine_take[e] && (!alloc_found || (active_q[e] < active_q[alloc_engine]))) begin
        alloc_engine = EngineIdxW'(e);
        alloc_found  = 1'b1;
      end
    end
  end

  assign alloc_within = engine_within[alloc_engine];
  assign ready_reuse = engine_reuse[alloc_engine];

  assign alloc_pair = pair_index(int'(alloc_engine), alloc_within);

  // pair issue
  assign ready_job = job_table[ready_hyp_q.job];
  assign ready_drop = ready_full_q && (job_stop[ready_hyp_q.job] || !ready_rsp_q.valid_code);
  // the llr buffer of a pair is free from the end event of its decode, while gal_crc holds the
  // context and interleaver table until the verdict. so a pair whose decode has ended takes the
  // gather and fill of the next hypothesis at once, and its build is parked until the verdict.
  assign park_go_any = |park_go;
  assign ready_issue = ready_full_q && !ready_drop && alloc_found && store_front_room &&
      !srch_dma_gather_req_valid && !srch_rrec_fill_valid && !srch_cons_build_valid &&
      !park_go_any;
  // a verdict in the cycle of the reuse frees the pair at once, and the build goes out with it
  assign verdict_on_alloc = ready_reuse && verdict_take[alloc_engine] &&
      (crc_srch_verdict[alloc_engine].buffer == alloc_within);
  assign reuse_held = ready_reuse && !verdict_on_alloc;

  assign front_top_bad_desc_valid = ready_full_q && !job_stop[ready_hyp_q.job] &&
      !ready_rsp_q.valid_code;
  assign front_top_bad_desc_job = ready_hyp_q.job;

  assign front_store_assign_valid = ready_issue;

  always_comb begin
    front_store_assign_hyp     = ready_hyp_q;
    front_store_assign_hyp.tag = tag_q;
  end

  // parked builds leave once the verdict of their pair is in, lower engine first
  always_comb begin
    logic taken;
    taken = srch_cons_build_valid;
    for (int e = 0; e < EngineCount; e++) begin
      park_go[e] = park_valid_q[e] && (!held_valid_q[e] || held_verdict[e]) && !taken;
      taken = taken || park_go[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_full_q              <= 1'b0;
      ready_hyp_q               <= '0;
      ready_rsp_q               <= '0;
      ready_gather_addr_q       <= '0;
      ready_threshold_q         <= '0;
      ready_code_q              <= '0;
      tag_q                     <= '0;
      srch_dma_gather_req_valid <= 1'b0;
      srch_dma_gather_req       <= '0;
      srch_rrec_fill_valid      <= 1'b0;
      srch_rrec_fill            <= '0;
      srch_cons_build_valid     <= 1'b0;
      srch_cons_build           <= '0;
      park_valid_q              <= '0;
      for (int e = 0; e < EngineCount; e++) begin
        park_build_q[e] <= '0;
      end
    end else begin
      if (code_to_ready) begin
        ready_full_q        <= 1'b1;
        ready_hyp_q         <= code_hyp_q;
        ready_rsp_q         <= code_rsp_q;
        ready_gather_addr_q <= code_gather_addr_q;
        ready_threshold_q   <= code_threshold;
        ready_code_q        <= code_code;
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
        gal_build_req_t build;
        build                = '0;
        build.buffer         = alloc_pair;
        build.ctx.tag        = tag_q;
        build.ctx.n_log2     = ready_rsp_q.n_log2;
        build.ctx.mode       = ready_rsp_q.mode;
        build.ctx.k          = ready_code_q.k;
        build.ctx.a          = ready_hyp_q.a;
        build.ctx.e          = ready_hyp_q.e;
        build.ctx.rnti       = ready_job.rnti;
        build.ctx.rnti_count = ready_job.rnti_count;
        build.ctx.list_log2  = ready_job.list_log2;
        build.ctx.threshold  = ready_threshold_q;
        build.ctx.node_count = '0;

        tag_q                         <= tag_q + HypTagW'(1);

        srch_dma_gather_req_valid     <= 1'b1;
        srch_dma_gather_req.addr      <= ready_gather_addr_q;
        srch_dma_gather_req.cce_mode  <= ready_job.search;
        srch_dma_gather_req.llr_count <= ready_hyp_q.e;

        srch_rrec_fill_valid          <= 1'b1;
        srch_rrec_fill.buffer         <= alloc_pair;
        srch_rrec_fill.tag            <= tag_q;
        srch_rrec_fill.n_log2         <= ready_rsp_q.n_log2;
        srch_rrec_fill.mode           <= ready_rsp_q.mode;
        srch_rrec_fill.e              <= ready_hyp_q.e;

        if (reuse_held) begin
          park_valid_q[alloc_engine] <= 1'b1;
          park_build_q[alloc_engine] <= build;
        end else begin
          srch_cons_build_valid <= 1'b1;
          srch_cons_build       <= build;
        end
      end

      for (int e = 0; e < EngineCount; e++) begin
        if (park_go[e]) begin
          park_valid_q[e]       <= 1'b0;
          srch_cons_build_valid <= 1'b1;
          srch_cons_build       <= park_build_q[e];
        end
      end
    end
  end

  // engine events
  assign filled_take = rrec_srch_filled_valid && srch_rrec_filled_ready;
  assign built_take = cons_srch_built_valid && srch_cons_built_ready;

  assign front_top_bus_err_valid = filled_take && rrec_srch_filled.err;
  assign front_top_bus_err_job = pair_hyp_q[rrec_srch_filled.buffer].job;

  always_comb begin
    for (int e = 0; e < EngineCount; e++) begin
      logic [PairIdxW-1:0] verdict_pair;
      logic [PairIdxW-1:0] start_pair;
      verdict_take[e] = crc_srch_verdict_valid[e] && srch_crc_verdict_ready[e];
      start_take[e] = srch_tree_start_valid[e] && tree_srch_start_ready[e];
      engine_end[e] = tree_srch_end_valid[e] && engine_started_q[e];

      // the verdict of a refilled pair belongs to the hypothesis held back from it
      verdict_pair = pair_index(e, crc_srch_verdict[e].buffer);
      held_verdict[e] = verdict_take[e] && held_valid_q[e] &&
          (crc_srch_verdict[e].buffer == held_buffer_q[e]);
      verdict_hyp[e] = held_verdict[e] ? held_hyp_q[e] : pair_hyp_q[verdict_pair];

      // a pair whose job has stopped is released only once its fill and build are both back.
      // its drop waits a cycle when the engine's verdict takes the store port.
      start_buffer[e] = order_q[e][0];
      start_pair = pair_index(e, start_buffer[e]);
      start_ready[e] = (order_count_q[e] != '0) && pair_busy_q[start_pair] &&
          pair_filled_q[start_pair] && pair_built_q[start_pair] && !pair_running_q[start_pair];
      start_discard[e] = start_ready[e] && job_stop[pair_hyp_q[start_pair].job] && !verdict_take[e];
      // the next start is offered in the cycle that the engine's end event arrives
      start_issue[e] = start_ready[e] && !job_stop[pair_hyp_q[start_pair].job] &&
          (!engine_busy_q[e] || engine_end[e]);

      front_store_verdict_valid[e] = verdict_take[e] || start_discard[e];
      front_store_verdict_dropped[e] = !verdict_take[e];
      front_store_verdict_tag[e] = verdict_take[e] ? verdict_hyp[e].tag :
          pair_hyp_q[start_pair].tag;
      front_store_verdict[e] = crc_srch_verdict[e];
    end
  end

  // pair state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_busy_q            <= '0;
      pair_filled_q          <= '0;
      pair_built_q           <= '0;
      pair_running_q         <= '0;
      pair_ended_q           <= '0;
      pair_code_valid_q      <= '0;
      held_valid_q           <= '0;
      held_buffer_q          <= '0;
      order_q                <= '0;
      order_count_q          <= '0;
      run_buffer_q           <= '0;
      engine_busy_q          <= '0;
      engine_started_q       <= '0;
      srch_tree_start_valid  <= '0;
      srch_tree_start        <= '0;
      srch_eng_abort         <= '0;
      srch_crc_verdict_ready <= '0;
      srch_rrec_filled_ready <= 1'b0;
      srch_cons_built_ready  <= 1'b0;
      for (int p = 0; p < SrchPairs; p++) begin
        pair_hyp_q[p]  <= '0;
        pair_code_q[p] <= '0;
      end
      for (int e = 0; e < EngineCount; e++) begin
        held_hyp_q[e] <= '0;
        active_q[e]   <= '0;
      end
    end else begin
      srch_rrec_filled_ready <= 1'b1;
      srch_cons_built_ready  <= 1'b1;
      srch_crc_verdict_ready <= '1;

      // a refilled pair stays running and ended until the verdict of its previous decode
      if (ready_issue) begin
        pair_busy_q[alloc_pair]       <= 1'b1;
        pair_filled_q[alloc_pair]     <= 1'b0;
        pair_built_q[alloc_pair]      <= 1'b0;
        pair_running_q[alloc_pair]    <= reuse_held;
        pair_hyp_q[alloc_pair]        <= ready_hyp_q;
        pair_hyp_q[alloc_pair].tag    <= tag_q;
        pair_code_q[alloc_pair]       <= ready_code_q;
        pair_code_valid_q[alloc_pair] <= 1'b0;
      end
      if (ready_issue && reuse_held) begin
        held_valid_q[alloc_engine]  <= 1'b1;
        held_buffer_q[alloc_engine] <= alloc_within;
        held_hyp_q[alloc_engine]    <= pair_hyp_q[alloc_pair];
      end

      if (filled_take) begin
        pair_filled_q[rrec_srch_filled.buffer] <= 1'b1;
      end
      if (built_take) begin
        pair_built_q[cons_srch_built.buffer]      <= 1'b1;
        pair_code_valid_q[cons_srch_built.buffer] <= 1'b1;
      end

      for (int e = 0; e < EngineCount; e++) begin
        logic [PairIdxW-1:0] start_pair;
        logic [PairIdxW-1:0] run_pair;
        logic [PairIdxW-1:0] verdict_pair;
        logic                push;
        logic                pop;
        start_pair   = pair_index(e, start_buffer[e]);
        run_pair     = pair_index(e, run_buffer_q[e]);
        verdict_pair = pair_index(e, crc_srch_verdict[e].buffer);
        push         = ready_issue && (int'(alloc_engine) == e);
        pop          = start_issue[e] || start_discard[e];

        // start order of the engine
        if (pop) begin
          order_q[e][0] <= order_q[e][1];
        end
        if (push) begin
          order_q[e][int'(order_count_q[e])-int'(pop)] <= alloc_within;
        end
        order_count_q[e] <= order_count_q[e] + LoadW'(push) - LoadW'(pop);
        // a hypothesis counts from its assignment to its end event, or to its drop
        active_q[e] <= active_q[e] + LoadW'(push) - LoadW'(engine_end[e]) -
            LoadW'(start_discard[e]);

        // the engine takes the next start once its end event is out, while gal_crc still holds
        // the pair for the verdict. the pair is released by the verdict, which gal_crc sends
        // only after that end event
        if (engine_end[e]) begin
          engine_busy_q[e]       <= 1'b0;
          engine_started_q[e]    <= 1'b0;
          pair_ended_q[run_pair] <= 1'b1;
        end

        if (start_discard[e]) begin
          pair_busy_q[start_pair] <= 1'b0;
        end
        if (start_issue[e]) begin
          pair_running_q[start_pair]   <= 1'b1;
          run_buffer_q[e]              <= start_buffer[e];
          engine_busy_q[e]             <= 1'b1;
          srch_tree_start_valid[e]     <= 1'b1;
          srch_tree_start[e].buffer    <= start_buffer[e];
          srch_tree_start[e].tag       <= pair_hyp_q[start_pair].tag;
          srch_tree_start[e].list_log2 <= job_table[pair_hyp_q[start_pair].job].list_log2;
        end
        if (start_take[e]) begin
          srch_tree_start_valid[e] <= 1'b0;
          engine_started_q[e]      <= 1'b1;
        end

        if (verdict_take[e] && !held_verdict[e] &&
            !(ready_issue && verdict_on_alloc && (alloc_pair == verdict_pair))) begin
          pair_busy_q[verdict_pair] <= 1'b0;
        end
        if (verdict_take[e]) begin
          pair_running_q[verdict_pair] <= 1'b0;
          pair_ended_q[verdict_pair]   <= 1'b0;
        end
        if (held_verdict[e]) begin
          held_valid_q[e] <= 1'b0;
        end

        // the engine stops on this level and still sends its end event
        srch_eng_abort[e] <= (engine_started_q[e] || start_take[e]) && !engine_end[e] &&
            job_stop[pair_hyp_q[run_pair].job];
      end
    end
  end

  // job references
  always_comb begin
    for (int j = 0; j < SrchJobSlots; j++) begin
      front_top_job_busy[j] = (code_full_q && (code_hyp_q.job == SrchJobIdxW'(j))) ||
          (ready_full_q && (ready_hyp_q.job == SrchJobIdxW'(j)));
      for (int e = 0; e < EngineCount; e++) begin
        if (held_valid_q[e] && (held_hyp_q[e].job == SrchJobIdxW'(j))) begin
          front_top_job_busy[j] = 1'b1;
        end
      end
      for (int p = 0; p < SrchPairs; p++) begin
        if (pair_busy_q[p] && (pair_hyp_q[p].job == SrchJobIdxW'(j))) begin
          front_top_job_busy[j] = 1'b1;
        end
      end
    end
  end

endmodule
