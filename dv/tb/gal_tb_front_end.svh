  // front end of one hypothesis on an idle engine, from its first llr read to the decode's
  // start request, at every level of the benchmark with ideal and with random memory
  localparam int unsigned FrontEndCycles = 600;

  // gather taken to loaded, per hypothesis of a search, at most the gather's beats plus this
  localparam int unsigned FrontEndBeatSlack = 40;

  // Per hypothesis: the first cycle of its fill and build requests, its build taken, and its
  // filled and built handshakes, at the ports of gal_rrec and gal_cons. Gather requests carry no
  // tag, so the k-th gather request, its handshake with gal_dma and the k-th llr stream (up to
  // its last beat) belong to the k-th fill request since reset.
  typedef struct {
    int tag;
    int pair;
    int e;
    int fill_index;
    longint unsigned fill_cycle;
    longint unsigned build_cycle;
    longint unsigned build_taken_cycle;
    longint unsigned filled_cycle;
    longint unsigned built_cycle;
    bit rule_reuse;
  } front_hyp_t;

  typedef struct packed {
    logic [LogNW-1:0] n_log2;
    gal_rm_mode_e mode;
    logic [DciKW-1:0] k;
    logic [EW-1:0] e;
  } front_code_t;

  front_hyp_t front_hyps[$];
  int front_open[int];
  longint unsigned front_gather_cycle[$];
  longint unsigned front_gather_taken[$];
  int front_gather_beats[$];
  int front_beats;
  int front_fills;
  bit front_gather_held;
  bit front_code_valid[PairCount];
  front_code_t front_code[PairCount];

  function automatic int front_entry(int tag);
    front_hyp_t entry;
    if (front_open.exists(tag)) return front_open[tag];
    entry = '{default: 0};
    entry.tag = tag;
    entry.pair = -1;
    entry.fill_index = -1;
    front_hyps.push_back(entry);
    front_open[tag] = front_hyps.size() - 1;
    return front_hyps.size() - 1;
  endfunction

  function automatic void front_close(int h);
    if (front_hyps[h].filled_cycle != 0 && front_hyps[h].built_cycle != 0) begin
      front_open.delete(front_hyps[h].tag);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      front_hyps.delete();
      front_open.delete();
      front_gather_cycle.delete();
      front_gather_taken.delete();
      front_gather_beats.delete();
      front_beats = 0;
      front_fills = 0;
      front_gather_held = 1'b0;
      for (int p = 0; p < PairCount; p++) front_code_valid[p] = 1'b0;
    end else begin
      if (u_dut.srch_dma_gather_req_valid && !front_gather_held) begin
        front_gather_cycle.push_back(cycle);
      end
      if (u_dut.srch_dma_gather_req_valid && u_dut.dma_srch_gather_req_ready) begin
        front_gather_taken.push_back(cycle);
      end
      front_gather_held = u_dut.srch_dma_gather_req_valid && !u_dut.dma_srch_gather_req_ready;
      if (u_dut.dma_rrec_llr_valid && u_dut.rrec_dma_llr_ready) begin
        front_beats++;
        if (u_dut.dma_rrec_llr.last) begin
          front_gather_beats.push_back(front_beats);
          front_beats = 0;
        end
      end

      if (u_dut.srch_rrec_fill_valid) begin
        int h;
        h = front_entry(int'(u_dut.srch_rrec_fill.tag));
        if (front_hyps[h].fill_cycle == 0) begin
          front_hyps[h].fill_cycle = cycle;
          front_hyps[h].pair = int'(u_dut.srch_rrec_fill.buffer);
          front_hyps[h].e = int'(u_dut.srch_rrec_fill.e);
          front_hyps[h].fill_index = front_fills++;
        end
      end

      // a build is a reuse by the rule when its pair last took a build of the same code
      if (u_dut.srch_cons_build_valid) begin
        int h;
        h = front_entry(int'(u_dut.srch_cons_build.ctx.tag));
        if (front_hyps[h].build_cycle == 0) front_hyps[h].build_cycle = cycle;
        if (u_dut.cons_srch_build_ready && front_hyps[h].build_taken_cycle == 0) begin
          int pair;
          front_code_t code;
          pair = int'(u_dut.srch_cons_build.buffer);
          code.n_log2 = u_dut.srch_cons_build.ctx.n_log2;
          code.mode = u_dut.srch_cons_build.ctx.mode;
          code.k = u_dut.srch_cons_build.ctx.k;
          code.e = u_dut.srch_cons_build.ctx.e;
          front_hyps[h].build_taken_cycle = cycle;
          front_hyps[h].rule_reuse = front_code_valid[pair] && front_code[pair] == code;
          front_code_valid[pair] = 1'b1;
          front_code[pair] = code;
        end
      end

      if (u_dut.rrec_srch_filled_valid && u_dut.srch_rrec_filled_ready) begin
        int h;
        h = front_entry(int'(u_dut.rrec_srch_filled.tag));
        front_hyps[h].filled_cycle = cycle;
        front_close(h);
      end
      if (u_dut.cons_srch_built_valid && u_dut.srch_cons_built_ready) begin
        int h;
        h = front_entry(int'(u_dut.cons_srch_built.tag));
        front_hyps[h].built_cycle = cycle;
        front_close(h);
      end
    end
  end

  function automatic longint unsigned cycle_max(longint unsigned a, longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  // the earliest nonzero of the gather, fill and build requests
  function automatic longint unsigned front_assign_cycle(front_hyp_t hyp, longint unsigned gather);
    longint unsigned first = gather;
    if (hyp.fill_cycle != 0 && (first == 0 || hyp.fill_cycle < first)) first = hyp.fill_cycle;
    if (hyp.build_cycle != 0 && (first == 0 || hyp.build_cycle < first)) first = hyp.build_cycle;
    return first;
  endfunction

  typedef struct {
    int hyps;
    real span_sum;
    longint unsigned span_max;
    real wait_sum;
    longint unsigned wait_max;
    real assigned_sum;
    real beats_sum;
    real filled_sum;
    real built_sum;
    int over;
  } front_level_t;

  // gather taken to loaded of the hypotheses recorded from entry first on, per aggregation
  // level, with the wait from assignment to the gather taken beside it
  function automatic void front_report(string who, int first, bit check);
    int levels[3] = '{4, 8, 16};
    front_level_t sum[int];
    int measured = 0;
    for (int h = first; h < front_hyps.size(); h++) begin
      front_hyp_t hyp = front_hyps[h];
      int k = hyp.fill_index;
      int level = hyp.e / CceLlrs;
      longint unsigned assigned;
      longint unsigned taken;
      longint unsigned loaded;
      longint unsigned span;
      int beats;
      if (k < 0 || k >= front_gather_cycle.size() || k >= front_gather_beats.size() ||
          k >= front_gather_taken.size() || hyp.filled_cycle == 0 || hyp.built_cycle == 0) begin
        fail($sformatf("%s: tag %0d has no gather, fill or build to measure (fill %0d of %0d gathers, %0d streams, filled %0d, built %0d)",
                       who, hyp.tag, k, front_gather_cycle.size(), front_gather_beats.size(),
                       hyp.filled_cycle, hyp.built_cycle));
        continue;
      end
      assigned = front_assign_cycle(hyp, front_gather_cycle[k]);
      taken = front_gather_taken[k];
      loaded = cycle_max(hyp.filled_cycle, hyp.built_cycle);
      span = (loaded > taken) ? loaded - taken : 0;
      beats = front_gather_beats[k];
      if (!sum.exists(level)) sum[level] = '{default: 0};
      sum[level].hyps++;
      sum[level].span_sum += real'(span);
      if (span > sum[level].span_max) sum[level].span_max = span;
      sum[level].wait_sum += real'(taken - assigned);
      if (taken - assigned > sum[level].wait_max) sum[level].wait_max = taken - assigned;
      sum[level].assigned_sum += real'(loaded - assigned);
      sum[level].beats_sum += real'(beats);
      sum[level].filled_sum += real'(hyp.filled_cycle) - real'(taken);
      sum[level].built_sum += real'(hyp.built_cycle) - real'(taken);
      measured++;
      if (span > longint'(beats + FrontEndBeatSlack)) begin
        sum[level].over++;
        note($sformatf("%s: tag %0d at al %0d (pair %0d) loaded %0d cycles after its gather was taken, budget %0d (%0d beats), filled after %0d, built after %0d, gather taken %0d cycles after assignment",
                       who, hyp.tag, level, hyp.pair, span, beats + FrontEndBeatSlack, beats,
                       longint'(hyp.filled_cycle) - longint'(taken),
                       longint'(hyp.built_cycle) - longint'(taken), taken - assigned));
      end
    end
    expect_true($sformatf("%s: hypotheses measured", who), measured != 0);
    foreach (levels[i]) begin
      front_level_t level;
      if (!sum.exists(levels[i])) begin
        fail($sformatf("%s: no hypothesis at al %0d", who, levels[i]));
        continue;
      end
      level = sum[levels[i]];
      note($sformatf("front end al %0d, %s: gather taken to loaded mean %0.1f, max %0d cycles over %0d hypotheses, mean %0.1f beats, filled after %0.1f and built after %0.1f on average, %0d over the beats plus %0d",
                     levels[i], who, level.span_sum / real'(level.hyps), level.span_max,
                     level.hyps, level.beats_sum / real'(level.hyps),
                     level.filled_sum / real'(level.hyps), level.built_sum / real'(level.hyps),
                     level.over, FrontEndBeatSlack));
      note($sformatf("front end al %0d, %s: assignment to gather taken mean %0.1f, max %0d cycles, assignment to loaded mean %0.1f",
                     levels[i], who, level.wait_sum / real'(level.hyps), level.wait_max,
                     level.assigned_sum / real'(level.hyps)));
      if (check) begin
        expect_equal($sformatf("%s: hypotheses at al %0d loaded later than the gather's beats plus %0d cycles after the gather was taken",
                               who, levels[i], FrontEndBeatSlack), level.over, 0);
      end
    end
  endfunction

  task automatic test_front_end_time();
    longint unsigned worst = 0;
    longint unsigned bench_cycles;
    int first;
    engine_start(1'b0, 3);
    void'(load_decode_cases("search_bench.txt"));
    for (int round = 0; round < 2 * dec_cases.size(); round++) begin
      dec_case_t item = dec_cases[round % dec_cases.size()];
      string bus_name = (round < dec_cases.size()) ? "ideal" : "random";
      job_t job;
      byte llr[EMax];
      longint unsigned submit_cycle;
      longint unsigned first_read = 0;
      longint unsigned start_cycle = 0;
      if (round == dec_cases.size()) bus_random();
      demap(item.code, item.e, LlrAwgn, 0.7, 10.0, llr);
      submit_cycle = cycle;
      submit_decode_llr(0, item, 3, llr, llr_buffer(llr, item.e, 1'b0), STATUS_OK, ExpectAny,
                        job);
      while (start_cycle == 0 && cycle - submit_cycle < 20000) begin
        @(negedge clk);
        if (probe_start_valid != '0) start_cycle = cycle;
      end
      host_drain(100_000);

      foreach (read_log[i]) begin
        if (read_log[i].lo <= job.src_lo + addr_t'(item.e - 1) && read_log[i].hi >= job.src_lo &&
            (first_read == 0 || read_log[i].cycle < first_read)) begin
          first_read = read_log[i].cycle;
        end
      end
      expect_true($sformatf("e=%0d, %s memory: llr read and start request seen", item.e, bus_name),
                  first_read != 0 && start_cycle > first_read);
      if (first_read == 0 || start_cycle <= first_read) continue;
      note($sformatf("e=%0d, %s memory: %0d cycles from the first llr read to the start request",
                     item.e, bus_name, start_cycle - first_read));
      expect_true($sformatf("e=%0d, %s memory: front end of %0d cycles within %0d", item.e,
                            bus_name, start_cycle - first_read, FrontEndCycles),
                  start_cycle - first_read <= FrontEndCycles);
      if (start_cycle - first_read > worst) worst = start_cycle - first_read;
    end
    note($sformatf("front end at most %0d cycles", worst));

    // every hypothesis of the search benchmark at threshold 0. The budget counts one beat a
    // cycle, which only the ideal memory gives, so the random memory run is reported unchecked
    srch_load("search_bench.txt");
    bus_ideal();
    first = front_hyps.size();
    bench_run("read and write latency 1, no backpressure", 0, bench_cycles);
    front_report("ideal memory", first, 1'b1);
    bus_random();
    first = front_hyps.size();
    bench_run($sformatf("read latency %0d-%0d, write latency %0d-%0d, ready %0d-%0d%%, reordered",
                        bus_cfg.read_latency_min, bus_cfg.read_latency_max,
                        bus_cfg.write_latency_min, bus_cfg.write_latency_max,
                        bus_cfg.ar_ready_pct, bus_cfg.r_valid_pct), 0, bench_cycles);
    front_report("random memory", first, 1'b0);
    expect_true($sformatf("%0d gather requests, %0d taken and %0d llr streams for %0d fill requests since reset",
                          front_gather_cycle.size(), front_gather_taken.size(),
                          front_gather_beats.size(), front_fills),
                front_gather_cycle.size() == front_fills && front_gather_taken.size() == front_fills &&
                front_gather_beats.size() == front_fills);
    expect_idle(5000);
  endtask
