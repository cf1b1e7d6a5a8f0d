module gal_srch_formal
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     host_srch_job_valid,
    input gal_job_t                 host_srch_job,
    input logic                     host_srch_done_ready,
    input logic     [RingCount-1:0] host_srch_abort,

    input logic             dma_srch_rd_req_ready,
    input logic             dma_srch_rd_beat_valid,
    input gal_dma_rd_beat_t dma_srch_rd_beat,
    input logic             dma_srch_gather_req_ready,
    input logic             dma_srch_wr_req_ready,
    input logic             dma_srch_wr_beat_ready,
    input logic             dma_srch_wr_rsp_valid,
    input logic             dma_srch_wr_rsp_err,

    input logic           cons_srch_code_req_ready,
    input logic           cons_srch_code_rsp_valid,
    input gal_code_rsp_t  cons_srch_code_rsp,
    input logic           cons_srch_build_ready,
    input logic           cons_srch_built_valid,
    input gal_buf_done_t  cons_srch_built,
    input logic           rrec_srch_fill_ready,
    input logic           rrec_srch_filled_valid,
    input gal_fill_done_t rrec_srch_filled,

    input logic         [EngineCount-1:0] tree_srch_start_ready,
    input logic         [EngineCount-1:0] tree_srch_end_valid,
    input logic         [EngineCount-1:0] crc_srch_verdict_valid,
    input gal_verdict_t [EngineCount-1:0] crc_srch_verdict
);

  localparam int unsigned CountW = 8;

  logic srch_host_job_ready;
  logic srch_host_done_valid;
  gal_job_done_t srch_host_done;
  logic srch_dma_rd_req_valid;
  gal_dma_req_t srch_dma_rd_req;
  logic srch_dma_rd_beat_ready;
  logic srch_dma_gather_req_valid;
  gal_gather_req_t srch_dma_gather_req;
  logic srch_dma_wr_req_valid;
  gal_dma_req_t srch_dma_wr_req;
  logic srch_dma_wr_beat_valid;
  gal_dma_wr_beat_t srch_dma_wr_beat;
  logic srch_dma_wr_rsp_ready;
  logic srch_cons_code_req_valid;
  gal_code_req_t srch_cons_code_req;
  logic srch_cons_code_rsp_ready;
  logic srch_cons_build_valid;
  gal_build_req_t srch_cons_build;
  logic srch_cons_built_ready;
  logic srch_rrec_fill_valid;
  gal_fill_req_t srch_rrec_fill;
  logic srch_rrec_filled_ready;
  logic [EngineCount-1:0] srch_tree_start_valid;
  gal_engine_start_t [EngineCount-1:0] srch_tree_start;
  logic [EngineCount-1:0] srch_eng_abort;
  logic [EngineCount-1:0] srch_crc_verdict_ready;

  gal_srch u_dut (.*);

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // transfers
  logic job_take;
  logic done_take;
  logic rd_req_take;
  logic rd_beat_take;
  logic wr_req_take;
  logic wr_beat_take;
  logic wr_rsp_take;
  logic code_req_take;
  logic code_rsp_take;
  logic build_take;
  logic built_take;
  logic fill_take;
  logic filled_take;
  logic [EngineCount-1:0] start_take;
  logic [EngineCount-1:0] verdict_take;

  assign job_take      = host_srch_job_valid && srch_host_job_ready;
  assign done_take     = srch_host_done_valid && host_srch_done_ready;
  assign rd_req_take   = srch_dma_rd_req_valid && dma_srch_rd_req_ready;
  assign rd_beat_take  = dma_srch_rd_beat_valid && srch_dma_rd_beat_ready;
  assign wr_req_take   = srch_dma_wr_req_valid && dma_srch_wr_req_ready;
  assign wr_beat_take  = srch_dma_wr_beat_valid && dma_srch_wr_beat_ready;
  assign wr_rsp_take   = dma_srch_wr_rsp_valid && srch_dma_wr_rsp_ready;
  assign code_req_take = srch_cons_code_req_valid && cons_srch_code_req_ready;
  assign code_rsp_take = cons_srch_code_rsp_valid && srch_cons_code_rsp_ready;
  assign build_take    = srch_cons_build_valid && cons_srch_build_ready;
  assign built_take    = cons_srch_built_valid && srch_cons_built_ready;
  assign fill_take     = srch_rrec_fill_valid && rrec_srch_fill_ready;
  assign filled_take   = rrec_srch_filled_valid && srch_rrec_filled_ready;
  assign start_take    = srch_tree_start_valid & tree_srch_start_ready;
  assign verdict_take  = crc_srch_verdict_valid & srch_crc_verdict_ready;

  function automatic logic [PairIdxW-1:0] pair_index(int unsigned engine,
                                                     logic [EnginePairW-1:0] buffer);
    return PairIdxW'(PairsPerEngine * engine + int'(buffer));
  endfunction

  // environment state
  logic [CountW-1:0] jobs_out_q;
  logic [CountW-1:0] code_out_q;
  logic [CountW-1:0] rd_beats_q;
  logic [CountW-1:0] wr_beats_q;
  logic [CountW-1:0] wr_rsp_owed_q;
  logic [SrchPairs-1:0] fill_out_q;
  logic [SrchPairs-1:0] build_out_q;
  logic [HypTagW-1:0] fill_tag_q[SrchPairs];
  logic [HypTagW-1:0] build_tag_q[SrchPairs];
  logic [EngineCount-1:0] engine_running_q;
  gal_engine_start_t engine_start_q[EngineCount];
  logic [SrchPairs-1:0] pair_hold_q;
  gal_engine_start_t verdict_due_q[EngineCount][PairsPerEngine];
  logic [1:0] verdict_count_q[EngineCount];
  logic [SrchJobIdxW-1:0] write_job_q;
  logic [SrchJobIdxW-1:0] retired_job_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      jobs_out_q       <= '0;
      code_out_q       <= '0;
      rd_beats_q       <= '0;
      wr_beats_q       <= '0;
      wr_rsp_owed_q    <= '0;
      fill_out_q       <= '0;
      build_out_q      <= '0;
      engine_running_q <= '0;
      pair_hold_q      <= '0;
      for (int e = 0; e < EngineCount; e++) begin
        engine_start_q[e]  <= '0;
        verdict_count_q[e] <= '0;
      end
      write_job_q      <= '0;
      retired_job_q    <= '0;
    end else begin
      jobs_out_q <= jobs_out_q + CountW'(job_take) - CountW'(done_take);
      code_out_q <= code_out_q + CountW'(code_req_take) - CountW'(code_rsp_take);
      rd_beats_q <= rd_beats_q + (rd_req_take ? CountW'(srch_dma_rd_req.beats) : '0) -
          CountW'(rd_beat_take);
      wr_beats_q <= wr_beats_q + (wr_req_take ? CountW'(srch_dma_wr_req.beats) : '0) -
          CountW'(wr_beat_take);
      wr_rsp_owed_q <= wr_rsp_owed_q + CountW'(wr_req_take) - CountW'(wr_rsp_take);
      if (fill_take) begin
        fill_out_q[srch_rrec_fill.buffer] <= 1'b1;
        fill_tag_q[srch_rrec_fill.buffer] <= srch_rrec_fill.tag;
      end
      if (filled_take) fill_out_q[rrec_srch_filled.buffer] <= 1'b0;
      if (build_take) begin
        build_out_q[srch_cons_build.buffer] <= 1'b1;
        build_tag_q[srch_cons_build.buffer] <= srch_cons_build.ctx.tag;
      end
      if (built_take) build_out_q[cons_srch_built.buffer] <= 1'b0;
      for (int e = 0; e < EngineCount; e++) begin
        if (start_take[e]) begin
          engine_running_q[e] <= 1'b1;
          engine_start_q[e] <= srch_tree_start[e];
          pair_hold_q[pair_index(e, srch_tree_start[e].buffer)] <= 1'b1;
        end
        if (tree_srch_end_valid[e]) engine_running_q[e] <= 1'b0;
        if (verdict_take[e]) begin
          pair_hold_q[pair_index(e, crc_srch_verdict[e].buffer)] <= 1'b0;
          verdict_due_q[e][0] <= verdict_due_q[e][1];
        end
        if (start_take[e]) begin
          verdict_due_q[e][verdict_count_q[e]-2'(verdict_take[e])] <= srch_tree_start[e];
        end
        verdict_count_q[e] <= verdict_count_q[e] + 2'(start_take[e]) - 2'(verdict_take[e]);
      end
      if (wr_req_take) write_job_q <= u_dut.u_hit.job_q;
      if (u_dut.job_retire) retired_job_q <= u_dut.job_head_q;
    end
  end

  // checked descriptors only
  always_comb begin
    if (host_srch_job_valid) begin
      assume (host_srch_job.desc.opcode == OP_DECODE || host_srch_job.desc.opcode == OP_SEARCH);
      assume (host_srch_job.desc.list_log2 <= 8'd3);
      assume (host_srch_job.desc.rnti_count >= 8'd1 && host_srch_job.desc.rnti_count <= 8'd4);
      assume (host_srch_job.desc.a_len >= 16'd1 && host_srch_job.desc.a_len <= 16'(DciAMax));
      assume (host_srch_job.desc.size1 <= 16'(DciAMax));
      assume (host_srch_job.desc.cce_count >= 16'd1 && host_srch_job.desc.cce_count <= 16'(CceMax));
      assume (host_srch_job.desc.cand_count >= 16'd1 &&
              host_srch_job.desc.cand_count <= 16'(CandListMax));
      assume (host_srch_job.desc.e_len >= host_srch_job.desc.a_len + 16'(DciCrcW) &&
              host_srch_job.desc.e_len <= 16'(EMax));
    end
  end

  // responses only for what was asked
  always_comb begin
    assume (!cons_srch_code_rsp_valid || code_out_q != '0);
    assume (!dma_srch_rd_beat_valid ||
            (rd_beats_q != '0 && dma_srch_rd_beat.last == (rd_beats_q == CountW'(1))));
    assume (!dma_srch_wr_rsp_valid || (wr_rsp_owed_q != '0 && wr_beats_q == '0));
    assume (!rrec_srch_filled_valid || (fill_out_q[rrec_srch_filled.buffer] &&
                                        fill_tag_q[rrec_srch_filled.buffer] == rrec_srch_filled.tag));
    assume (!cons_srch_built_valid || (build_out_q[cons_srch_built.buffer] &&
                                       build_tag_q[cons_srch_built.buffer] == cons_srch_built.tag));
    for (int e = 0; e < EngineCount; e++) begin
      assume (!tree_srch_end_valid[e] || engine_running_q[e]);
      assume (!crc_srch_verdict_valid[e] ||
              (verdict_count_q[e] != '0 && !(engine_running_q[e] && verdict_count_q[e] == 2'd1) &&
               crc_srch_verdict[e].buffer == verdict_due_q[e][0].buffer &&
               crc_srch_verdict[e].tag == verdict_due_q[e][0].tag));
    end
  end

  // inputs held until taken
  logic job_held_q;
  logic rd_beat_held_q;
  logic wr_rsp_held_q;
  logic code_rsp_held_q;
  logic built_held_q;
  logic filled_held_q;
  logic [EngineCount-1:0] verdict_held_q;
  gal_job_t job_q;
  gal_dma_rd_beat_t rd_beat_q;
  logic wr_rsp_err_q;
  gal_code_rsp_t code_rsp_q;
  gal_buf_done_t built_q;
  gal_fill_done_t filled_q;
  gal_verdict_t [EngineCount-1:0] verdict_q;

  always_ff @(posedge clk) begin
    job_held_q      <= !init_q && host_srch_job_valid && !srch_host_job_ready;
    rd_beat_held_q  <= !init_q && dma_srch_rd_beat_valid && !srch_dma_rd_beat_ready;
    wr_rsp_held_q   <= !init_q && dma_srch_wr_rsp_valid && !srch_dma_wr_rsp_ready;
    code_rsp_held_q <= !init_q && cons_srch_code_rsp_valid && !srch_cons_code_rsp_ready;
    built_held_q    <= !init_q && cons_srch_built_valid && !srch_cons_built_ready;
    filled_held_q   <= !init_q && rrec_srch_filled_valid && !srch_rrec_filled_ready;
    verdict_held_q  <= init_q ? '0 : crc_srch_verdict_valid & ~srch_crc_verdict_ready;
    job_q           <= host_srch_job;
    rd_beat_q       <= dma_srch_rd_beat;
    wr_rsp_err_q    <= dma_srch_wr_rsp_err;
    code_rsp_q      <= cons_srch_code_rsp;
    built_q         <= cons_srch_built;
    filled_q        <= rrec_srch_filled;
    verdict_q       <= crc_srch_verdict;
  end

  always_comb begin
    if (job_held_q) assume (host_srch_job_valid && host_srch_job == job_q);
    if (rd_beat_held_q) assume (dma_srch_rd_beat_valid && dma_srch_rd_beat == rd_beat_q);
    if (wr_rsp_held_q) assume (dma_srch_wr_rsp_valid && dma_srch_wr_rsp_err == wr_rsp_err_q);
    if (code_rsp_held_q) assume (cons_srch_code_rsp_valid && cons_srch_code_rsp == code_rsp_q);
    if (built_held_q) assume (cons_srch_built_valid && cons_srch_built == built_q);
    if (filled_held_q) assume (rrec_srch_filled_valid && rrec_srch_filled == filled_q);
    for (int e = 0; e < EngineCount; e++) begin
      if (verdict_held_q[e]) assume (crc_srch_verdict_valid[e] && crc_srch_verdict[e] == verdict_q[e]);
    end
  end

  // outputs held until taken
  logic done_held_q;
  logic gather_held_q;
  logic fill_held_q;
  logic build_held_q;
  logic [EngineCount-1:0] start_held_q;
  logic wr_req_held_q;
  logic wr_beat_held_q;
  logic code_req_held_q;
  logic rd_req_held_q;
  gal_job_done_t done_q;
  gal_gather_req_t gather_q;
  gal_fill_req_t fill_q;
  gal_build_req_t build_q;
  gal_engine_start_t [EngineCount-1:0] start_q;
  gal_dma_req_t wr_req_q;
  gal_dma_wr_beat_t wr_beat_q;
  gal_code_req_t code_req_q;
  gal_dma_req_t rd_req_q;

  always_ff @(posedge clk) begin
    done_held_q     <= !init_q && srch_host_done_valid && !host_srch_done_ready;
    gather_held_q   <= !init_q && srch_dma_gather_req_valid && !dma_srch_gather_req_ready;
    fill_held_q     <= !init_q && srch_rrec_fill_valid && !rrec_srch_fill_ready;
    build_held_q    <= !init_q && srch_cons_build_valid && !cons_srch_build_ready;
    start_held_q    <= init_q ? '0 : srch_tree_start_valid & ~tree_srch_start_ready;
    wr_req_held_q   <= !init_q && srch_dma_wr_req_valid && !dma_srch_wr_req_ready;
    wr_beat_held_q  <= !init_q && srch_dma_wr_beat_valid && !dma_srch_wr_beat_ready;
    code_req_held_q <= !init_q && srch_cons_code_req_valid && !cons_srch_code_req_ready;
    rd_req_held_q   <= !init_q && srch_dma_rd_req_valid && !dma_srch_rd_req_ready;
    done_q          <= srch_host_done;
    gather_q        <= srch_dma_gather_req;
    fill_q          <= srch_rrec_fill;
    build_q         <= srch_cons_build;
    start_q         <= srch_tree_start;
    wr_req_q        <= srch_dma_wr_req;
    wr_beat_q       <= srch_dma_wr_beat;
    code_req_q      <= srch_cons_code_req;
    rd_req_q        <= srch_dma_rd_req;
  end

`ifdef GAL_SRCH_HELD
  always_comb begin
    if (!init_q) begin
      if (done_held_q) assert (srch_host_done_valid && srch_host_done == done_q);
      if (gather_held_q) assert (srch_dma_gather_req_valid && srch_dma_gather_req == gather_q);
      if (fill_held_q) assert (srch_rrec_fill_valid && srch_rrec_fill == fill_q);
      if (build_held_q) assert (srch_cons_build_valid && srch_cons_build == build_q);
      for (int e = 0; e < EngineCount; e++) begin
        if (start_held_q[e]) assert (srch_tree_start_valid[e] && srch_tree_start[e] == start_q[e]);
      end
      if (wr_req_held_q) assert (srch_dma_wr_req_valid && srch_dma_wr_req == wr_req_q);
      if (wr_beat_held_q) assert (srch_dma_wr_beat_valid && srch_dma_wr_beat == wr_beat_q);
      if (code_req_held_q) assert (srch_cons_code_req_valid && srch_cons_code_req == code_req_q);
      if (rd_req_held_q) assert (srch_dma_rd_req_valid && srch_dma_rd_req == rd_req_q);
    end
  end
`endif

  // ownership and ordering
  logic wr_req_new;
  logic done_new;

  assign wr_req_new = srch_dma_wr_req_valid && !wr_req_held_q;
  assign done_new   = srch_host_done_valid && !done_held_q;

  always_comb begin
    if (!init_q) begin
`ifdef GAL_SRCH_BUFFERS
      if (u_dut.job_valid_q == '0) begin
        assert (u_dut.u_front.pair_busy_q == '0 && !u_dut.u_front.code_full_q &&
                !u_dut.u_front.ready_full_q && engine_running_q == '0 && pair_hold_q == '0);
      end
      assert ((u_dut.u_front.pair_busy_q & pair_hold_q) == pair_hold_q);
      if (u_dut.front_store_assign_valid) assert (u_dut.store_front_room);
      if (srch_rrec_fill_valid) assert (!fill_out_q[srch_rrec_fill.buffer]);
      if (srch_cons_build_valid) begin
        assert (!pair_hold_q[srch_cons_build.buffer]);
        assert (!build_out_q[srch_cons_build.buffer]);
      end
      for (int e = 0; e < EngineCount; e++) begin
        if (srch_rrec_fill_valid) begin
          assert (!(engine_running_q[e] &&
                    pair_index(e, engine_start_q[e].buffer) == srch_rrec_fill.buffer));
          assert (!(srch_tree_start_valid[e] &&
                    pair_index(e, srch_tree_start[e].buffer) == srch_rrec_fill.buffer));
        end
        if (start_take[e]) begin
          assert (!pair_hold_q[pair_index(e, srch_tree_start[e].buffer)] ||
                  (verdict_take[e] && crc_srch_verdict[e].buffer == srch_tree_start[e].buffer));
        end
        if (srch_tree_start_valid[e]) begin
          assert (!engine_running_q[e]);
          assert (!fill_out_q[pair_index(e, srch_tree_start[e].buffer)] &&
                  !build_out_q[pair_index(e, srch_tree_start[e].buffer)]);
          assert (fill_tag_q[pair_index(e, srch_tree_start[e].buffer)] == srch_tree_start[e].tag &&
                  build_tag_q[pair_index(e, srch_tree_start[e].buffer)] == srch_tree_start[e].tag);
        end
        if (srch_eng_abort[e]) assert (engine_running_q[e]);
      end

      // helper invariants for the induction step
      for (int p = 0; p < SrchPairs; p++) begin
        int unsigned e;
        logic busy;
        logic filled;
        logic built;
        logic running;
        logic held;
        logic fill_offered;
        logic build_offered;
        logic parked;
        e = p / PairsPerEngine;
        busy = u_dut.u_front.pair_busy_q[p];
        filled = u_dut.u_front.pair_filled_q[p];
        built = u_dut.u_front.pair_built_q[p];
        running = u_dut.u_front.pair_running_q[p];
        held = u_dut.u_front.held_valid_q[e] &&
            (pair_index(e, u_dut.u_front.held_buffer_q[e]) == PairIdxW'(p));
        fill_offered = srch_rrec_fill_valid && (srch_rrec_fill.buffer == PairIdxW'(p));
        build_offered = srch_cons_build_valid && (srch_cons_build.buffer == PairIdxW'(p));
        parked = u_dut.u_front.park_valid_q[e] &&
            (u_dut.u_front.park_build_q[e].buffer == PairIdxW'(p));

        // fill
        if (fill_out_q[p]) begin
          assert (busy && !filled && fill_tag_q[p] == u_dut.u_front.pair_hyp_q[p].tag);
        end
        if (fill_offered) begin
          assert (busy && !filled && srch_rrec_fill.tag == u_dut.u_front.pair_hyp_q[p].tag);
        end
        if (busy && filled) assert (fill_tag_q[p] == u_dut.u_front.pair_hyp_q[p].tag);
        if (busy && !filled) assert (fill_offered != fill_out_q[p]);

        // build
        if (build_out_q[p]) begin
          assert (busy && !built && build_tag_q[p] == u_dut.u_front.pair_hyp_q[p].tag);
        end
        if (build_offered) begin
          assert (busy && !built && !running &&
                  srch_cons_build.ctx.tag == u_dut.u_front.pair_hyp_q[p].tag);
        end
        if (parked) begin
          assert (busy && !built &&
                  u_dut.u_front.park_build_q[e].ctx.tag == u_dut.u_front.pair_hyp_q[p].tag);
        end
        if (busy && built) assert (build_tag_q[p] == u_dut.u_front.pair_hyp_q[p].tag);
        if (busy && !built) assert (32'(build_offered) + 32'(build_out_q[p]) + 32'(parked) == 1);

        // decode
        if (running) assert (busy);
        if (running && !held) assert (filled && built);
        if (u_dut.u_front.pair_ended_q[p]) assert (running && pair_hold_q[p]);
        if (pair_hold_q[p]) assert (running);
        if (pair_hold_q[p] && !u_dut.u_front.pair_ended_q[p]) begin
          assert (engine_running_q[e] && pair_index(e, engine_start_q[e].buffer) == PairIdxW'(p));
        end
        if (busy) assert (u_dut.job_valid_q[u_dut.u_front.pair_hyp_q[p].job]);
      end

      for (int e = 0; e < EngineCount; e++) begin
        logic [PairIdxW-1:0] run_pair;
        logic [PairIdxW-1:0] start_pair;
        logic [PairIdxW-1:0] held_pair;
        logic [PairIdxW-1:0] park_pair;
        run_pair = pair_index(e, u_dut.u_front.run_buffer_q[e]);
        start_pair = pair_index(e, srch_tree_start[e].buffer);
        held_pair = pair_index(e, u_dut.u_front.held_buffer_q[e]);
        park_pair = u_dut.u_front.park_build_q[e].buffer;

        // engine
        assert (engine_running_q[e] == u_dut.u_front.engine_started_q[e]);
        assert (u_dut.u_front.engine_busy_q[e] ==
                (srch_tree_start_valid[e] || u_dut.u_front.engine_started_q[e]));
        if (engine_running_q[e]) begin
          assert (engine_start_q[e].buffer == u_dut.u_front.run_buffer_q[e] &&
                  pair_hold_q[run_pair] && !u_dut.u_front.pair_ended_q[run_pair]);
        end
        if (srch_tree_start_valid[e]) begin
          assert (srch_tree_start[e].buffer == u_dut.u_front.run_buffer_q[e] &&
                  u_dut.u_front.pair_running_q[start_pair] &&
                  !u_dut.u_front.pair_ended_q[start_pair] && !pair_hold_q[start_pair] &&
                  srch_tree_start[e].tag == u_dut.u_front.pair_hyp_q[start_pair].tag);
        end

        // verdicts due
        assert (32'(verdict_count_q[e]) ==
                32'(pair_hold_q[pair_index(e, 1'b0)]) + 32'(pair_hold_q[pair_index(e, 1'b1)]));
        if (verdict_count_q[e] != '0) assert (pair_hold_q[pair_index(e, verdict_due_q[e][0].buffer)]);
        if (verdict_count_q[e] == 2'd2) begin
          assert (verdict_due_q[e][1].buffer != verdict_due_q[e][0].buffer);
        end
        if (engine_running_q[e] && verdict_count_q[e] == 2'd1) begin
          assert (verdict_due_q[e][0].buffer == engine_start_q[e].buffer);
        end
        if (engine_running_q[e] && verdict_count_q[e] == 2'd2) begin
          assert (verdict_due_q[e][1].buffer == engine_start_q[e].buffer);
        end

        // refill held for its verdict, and its parked build
        if (u_dut.u_front.park_valid_q[e]) begin
          assert (32'(park_pair) / PairsPerEngine == e);
          if (!u_dut.u_front.held_valid_q[e]) assert (!u_dut.u_front.pair_running_q[park_pair]);
        end
        if (u_dut.u_front.held_valid_q[e]) begin
          assert (u_dut.job_valid_q[u_dut.u_front.held_hyp_q[e].job]);
          assert (u_dut.u_front.pair_busy_q[held_pair] && u_dut.u_front.pair_running_q[held_pair] &&
                  u_dut.u_front.pair_ended_q[held_pair] && u_dut.u_front.park_valid_q[e] &&
                  park_pair == held_pair);
        end
      end

      // jobs of the hypotheses in flight
      if (u_dut.u_front.code_full_q) assert (u_dut.job_valid_q[u_dut.u_front.code_hyp_q.job]);
      if (u_dut.u_front.ready_full_q) assert (u_dut.job_valid_q[u_dut.u_front.ready_hyp_q.job]);
      // GEN_IDLE is state 0
      if (u_dut.u_front.gen_state_q != '0) begin
        assert (u_dut.job_valid_q[u_dut.job_issue_q] && !u_dut.job_issued_q[u_dut.job_issue_q]);
      end
      assert (u_dut.job_count_q <= SrchJobSlots);
      if (srch_host_job_ready) assert (u_dut.job_count_q < SrchJobSlots);
      assert (u_dut.job_tail_q == u_dut.job_head_q + SrchJobIdxW'(u_dut.job_count_q));
      for (int j = 0; j < SrchJobSlots; j++) begin
        assert (u_dut.job_valid_q[j] ==
                ((SrchJobIdxW'(j) - u_dut.job_head_q) < SrchJobIdxW'(u_dut.job_count_q) ||
                 u_dut.job_count_q == SrchJobSlots));
      end
`endif
`ifdef GAL_SRCH_JOBS
      if (srch_host_done_valid) assert (jobs_out_q != '0);
      assert (jobs_out_q <= CountW'(SrchJobSlots + 1));

      // for the induction step, the open jobs are the table's jobs plus a pending done, and
      // the table is a ring of valid slots from its head
      assert (jobs_out_q == CountW'(u_dut.job_count_q) + CountW'(u_dut.done_valid_q));
      assert (u_dut.job_count_q <= SrchJobSlots);
      if (srch_host_job_ready) assert (u_dut.job_count_q < SrchJobSlots);
      assert (u_dut.job_tail_q == u_dut.job_head_q + SrchJobIdxW'(u_dut.job_count_q));
      for (int j = 0; j < SrchJobSlots; j++) begin
        assert (u_dut.job_valid_q[j] ==
                ((SrchJobIdxW'(j) - u_dut.job_head_q) < SrchJobIdxW'(u_dut.job_count_q) ||
                 u_dut.job_count_q == SrchJobSlots));
      end
`endif
`ifdef GAL_SRCH_WRITES
      if (wr_req_new) assert (!u_dut.job_aborted_q[u_dut.u_hit.job_q]);
      if (done_new) assert (!(wr_rsp_owed_q != '0 && write_job_q == retired_job_q));
`endif
    end
  end

  // reachability of a whole job with a hit record
  always_comb begin
    if (!init_q) cover (done_take && srch_host_done.hit_count == 16'd1);
  end

endmodule
