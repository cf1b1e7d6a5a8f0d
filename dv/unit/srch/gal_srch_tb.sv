module gal_srch_tb;
  import gal_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned PlanKeyW = AxiAddrW + EW + DciAW;

  logic clk;
  logic rst_n;

  logic host_srch_job_valid;
  logic srch_host_job_ready;
  gal_job_t host_srch_job;
  logic srch_host_done_valid;
  logic host_srch_done_ready;
  gal_job_done_t srch_host_done;
  logic [RingCount-1:0] host_srch_abort;
  logic srch_dma_rd_req_valid;
  logic dma_srch_rd_req_ready;
  gal_dma_req_t srch_dma_rd_req;
  logic dma_srch_rd_beat_valid;
  logic srch_dma_rd_beat_ready;
  gal_dma_rd_beat_t dma_srch_rd_beat;
  logic srch_dma_gather_req_valid;
  logic dma_srch_gather_req_ready;
  gal_gather_req_t srch_dma_gather_req;
  logic srch_dma_wr_req_valid;
  logic dma_srch_wr_req_ready;
  gal_dma_req_t srch_dma_wr_req;
  logic srch_dma_wr_beat_valid;
  logic dma_srch_wr_beat_ready;
  gal_dma_wr_beat_t srch_dma_wr_beat;
  logic dma_srch_wr_rsp_valid;
  logic srch_dma_wr_rsp_ready;
  logic dma_srch_wr_rsp_err;
  logic srch_cons_code_req_valid;
  logic cons_srch_code_req_ready;
  gal_code_req_t srch_cons_code_req;
  logic cons_srch_code_rsp_valid;
  logic srch_cons_code_rsp_ready;
  gal_code_rsp_t cons_srch_code_rsp;
  logic srch_cons_build_valid;
  logic cons_srch_build_ready;
  gal_build_req_t srch_cons_build;
  logic cons_srch_built_valid;
  logic srch_cons_built_ready;
  gal_buf_done_t cons_srch_built;
  logic srch_rrec_fill_valid;
  logic rrec_srch_fill_ready;
  gal_fill_req_t srch_rrec_fill;
  logic rrec_srch_filled_valid;
  logic srch_rrec_filled_ready;
  gal_fill_done_t rrec_srch_filled;
  logic [EngineCount-1:0] srch_tree_start_valid;
  logic [EngineCount-1:0] tree_srch_start_ready;
  gal_engine_start_t [EngineCount-1:0] srch_tree_start;
  logic [EngineCount-1:0] srch_eng_abort;
  logic [EngineCount-1:0] tree_srch_end_valid;
  logic [EngineCount-1:0] crc_srch_verdict_valid;
  logic [EngineCount-1:0] srch_crc_verdict_ready;
  gal_verdict_t [EngineCount-1:0] crc_srch_verdict;

  gal_srch u_dut (.*);

  // clock, cycle count and watchdog
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST srch_watchdog FAIL (no progress after %0d cycles)", WatchdogCycles);
      $fatal(1, "watchdog");
    end
  end

  // test plan tables
  typedef struct {
    bit hit;
    int unsigned rnti_index;
    int unsigned abs_metric;
    logic [PayloadW-1:0] payload;
    int unsigned delay;
  } verdict_plan_t;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    logic cce_mode;
    int unsigned llr_count;
    longint unsigned cycle;
  } gather_seen_t;

  typedef struct {
    gal_fill_req_t   fill;
    longint unsigned cycle;
  } fill_seen_t;

  typedef struct {
    gal_build_req_t  build;
    longint unsigned cycle;
  } build_seen_t;

  verdict_plan_t verdict_plan[logic [PlanKeyW-1:0]];
  bit gather_err_plan[logic [AxiAddrW-1:0]];
  bit list_err_plan[logic [AxiAddrW-1:0]];
  bit write_err_plan[logic [AxiAddrW-1:0]];
  bit code_invalid_plan[int unsigned];
  logic [7:0] mem[logic [AxiAddrW-1:0]];

  int unsigned fill_delay_min = 4;
  int unsigned fill_delay_max = 40;
  int unsigned build_delay_min = 4;
  int unsigned build_delay_max = 40;
  int unsigned write_rsp_delay = 3;
  int unsigned ready_percent = 70;
  int unsigned read_beat_percent = 60;

  // observations
  gather_seen_t gathers[$];
  fill_seen_t fills[$];
  build_seen_t builds[$];
  gal_job_done_t dones[$];
  longint unsigned done_cycles[$];
  longint unsigned start_cycles[$];
  logic [PlanKeyW-1:0] start_keys[$];
  longint unsigned verdict_cycles[$];
  logic [HypTagW-1:0] verdict_tags[$];
  longint unsigned start_cycle_of[logic [HypTagW-1:0]];
  longint unsigned end_cycle_of[logic [HypTagW-1:0]];
  longint unsigned verdict_cycle_of[logic [HypTagW-1:0]];
  int unsigned engine_starts[EngineCount];
  logic [AxiAddrW-1:0] write_addrs[$];
  longint unsigned write_cycles[$];
  int unsigned abort_seen_count;
  int unsigned failures;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // stand-in gal_cons code parameters, N made up but the mode true to E and N
  function automatic gal_code_rsp_t code_of(logic [DciAW-1:0] a, logic [EW-1:0] e);
    gal_code_rsp_t rsp;
    rsp.n_log2 = LogNW'(5 + ((int'(a) + int'(e)) % 5));
    if (int'(e) >= (1 << rsp.n_log2)) begin
      rsp.mode = RM_REPETITION;
    end else begin
      rsp.mode = ((int'(a) ^ int'(e)) % 2 == 0) ? RM_PUNCTURING : RM_SHORTENING;
    end
    rsp.valid_code = !code_invalid_plan.exists(int'(a));
    return rsp;
  endfunction

  logic [DciAW+EW-1:0] code_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_srch_code_req_ready <= 1'b0;
      cons_srch_code_rsp_valid <= 1'b0;
      cons_srch_code_rsp <= '0;
    end else begin
      cons_srch_code_req_ready <= chance(ready_percent);
      if (srch_cons_code_req_valid && cons_srch_code_req_ready) begin
        code_queue.push_back({srch_cons_code_req.a, srch_cons_code_req.e});
      end
      if (cons_srch_code_rsp_valid && srch_cons_code_rsp_ready) begin
        cons_srch_code_rsp_valid <= 1'b0;
      end else if (!cons_srch_code_rsp_valid && code_queue.size() > 0 && chance(50)) begin
        logic [DciAW+EW-1:0] request;
        request = code_queue.pop_front();
        cons_srch_code_rsp_valid <= 1'b1;
        cons_srch_code_rsp <= code_of(request[DciAW+EW-1:EW], request[EW-1:0]);
      end
    end
  end

  // stand-in gather: records each request for the fill that consumes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_srch_gather_req_ready <= 1'b0;
    end else begin
      dma_srch_gather_req_ready <= chance(ready_percent);
      if (srch_dma_gather_req_valid && dma_srch_gather_req_ready) begin
        gathers.push_back('{srch_dma_gather_req.addr, srch_dma_gather_req.cce_mode,
                          int'(srch_dma_gather_req.llr_count), cycle});
      end
    end
  end

  // stand-in gal_rrec: fills finish in order, after their gather and a delay
  int unsigned fill_done_count;
  int unsigned fill_wait;
  bit fill_timing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrec_srch_fill_ready <= 1'b0;
      rrec_srch_filled_valid <= 1'b0;
      rrec_srch_filled <= '0;
      fill_done_count <= 0;
      fill_timing <= 1'b0;
    end else begin
      rrec_srch_fill_ready <= chance(ready_percent);
      if (srch_rrec_fill_valid && rrec_srch_fill_ready) begin
        fills.push_back('{srch_rrec_fill, cycle});
      end
      if (rrec_srch_filled_valid && srch_rrec_filled_ready) begin
        rrec_srch_filled_valid <= 1'b0;
        fill_done_count <= fill_done_count + 1;
        fill_timing <= 1'b0;
      end else if (!rrec_srch_filled_valid && fills.size() > fill_done_count &&
                   gathers.size() > fill_done_count) begin
        if (!fill_timing) begin
          fill_timing <= 1'b1;
          fill_wait   <= $urandom_range(fill_delay_max, fill_delay_min);
        end else if (fill_wait != 0) begin
          fill_wait <= fill_wait - 1;
        end else begin
          rrec_srch_filled_valid <= 1'b1;
          rrec_srch_filled.buffer <= fills[fill_done_count].fill.buffer;
          rrec_srch_filled.tag <= fills[fill_done_count].fill.tag;
          rrec_srch_filled.err <= gather_err_plan.exists(gathers[fill_done_count].addr);
        end
      end
    end
  end

  // stand-in gal_cons schedule build
  int unsigned build_done_count;
  int unsigned build_wait;
  bit build_timing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_srch_build_ready <= 1'b0;
      cons_srch_built_valid <= 1'b0;
      cons_srch_built <= '0;
      build_done_count <= 0;
      build_timing <= 1'b0;
    end else begin
      cons_srch_build_ready <= chance(ready_percent);
      if (srch_cons_build_valid && cons_srch_build_ready) begin
        builds.push_back('{srch_cons_build, cycle});
      end
      if (cons_srch_built_valid && srch_cons_built_ready) begin
        cons_srch_built_valid <= 1'b0;
        build_done_count <= build_done_count + 1;
        build_timing <= 1'b0;
      end else if (!cons_srch_built_valid && builds.size() > build_done_count) begin
        if (!build_timing) begin
          build_timing <= 1'b1;
          build_wait   <= $urandom_range(build_delay_max, build_delay_min);
        end else if (build_wait != 0) begin
          build_wait <= build_wait - 1;
        end else begin
          cons_srch_built_valid <= 1'b1;
          cons_srch_built.buffer <= builds[build_done_count].build.buffer;
          cons_srch_built.tag <= builds[build_done_count].build.ctx.tag;
        end
      end
    end
  end

  // stand-in list engines: the plan is found from the gather and build of the started pair
  function automatic logic [PlanKeyW-1:0] key_of_pair(logic [PairIdxW-1:0] pair,
                                                      logic [HypTagW-1:0] tag);
    logic [AxiAddrW-1:0] addr;
    logic [EW-1:0] llr_count;
    logic [DciAW-1:0] a;
    addr = 'x;
    llr_count = 'x;
    a = 'x;
    for (int i = fills.size() - 1; i >= 0; i--) begin
      if (fills[i].fill.buffer == pair && fills[i].fill.tag == tag) begin
        addr = gathers[i].addr;
        llr_count = EW'(gathers[i].llr_count);
        break;
      end
    end
    for (int i = builds.size() - 1; i >= 0; i--) begin
      if (builds[i].build.buffer == pair && builds[i].build.ctx.tag == tag) begin
        a = builds[i].build.ctx.a;
        break;
      end
    end
    return {addr, llr_count, a};
  endfunction

  // each engine sends its end event and takes the next start while the verdict of the decode
  // it ended waits behind it, as gal_crc does
  typedef struct {
    gal_verdict_t verdict;
    int unsigned  delay;
  } verdict_wait_t;

  longint unsigned end_cycles[$];
  int unsigned verdict_lag_min = 1;
  int unsigned verdict_lag_max = 12;
  int unsigned decode_jitter_max = 0;

  // a gated engine sends only as many verdicts as it has credits
  bit verdict_gate[EngineCount];
  int unsigned verdict_credit[EngineCount];
  int unsigned engine_ends[EngineCount];

  for (genvar e = 0; e < EngineCount; e++) begin : g_engine_model
    bit engine_busy;
    int unsigned engine_wait;
    bit engine_aborted;
    gal_engine_start_t engine_job;
    verdict_plan_t engine_plan;
    verdict_wait_t verdict_queue[$];

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tree_srch_start_ready[e] <= 1'b0;
        tree_srch_end_valid[e] <= 1'b0;
        crc_srch_verdict_valid[e] <= 1'b0;
        crc_srch_verdict[e] <= '0;
        engine_busy <= 1'b0;
        engine_aborted <= 1'b0;
        verdict_queue.delete();
      end else begin
        tree_srch_start_ready[e] <= !engine_busy && !tree_srch_end_valid[e] &&
            chance(ready_percent);
        tree_srch_end_valid[e] <= 1'b0;
        if (srch_tree_start_valid[e] && tree_srch_start_ready[e]) begin
          logic [PlanKeyW-1:0] key;
          int unsigned jitter;
          key = key_of_pair(PairIdxW'(PairsPerEngine * e + int'(srch_tree_start[e].buffer)),
                            srch_tree_start[e].tag);
          jitter = $urandom_range(decode_jitter_max);
          engine_busy <= 1'b1;
          engine_job <= srch_tree_start[e];
          engine_aborted <= 1'b0;
          tree_srch_start_ready[e] <= 1'b0;
          start_cycles.push_back(cycle);
          start_keys.push_back(key);
          start_cycle_of[srch_tree_start[e].tag] = cycle;
          engine_starts[e]++;
          if (verdict_plan.exists(key)) begin
            engine_plan <= verdict_plan[key];
            engine_wait <= verdict_plan[key].delay + jitter;
          end else begin
            $display("ERROR: engine %0d started on %h with no plan", e, key);
            failures++;
            engine_plan <= '{0, 0, 0, '0, 10};
            engine_wait <= 10;
          end
        end else if (engine_busy) begin
          if (srch_eng_abort[e] && !engine_aborted) begin
            engine_aborted <= 1'b1;
            abort_seen_count++;
            if (engine_wait > 3) begin
              engine_wait <= 3;
            end
          end else if (engine_wait != 0) begin
            engine_wait <= engine_wait - 1;
          end else begin
            verdict_wait_t pending;
            pending.verdict = '0;
            pending.verdict.buffer = engine_job.buffer;
            pending.verdict.tag = engine_job.tag;
            pending.verdict.hit = engine_plan.hit;
            pending.verdict.aborted = engine_aborted || srch_eng_abort[e];
            pending.verdict.rnti_index = RntiIdxW'(engine_plan.rnti_index);
            pending.verdict.abs_metric = AbsPmW'(engine_plan.abs_metric);
            pending.verdict.payload = engine_plan.payload;
            pending.delay = verdict_lag_min + $urandom_range(verdict_lag_max);
            verdict_queue.push_back(pending);
            engine_busy <= 1'b0;
            tree_srch_end_valid[e] <= 1'b1;
            tree_srch_start_ready[e] <= 1'b0;
            engine_ends[e]++;
            end_cycles.push_back(cycle);
            end_cycle_of[engine_job.tag] = cycle;
          end
        end

        if (crc_srch_verdict_valid[e] && srch_crc_verdict_ready[e]) begin
          crc_srch_verdict_valid[e] <= 1'b0;
          verdict_cycles.push_back(cycle);
          verdict_tags.push_back(crc_srch_verdict[e].tag);
          verdict_cycle_of[crc_srch_verdict[e].tag] = cycle;
          void'(verdict_queue.pop_front());
        end else if (!crc_srch_verdict_valid[e] && verdict_queue.size() > 0) begin
          if (verdict_queue[0].delay != 0) begin
            verdict_queue[0].delay--;
          end else if (!verdict_gate[e] || verdict_credit[e] != 0) begin
            if (verdict_gate[e]) verdict_credit[e]--;
            crc_srch_verdict_valid[e] <= 1'b1;
            crc_srch_verdict[e] <= verdict_queue[0].verdict;
          end
        end
      end
    end
  end

  // refills ahead of a verdict
  typedef struct {
    bit                 active;
    bit                 verdict_seen;
    logic [HypTagW-1:0] old_tag;
    logic [HypTagW-1:0] new_tag;
    longint unsigned    end_cycle;
  } refill_t;

  refill_t refill_of[PairCount];
  bit pair_due[PairCount];
  bit pair_ended[PairCount];
  bit pair_awaits_start[PairCount];
  bit pass_check_due[PairCount];
  longint unsigned pair_end_cycle[PairCount];
  logic [HypTagW-1:0] pair_run_tag[PairCount];
  int unsigned engine_run_pair[EngineCount];
  int unsigned monitor_fills;
  int unsigned monitor_gathers;
  longint unsigned monitor_gather_cycle[int unsigned];
  int unsigned refill_fill_pair[int unsigned];
  gal_srch_hyp_t assigned_hyp[logic [HypTagW-1:0]];
  gal_verdict_t refill_commit_due[logic [HypTagW-1:0]];
  int unsigned refill_count = 0;
  int unsigned refill_same_cycle_count = 0;
  int unsigned refill_started_count = 0;
  int unsigned refill_commit_count = 0;
  bit refill_strict = 0;

  function automatic void refill_error(string what);
    $display("ERROR at cycle %0d: refill: %s", cycle, what);
    failures++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < PairCount; p++) begin
        refill_of[p]         = '{0, 0, '0, '0, 0};
        pair_due[p]          = 0;
        pair_ended[p]        = 0;
        pair_awaits_start[p] = 0;
        pass_check_due[p]    = 0;
      end
      monitor_fills   = 0;
      monitor_gathers = 0;
      monitor_gather_cycle.delete();
      refill_fill_pair.delete();
      refill_commit_due.delete();
    end else begin
      // pair passed on, not released
      for (int p = 0; p < PairCount; p++) begin
        if (pass_check_due[p]) begin
          pass_check_due[p] = 0;
          if (!u_dut.u_front.pair_busy_q[p] ||
              u_dut.u_front.pair_hyp_q[p].tag != refill_of[p].new_tag) begin
            refill_error($sformatf("pair %0d released at the verdict of %0d instead of passing to %0d",
                                   p, refill_of[p].old_tag, refill_of[p].new_tag));
          end
        end
      end

      // fill after the end event, build after the verdict
      if (srch_cons_build_valid && pair_due[srch_cons_build.buffer]) begin
        refill_error($sformatf("build of %0d offered to pair %0d before the verdict of %0d",
                               srch_cons_build.ctx.tag, srch_cons_build.buffer,
                               pair_run_tag[srch_cons_build.buffer]));
      end
      if (srch_rrec_fill_valid && pair_due[srch_rrec_fill.buffer] &&
          !pair_ended[srch_rrec_fill.buffer]) begin
        refill_error($sformatf("fill of %0d offered to pair %0d before the end event of %0d",
                               srch_rrec_fill.tag, srch_rrec_fill.buffer,
                               pair_run_tag[srch_rrec_fill.buffer]));
      end

      if (srch_dma_gather_req_valid && dma_srch_gather_req_ready) begin
        monitor_gather_cycle[monitor_gathers] = cycle;
        if (refill_fill_pair.exists(monitor_gathers) &&
            cycle <= refill_of[refill_fill_pair[monitor_gathers]].end_cycle) begin
          refill_error($sformatf("gather %0d taken before the end event of its pair",
                                 monitor_gathers));
        end
        monitor_gathers++;
      end

      if (srch_rrec_fill_valid && rrec_srch_fill_ready) begin
        int unsigned p;
        bit verdict_now;
        p = int'(srch_rrec_fill.buffer);
        verdict_now = crc_srch_verdict_valid[p/PairsPerEngine] &&
            srch_crc_verdict_ready[p/PairsPerEngine] &&
            (int'(crc_srch_verdict[p/PairsPerEngine].buffer) == p % PairsPerEngine);
        if (refill_strict && pair_awaits_start[p]) begin
          refill_error($sformatf("pair %0d filled with %0d before its refilled hypothesis %0d started",
                                 p, srch_rrec_fill.tag, refill_of[p].new_tag));
        end
        if (pair_due[p] && verdict_now) begin
          refill_same_cycle_count++;
        end else if (pair_due[p]) begin
          refill_count++;
          refill_of[p] = '{1, 0, pair_run_tag[p], srch_rrec_fill.tag, pair_end_cycle[p]};
          refill_fill_pair[monitor_fills] = p;
          if (!pair_ended[p]) begin
            refill_error($sformatf("fill of %0d taken into pair %0d before the end event of %0d",
                                   srch_rrec_fill.tag, p, pair_run_tag[p]));
          end
          if (monitor_gather_cycle.exists(monitor_fills) &&
              (!pair_ended[p] || monitor_gather_cycle[monitor_fills] <= pair_end_cycle[p])) begin
            refill_error($sformatf("gather of %0d taken before the end event of %0d on pair %0d",
                                   srch_rrec_fill.tag, pair_run_tag[p], p));
          end
        end
        monitor_fills++;
      end

      if (u_dut.front_store_assign_valid) begin
        assigned_hyp[u_dut.front_store_assign_hyp.tag] = u_dut.front_store_assign_hyp;
        refill_commit_due.delete(u_dut.front_store_assign_hyp.tag);
      end

      // commit of the ended decode
      if (u_dut.store_hit_valid && u_dut.hit_store_ready &&
          refill_commit_due.exists(u_dut.store_hit_hyp.tag)) begin
        gal_verdict_t v;
        v = refill_commit_due[u_dut.store_hit_hyp.tag];
        refill_commit_count++;
        if (u_dut.store_hit_hyp != assigned_hyp[u_dut.store_hit_hyp.tag] ||
            u_dut.store_hit_verdict.hit != v.hit ||
            u_dut.store_hit_verdict.rnti_index != v.rnti_index ||
            u_dut.store_hit_verdict.abs_metric != v.abs_metric ||
            u_dut.store_hit_verdict.payload != v.payload) begin
          refill_error($sformatf("number %0d committed with another hypothesis or verdict",
                                 u_dut.store_hit_hyp.tag));
        end
        refill_commit_due.delete(u_dut.store_hit_hyp.tag);
      end

      for (int e = 0; e < EngineCount; e++) begin
        if (crc_srch_verdict_valid[e] && srch_crc_verdict_ready[e]) begin
          int unsigned p;
          p = PairsPerEngine * e + int'(crc_srch_verdict[e].buffer);
          if (refill_of[p].active && !refill_of[p].verdict_seen) begin
            refill_of[p].verdict_seen = 1;
            pass_check_due[p] = 1;
            pair_awaits_start[p] = 1;
            if (!u_dut.front_store_verdict_valid[e] ||
                u_dut.front_store_verdict_tag[e] != refill_of[p].old_tag ||
                u_dut.front_store_verdict_dropped[e] ||
                u_dut.front_store_verdict[e].hit != crc_srch_verdict[e].hit ||
                u_dut.front_store_verdict[e].aborted != crc_srch_verdict[e].aborted ||
                u_dut.front_store_verdict[e].abs_metric != crc_srch_verdict[e].abs_metric ||
                u_dut.front_store_verdict[e].payload != crc_srch_verdict[e].payload) begin
              refill_error($sformatf("verdict of %0d on pair %0d not stored as number %0d",
                                     crc_srch_verdict[e].tag, p, refill_of[p].old_tag));
            end
            refill_commit_due[refill_of[p].old_tag] = crc_srch_verdict[e];
          end
          pair_due[p] = 0;
        end
        if (tree_srch_end_valid[e]) begin
          pair_ended[engine_run_pair[e]] = 1;
          pair_end_cycle[engine_run_pair[e]] = cycle;
        end
        if (srch_tree_start_valid[e] && tree_srch_start_ready[e]) begin
          int unsigned p;
          p = PairsPerEngine * e + int'(srch_tree_start[e].buffer);
          if (pair_awaits_start[p]) begin
            if (srch_tree_start[e].tag == refill_of[p].new_tag) begin
              refill_started_count++;
            end else if (refill_strict) begin
              refill_error($sformatf("pair %0d started with %0d, refilled with %0d", p,
                                     srch_tree_start[e].tag, refill_of[p].new_tag));
            end
            pair_awaits_start[p] = 0;
            refill_of[p].active  = 0;
          end
          pair_due[p] = 1;
          pair_ended[p] = 0;
          pair_run_tag[p] = srch_tree_start[e].tag;
          engine_run_pair[e] = p;
        end
      end
    end
  end

  // stand-in candidate-list read client
  gal_dma_req_t read_req;
  int unsigned read_beat;
  bit read_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_srch_rd_req_ready <= 1'b0;
      dma_srch_rd_beat_valid <= 1'b0;
      dma_srch_rd_beat <= '0;
      read_active <= 1'b0;
    end else begin
      dma_srch_rd_req_ready <= !read_active && chance(ready_percent);
      if (srch_dma_rd_req_valid && dma_srch_rd_req_ready) begin
        read_active <= 1'b1;
        read_req <= srch_dma_rd_req;
        read_beat <= 0;
        dma_srch_rd_req_ready <= 1'b0;
      end
      if (dma_srch_rd_beat_valid && srch_dma_rd_beat_ready) begin
        dma_srch_rd_beat_valid <= 1'b0;
        if (dma_srch_rd_beat.last) begin
          read_active <= 1'b0;
        end
      end else if (read_active && !dma_srch_rd_beat_valid && chance(read_beat_percent)) begin
        logic [AxiAddrW-1:0] addr;
        addr = read_req.addr + AxiAddrW'(16 * read_beat);
        for (int i = 0; i < AxiBeatBytes; i++) begin
          dma_srch_rd_beat.data[8*i+:8] <= mem.exists(addr + AxiAddrW'(i)) ?
              mem[addr+AxiAddrW'(i)] : 8'h00;
        end
        dma_srch_rd_beat.err <= list_err_plan.exists(read_req.addr);
        dma_srch_rd_beat.last <= (read_beat + 1 == int'(read_req.beats));
        dma_srch_rd_beat_valid <= 1'b1;
        read_beat <= read_beat + 1;
      end
    end
  end

  // stand-in write client
  gal_dma_req_t write_req;
  int unsigned write_beat;
  bit write_active;
  bit write_data_done;
  int unsigned write_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_srch_wr_req_ready <= 1'b0;
      dma_srch_wr_beat_ready <= 1'b0;
      dma_srch_wr_rsp_valid <= 1'b0;
      dma_srch_wr_rsp_err <= 1'b0;
      write_active <= 1'b0;
      write_data_done <= 1'b0;
    end else begin
      dma_srch_wr_req_ready  <= !write_active && chance(ready_percent);
      dma_srch_wr_beat_ready <= write_active && !write_data_done && chance(ready_percent);
      if (srch_dma_wr_req_valid && dma_srch_wr_req_ready) begin
        write_active <= 1'b1;
        write_data_done <= 1'b0;
        write_req <= srch_dma_wr_req;
        write_beat <= 0;
        write_wait <= write_rsp_delay;
        dma_srch_wr_req_ready <= 1'b0;
        write_addrs.push_back(srch_dma_wr_req.addr);
        write_cycles.push_back(cycle);
      end
      if (srch_dma_wr_beat_valid && dma_srch_wr_beat_ready) begin
        for (int i = 0; i < AxiBeatBytes; i++) begin
          mem[write_req.addr+AxiAddrW'(16*write_beat+i)] = srch_dma_wr_beat.data[8*i+:8];
        end
        if (srch_dma_wr_beat.strb != '1) begin
          $display("ERROR: partial write strobe %h", srch_dma_wr_beat.strb);
          failures++;
        end
        write_beat <= write_beat + 1;
        if (srch_dma_wr_beat.last) begin
          write_data_done <= 1'b1;
          dma_srch_wr_beat_ready <= 1'b0;
          if (write_beat + 1 != int'(write_req.beats)) begin
            $display("ERROR: write of %0d beats ended after %0d", write_req.beats, write_beat + 1);
            failures++;
          end
        end
      end
      if (dma_srch_wr_rsp_valid && srch_dma_wr_rsp_ready) begin
        dma_srch_wr_rsp_valid <= 1'b0;
        write_active <= 1'b0;
        write_data_done <= 1'b0;
      end else if (write_data_done && !dma_srch_wr_rsp_valid) begin
        if (write_wait != 0) begin
          write_wait <= write_wait - 1;
        end else begin
          dma_srch_wr_rsp_valid <= 1'b1;
          dma_srch_wr_rsp_err   <= write_err_plan.exists(write_req.addr);
        end
      end
    end
  end

  // host side: dones
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_srch_done_ready <= 1'b0;
    end else begin
      host_srch_done_ready <= chance(ready_percent);
      if (srch_host_done_valid && host_srch_done_ready) begin
        dones.push_back(srch_host_done);
        done_cycles.push_back(cycle);
      end
    end
  end

  `include "gal_srch_tb_tests.svh"

endmodule
