  // hypothesis periods of the list engines in search jobs
  localparam int SearchShareMax = 45;
  localparam int SearchTimeRnti = 17921;
  localparam real SearchDciMarginDb = 4.0;

  // engine side of gal_srch. The nets are read into vectors so that the scalar nets of a
  // one-engine top fit as well as the per-engine ones
  logic [EngineCount-1:0] probe_start_valid;
  logic [EngineCount-1:0] probe_start_ready;
  gal_engine_start_t [EngineCount-1:0] probe_start;
  logic [EngineCount-1:0] probe_end_valid;
  logic [EngineCount-1:0] probe_verdict_valid;
  logic [EngineCount-1:0] probe_verdict_ready;
  gal_verdict_t [EngineCount-1:0] probe_verdict;

  assign probe_start_valid = u_dut.srch_tree_start_valid;
  assign probe_start_ready = u_dut.tree_srch_start_ready;
  assign probe_start = u_dut.srch_tree_start;
  assign probe_end_valid = u_dut.tree_srch_end_valid;
  assign probe_verdict_valid = u_dut.crc_srch_verdict_valid;
  assign probe_verdict_ready = u_dut.srch_crc_verdict_ready;
  assign probe_verdict = u_dut.crc_srch_verdict;

  typedef struct {
    int tag;
    int engine;
    int order;
    longint unsigned start_cycle;
    longint unsigned front_cycle;
    longint unsigned filled_cycle;
    longint unsigned built_cycle;
    longint unsigned end_cycle;
    longint unsigned ready_cycle;
    longint unsigned verdict_cycle;
    gal_verdict_t verdict;
  } srch_hyp_t;

  typedef struct {
    dec_expect_t expected;
    int decided;
    int early_end;
    int n;
  } hyp_expect_t;

  // One entry per engine start, in start order. The order is the hypothesis's place among the
  // fill requests since reset, which is its assignment order. The front cycle is the last filled
  // or built handshake of the start's tag since that tag's previous start, 0 when there was none,
  // and the filled and built cycles are those two handshakes apart. The ready cycle is the first
  // cycle from the decode's end in which its engine can take a start.
  srch_hyp_t srch_hyps[$];
  longint unsigned srch_front_cycle[int];
  longint unsigned srch_filled_cycle[int];
  longint unsigned srch_built_cycle[int];
  int srch_order[int];
  int srch_orders;
  int srch_end_wait[EngineCount][$];
  int srch_verdict_wait[EngineCount][$];
  int srch_ready_wait[EngineCount];
  int srch_probe_errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      srch_hyps.delete();
      srch_front_cycle.delete();
      srch_filled_cycle.delete();
      srch_built_cycle.delete();
      srch_order.delete();
      srch_orders = 0;
      for (int e = 0; e < EngineCount; e++) begin
        srch_end_wait[e].delete();
        srch_verdict_wait[e].delete();
        srch_ready_wait[e] = -1;
      end
      srch_probe_errors = 0;
    end else begin
      if (u_dut.srch_rrec_fill_valid && u_dut.rrec_srch_fill_ready) begin
        srch_order[int'(u_dut.srch_rrec_fill.tag)] = srch_orders++;
      end
      if (u_dut.rrec_srch_filled_valid && u_dut.srch_rrec_filled_ready) begin
        srch_front_cycle[int'(u_dut.rrec_srch_filled.tag)] = cycle;
        srch_filled_cycle[int'(u_dut.rrec_srch_filled.tag)] = cycle;
      end
      if (u_dut.cons_srch_built_valid && u_dut.srch_cons_built_ready) begin
        srch_front_cycle[int'(u_dut.cons_srch_built.tag)] = cycle;
        srch_built_cycle[int'(u_dut.cons_srch_built.tag)] = cycle;
      end
      for (int e = 0; e < EngineCount; e++) begin
        if (probe_end_valid[e]) begin
          if (srch_end_wait[e].size() != 0) begin
            srch_ready_wait[e] = srch_end_wait[e].pop_front();
            srch_hyps[srch_ready_wait[e]].end_cycle = cycle;
          end else begin
            srch_probe_errors++;
          end
        end
        if (probe_start_ready[e] && srch_ready_wait[e] >= 0) begin
          srch_hyps[srch_ready_wait[e]].ready_cycle = cycle;
          srch_ready_wait[e] = -1;
        end
        if (probe_start_valid[e] && probe_start_ready[e]) begin
          srch_hyp_t hyp;
          hyp = '{default: 0};
          hyp.tag = int'(probe_start[e].tag);
          hyp.engine = e;
          hyp.start_cycle = cycle;
          if (srch_order.exists(hyp.tag)) begin
            hyp.order = srch_order[hyp.tag];
            srch_order.delete(hyp.tag);
          end else begin
            hyp.order = -1;
            srch_probe_errors++;
          end
          if (srch_front_cycle.exists(hyp.tag)) begin
            hyp.front_cycle = srch_front_cycle[hyp.tag];
            srch_front_cycle.delete(hyp.tag);
          end
          if (srch_filled_cycle.exists(hyp.tag)) begin
            hyp.filled_cycle = srch_filled_cycle[hyp.tag];
            srch_filled_cycle.delete(hyp.tag);
          end
          if (srch_built_cycle.exists(hyp.tag)) begin
            hyp.built_cycle = srch_built_cycle[hyp.tag];
            srch_built_cycle.delete(hyp.tag);
          end
          srch_hyps.push_back(hyp);
          srch_end_wait[e].push_back(srch_hyps.size() - 1);
          srch_verdict_wait[e].push_back(srch_hyps.size() - 1);
        end
        if (probe_verdict_valid[e] && probe_verdict_ready[e]) begin
          if (srch_verdict_wait[e].size() != 0 &&
              srch_hyps[srch_verdict_wait[e][0]].tag == int'(probe_verdict[e].tag)) begin
            srch_hyps[srch_verdict_wait[e][0]].verdict_cycle = cycle;
            srch_hyps[srch_verdict_wait[e][0]].verdict = probe_verdict[e];
            void'(srch_verdict_wait[e].pop_front());
          end else begin
            srch_probe_errors++;
          end
        end
      end
    end
  end

  // the starts of one job in assignment order
  function automatic void job_order(int first, ref int order[$]);
    order.delete();
    for (int h = first; h < srch_hyps.size(); h++) order.push_back(h);
    order.sort() with (srch_hyps[item].order);
  endfunction

  // the engines' verdicts of one job against the model, hypothesis by hypothesis
  function automatic void check_verdicts(string who, int first, hyp_expect_t expected[$]);
    int seen = srch_hyps.size() - first;
    int order[$];
    expect_equal({who, ": probe errors (a start without its fill, an end or verdict without its start)"},
                 srch_probe_errors, 0);
    expect_equal({who, ": engine starts"}, seen, expected.size());
    job_order(first, order);
    for (int h = 0; h < expected.size() && h < seen; h++) begin
      srch_hyp_t hyp = srch_hyps[order[h]];
      dec_expect_t model = expected[h].expected;
      string line = $sformatf("%s hypothesis %0d", who, h);
      expect_true({line, ": end and verdict seen"}, hyp.end_cycle != 0 && hyp.verdict_cycle != 0);
      expect_equal({line, ": verdict hit"}, hyp.verdict.hit, model.hit);
      if (model.hit && hyp.verdict.hit) begin
        expect_equal({line, ": verdict metric"}, hyp.verdict.abs_metric, model.abs_metric);
        expect_equal({line, ": verdict rnti index"}, hyp.verdict.rnti_index, model.rnti_index);
        expect_equal({line, ": verdict payload"}, hyp.verdict.payload, model.payload);
      end
    end
  endfunction

  function automatic hyp_expect_t hyp_model(region_t region, cand_t cand, int a,
                                            srch_param_t param);
    hyp_expect_t result;
    byte llr[EMax];
    dec_case_t item;
    region_llrs(region, cand.start, cand.agg_level, llr);
    item.a = a;
    item.e = CceLlrs * cand.agg_level;
    item.rnti_count = param.rnti_count;
    item.rnti = param.rnti;
    result.expected = model_run(item, param.list_log2, param.threshold, llr, result.decided,
                                result.early_end);
    result.n = code_n(a, item.e);
    return result;
  endfunction

  // the hit record of a planted dci carries its size, rnti and py3gpp payload
  function automatic void check_planted(string who, job_t job, int cand_index, cand_t cand,
                                        dec_case_t planted);
    int at = cpl_find(job.tag);
    bit found = 1'b0;
    if (at < 0) begin
      fail({who, ": no completion"});
      return;
    end
    for (int h = 0; h < int'(cpl_seen[at].hit_count); h++) begin
      gal_hit_t hit = hit_load(job.data_lo + addr_t'(h * HitBytes));
      if (hit.cand_index == 16'(cand_index)) begin
        found = 1'b1;
        expect_true($sformatf("%s: candidate %0d (cce %0d al %0d) hit carries a=%0d, its rnti and the py3gpp payload",
                              who, cand_index, cand.start, cand.agg_level, planted.a),
                    hit.a_len == 8'(planted.a) &&
                    hit.rnti == planted.rnti[planted.rnti_index] &&
                    hit.payload == planted.payload);
      end
    end
    expect_true($sformatf("%s: planted dci of candidate %0d found", who, cand_index), found);
  endfunction

  typedef struct {
    int hyps;
    int jobs;
    real period_sum;
    longint unsigned period_max;
    real record_sum;
    longint unsigned front_wait_end;
    longint unsigned front_wait_verdict;
    int waits;
    real gap_sum;
    int gaps;
    int hits;
    int flagged;
    int abandoned;
    real decided_sum;
    longint unsigned sched_wait;
    longint unsigned sched_wait_first;
    int sched_waits;
    int handoffs_missing;
    int ready_missing;
    int engine_hyps[EngineCount];
    real engine_busy_sum[EngineCount];
    longint unsigned engine_busy_max[EngineCount];
    longint unsigned engine_ready_wait[EngineCount];
    int engine_ready_waits[EngineCount];
    int engine_gaps[EngineCount];
    longint unsigned engine_sched_wait[EngineCount];
    longint unsigned engine_sched_wait_first[EngineCount];
    int engine_sched_waits[EngineCount];
    real engine_split_sum[EngineCount][SplitCauses];
    int engine_split_hyps[EngineCount];
    int split_missing;
    int split_mismatch;
    int engine_drawn[EngineCount];
    int engine_flagged[EngineCount];
    int engine_abandoned[EngineCount];
    real engine_decided_sum[EngineCount];
  } time_sum_t;

  function automatic longint unsigned clamp_span(longint signed lo, longint signed hi,
                                                 longint signed limit);
    longint signed top = (hi < limit) ? hi : limit;
    return (top > lo) ? longint'(top - lo) : 0;
  endfunction

  // the start before h on the same engine, -1 when there is none
  function automatic int engine_prev(int h);
    for (int p = h - 1; p >= 0; p--) begin
      if (srch_hyps[p].engine == srch_hyps[h].engine) return p;
    end
    return -1;
  endfunction

  // the next start after h on the same engine and before limit, -1 when there is none
  function automatic int engine_next(int h, int limit);
    for (int n = h + 1; n < limit && n < srch_hyps.size(); n++) begin
      if (srch_hyps[n].engine == srch_hyps[h].engine) return n;
    end
    return -1;
  endfunction

  // Cycles in which the engine is idle after its previous end, the hypothesis's llrs are filled
  // and its schedule is not built. A handshake counts from the cycle after it, because the start
  // can follow it no earlier.
  function automatic longint unsigned sched_wait(int h);
    int prev = engine_prev(h);
    longint unsigned idle_after = (prev >= 0) ? srch_hyps[prev].end_cycle : 0;
    longint unsigned filled = srch_hyps[h].filled_cycle;
    longint unsigned after = (filled > idle_after) ? filled : idle_after;
    return clamp_span(after, srch_hyps[h].built_cycle, srch_hyps[h].start_cycle - 1);
  endfunction

  // Periods of one job's hypotheses on each engine: start to the engine's next start, the last
  // one start to verdict. The busy time runs from a start to the cycle its engine can take the
  // next start, so it leaves out the engine's waits for the front end.
  function automatic void job_periods(int first, int count, ref time_sum_t sum);
    for (int h = first; h < first + count && h < srch_hyps.size(); h++) begin
      int e = srch_hyps[h].engine;
      int next_h = engine_next(h, first + count);
      longint unsigned period;
      if (srch_hyps[h].filled_cycle == 0 || srch_hyps[h].built_cycle == 0) begin
        sum.handoffs_missing++;
      end else begin
        longint unsigned wait_cycles = sched_wait(h);
        sum.sched_wait += wait_cycles;
        sum.engine_sched_wait[e] += wait_cycles;
        if (h == first || engine_prev(h) < first) begin
          sum.sched_wait_first += wait_cycles;
          sum.engine_sched_wait_first[e] += wait_cycles;
        end
        if (wait_cycles != 0) begin
          sum.sched_waits++;
          sum.engine_sched_waits[e]++;
        end
      end
      if (next_h >= 0) begin
        srch_hyp_t next = srch_hyps[next_h];
        period = next.start_cycle - srch_hyps[h].start_cycle;
        sum.gap_sum += real'(next.start_cycle) - real'(srch_hyps[h].end_cycle);
        sum.gaps++;
        sum.engine_gaps[e]++;
        if (next.front_cycle != 0) begin
          longint unsigned after_end = clamp_span(srch_hyps[h].end_cycle, next.front_cycle,
                                                  next.start_cycle);
          sum.front_wait_end += after_end;
          sum.front_wait_verdict += clamp_span(srch_hyps[h].verdict_cycle, next.front_cycle,
                                               next.start_cycle);
          if (after_end != 0) sum.waits++;
        end
        if (srch_hyps[h].ready_cycle != 0 && next.start_cycle > srch_hyps[h].ready_cycle) begin
          sum.engine_ready_wait[e] += next.start_cycle - srch_hyps[h].ready_cycle;
          sum.engine_ready_waits[e]++;
        end
      end else begin
        period = srch_hyps[h].verdict_cycle - srch_hyps[h].start_cycle;
      end
      sum.period_sum += real'(period);
      if (period > sum.period_max) sum.period_max = period;
      if (srch_hyps[h].ready_cycle == 0) begin
        sum.ready_missing++;
      end else begin
        longint unsigned busy = srch_hyps[h].ready_cycle - srch_hyps[h].start_cycle;
        longint unsigned key = split_key(srch_hyps[h].start_cycle, e);
        sum.engine_hyps[e]++;
        sum.engine_busy_sum[e] += real'(busy);
        if (busy > sum.engine_busy_max[e]) sum.engine_busy_max[e] = busy;

        // the probe's split must account for every busy cycle
        if (!engine_splits.exists(key)) begin
          sum.split_missing++;
        end else begin
          engine_split_t split = engine_splits[key];
          longint unsigned total = 0;
          foreach (split.cycles[c]) total += longint'(split.cycles[c]);
          if (total != busy || split.ready_cycle != srch_hyps[h].ready_cycle) begin
            sum.split_mismatch++;
          end
          foreach (split.cycles[c]) sum.engine_split_sum[e][c] += real'(split.cycles[c]);
          sum.engine_split_hyps[e]++;
        end
      end
    end
  endfunction

  // fnv-1a over the raw bytes of a candidate's blocks, junk bits and padding included
  function automatic int unsigned cand_hash(region_t region, cand_t cand);
    int unsigned hash = 32'h811C9DC5;
    addr_t base = region.base + addr_t'(cand.start * CceBytes);
    for (int i = 0; i < cand.agg_level * CceBytes; i++) begin
      hash = (hash ^ 32'(mem_read8(base + addr_t'(i)))) * 32'h0100_0193;
    end
    return hash;
  endfunction

  // one line a hypothesis under +SEARCH_TIME_TRACE, to compare runs and builds
  function automatic void trace_hyps(string who, region_t region, cand_t cands[$], int first,
                                     hyp_expect_t expected[$]);
    int order[$];
    string split_line;
    longint unsigned key;
    engine_split_t split;
    if (!$test$plusargs("SEARCH_TIME_TRACE")) return;
    job_order(first, order);
    foreach (cands[c]) begin
      srch_hyp_t hyp;
      if (c >= order.size()) break;
      hyp = srch_hyps[order[c]];
      split_line = "";
      key = split_key(hyp.start_cycle, hyp.engine);
      if (engine_splits.exists(key)) begin
        split = engine_splits[key];
        foreach (split.cycles[k]) split_line = {split_line, $sformatf(" %0d", split.cycles[k])};
      end
      note($sformatf("trace %s cand %0d cce %0d llr %08h engine %0d start %0d filled %0d built %0d end %0d ready %0d verdict %0d hit %0d metric %0d model end %0d decided %0d split%s",
                     who, c, cands[c].start, cand_hash(region, cands[c]), hyp.engine,
                     hyp.start_cycle, hyp.filled_cycle, hyp.built_cycle, hyp.end_cycle,
                     hyp.ready_cycle, hyp.verdict_cycle, hyp.verdict.hit, hyp.verdict.abs_metric,
                     (c < expected.size()) ? expected[c].early_end : -1,
                     (c < expected.size()) ? expected[c].decided : -1, split_line));
    end
  endfunction

  // which hypotheses each engine drew, by the model's early end and decided positions
  function automatic void job_draw(int first, hyp_expect_t expected[$], ref time_sum_t sum);
    int order[$];
    job_order(first, order);
    foreach (expected[c]) begin
      int e;
      if (c >= order.size()) break;
      e = srch_hyps[order[c]].engine;
      sum.engine_drawn[e]++;
      if (expected[c].early_end == 1) sum.engine_flagged[e]++;
      if (expected[c].early_end == 2) sum.engine_abandoned[e]++;
      if (expected[c].n != 0) begin
        sum.engine_decided_sum[e] += real'(expected[c].decided) / real'(expected[c].n);
      end
    end
  endfunction

  function automatic string split_text(time_sum_t sum, int engine);
    string text = "";
    int hyps = sum.engine_split_hyps[engine];
    real total = 0.0;
    for (int c = 0; c < SplitCauses; c++) begin
      real mean = (hyps != 0) ? sum.engine_split_sum[engine][c] / real'(hyps) : 0.0;
      total += mean;
      text = {text, $sformatf("%s %0.1f, ", split_name(c), mean)};
    end
    return {text, $sformatf("total %0.1f over %0d decodes", total, hyps)};
  endfunction

  function automatic string draw_text(time_sum_t sum, int engine);
    int drawn = sum.engine_drawn[engine];
    return $sformatf("%0d hypotheses, %0d ended by flags and %0d abandoned in the model, mean %0.1f%% of positions decided",
                     drawn, sum.engine_flagged[engine], sum.engine_abandoned[engine],
                     (drawn != 0) ? 100.0 * sum.engine_decided_sum[engine] / real'(drawn) : 0.0);
  endfunction

  // one level: jobs of disjoint candidates, all noise or all dci
  task automatic search_time_jobs(input int agg_level, input int hyps, input bit dci,
                                  input int reseed, input dec_case_t planted[$],
                                  output time_sum_t sum);
    int per_job = (CceMax / agg_level < CandListMax) ? CceMax / agg_level : CandListMax;
    logic [RntiMax-1:0][RntiW-1:0] rnti = '0;
    srch_param_t param;
    sum = '{default: 0};
    rnti[0] = RntiW'(SearchTimeRnti);
    param = srch_param(40, 0, 3, 1, rnti);
    param.threshold = AbandonDefault;
    for (int done = 0; done < hyps; done += per_job) begin
      int count = (hyps - done < per_job) ? hyps - done : per_job;
      string who = $sformatf("%s job at al %0d, hypotheses %0d to %0d", dci ? "dci" : "noise",
                             agg_level, done, done + count - 1);
      region_t region;
      cand_t cands[$];
      int picks[$];
      hyp_expect_t expected[$];
      job_t job;
      int first = srch_hyps.size();
      int at;

      // Each job draws its blocks from its own seed, so that a shorter run draws the first jobs
      // of a longer one and every build draws the same blocks, whatever the timing.
      void'($urandom(reseed + 1000 * (2 * agg_level + int'(dci)) + done / per_job));
      region = region_noise(count * agg_level);
      for (int c = 0; c < count; c++) cands.push_back(cand_t'{c * agg_level, agg_level});
      if (dci) begin
        for (int c = 0; c < count; c++) begin
          int pick = (done + c) % planted.size();
          picks.push_back(pick);
          region_plant(region, cands[c].start, agg_level, planted[pick].code,
                       bench_one_pct_db(agg_level) + SearchDciMarginDb);
        end
      end

      // the model decodes every dci to the end and to its py3gpp payload
      foreach (cands[c]) begin
        hyp_expect_t model = hyp_model(region, cands[c], 40, param);
        expected.push_back(model);
        if (dci) begin
          expect_true($sformatf("%s: model decodes candidate %0d to the end and hits the py3gpp payload",
                                who, c),
                      model.early_end == 0 && model.expected.hit &&
                      model.expected.rnti == planted[picks[c]].rnti[planted[picks[c]].rnti_index] &&
                      model.expected.payload == planted[picks[c]].payload);
        end else begin
          if (model.early_end == 1) sum.flagged++;
          if (model.early_end == 2) sum.abandoned++;
          if (model.n != 0) sum.decided_sum += real'(model.decided) / real'(model.n);
        end
      end

      submit_search(0, region, cands, param, job);
      expect_equal({who, ": reference hits"}, srch_hits[job.case_index].size(), dci ? count : 0);
      host_drain(longint'(count) * 20_000 + 100_000);
      check_verdicts(who, first, expected);
      trace_hyps(who, region, cands, first, expected);
      at = cpl_find(job.tag);
      if (at < 0 || srch_hyps.size() - first != count) continue;
      expect_equal({who, ": completion status"}, cpl_seen[at].status, STATUS_OK);
      expect_equal({who, ": hits written"}, cpl_seen[at].hit_count, dci ? count : 0);
      if (dci) begin
        foreach (cands[c]) check_planted(who, job, c, cands[c], planted[picks[c]]);
      end
      for (int h = first; h < srch_hyps.size(); h++) begin
        sum.hits += srch_hyps[h].verdict.hit;
      end
      job_periods(first, count, sum);
      job_draw(first, expected, sum);
      sum.record_sum += real'(cpl_seen[at].cycles);
      sum.hyps += count;
      sum.jobs++;
    end
  endtask

  function automatic string sched_text(time_sum_t sum);
    return $sformatf("%0d cycles over %0d of %0d hypotheses, %0d of the cycles before a job's first hypothesis",
                     sum.sched_wait, sum.sched_waits, sum.hyps, sum.sched_wait_first);
  endfunction

  function automatic string wait_text(time_sum_t sum);
    return $sformatf("%0d cycles after ends over %0d of %0d gaps, %0d after verdicts, mean end to next start %0.1f",
                     sum.front_wait_end, sum.waits, sum.gaps, sum.front_wait_verdict,
                     (sum.gaps != 0) ? sum.gap_sum / real'(sum.gaps) : 0.0);
  endfunction

  function automatic real busy_mean(time_sum_t sum, int engine);
    return (sum.engine_hyps[engine] != 0) ?
        sum.engine_busy_sum[engine] / real'(sum.engine_hyps[engine]) : 0.0;
  endfunction

  // noise-only hypotheses against dci hypotheses of the same code, both in search jobs
  task automatic test_search_noise_time();
    int levels[3] = '{4, 8, 16};
    int hyps = 160;
    int reseed = 1;
    dec_case_t planted[$];
    void'($value$plusargs("SEARCH_NOISE_HYPS=%d", hyps));
    void'($value$plusargs("SEARCH_NOISE_RESEED=%d", reseed));
    watchdog_raise(longint'(hyps) * 3 * 2 * 4000 + 1_000_000);
    search_start(1'b0);
    void'(load_decode_cases("search_noise.txt"));
    note($sformatf("abandonment threshold 0x%08h, a=40 L=8, one rnti, %0d noise and %0d dci hypotheses per level, dci at the 1%% point + %0.1f db, %0d engines",
                   AbandonDefault, hyps, hyps, SearchDciMarginDb, EngineCount));
    foreach (levels[k]) begin
      time_sum_t noise;
      time_sum_t full;
      int e = CceLlrs * levels[k];
      planted.delete();
      foreach (dec_cases[i]) begin
        if (dec_cases[i].a == 40 && dec_cases[i].e == e && dec_cases[i].rnti_count == 1) begin
          planted.push_back(dec_cases[i]);
        end
      end
      if (planted.size() == 0) begin
        fail($sformatf("search_noise.txt has no one-rnti case with a=40 e=%0d", e));
        continue;
      end
      search_time_jobs(levels[k], hyps, 1'b0, reseed, planted, noise);
      search_time_jobs(levels[k], hyps, 1'b1, reseed, planted, full);
      expect_equal($sformatf("noise hypotheses at al %0d that give a hit", levels[k]),
                   noise.hits, 0);
      expect_equal($sformatf("dci hypotheses at al %0d that give a hit", levels[k]), full.hits,
                   full.hyps);
      if (noise.hyps != hyps || full.hyps != hyps) begin
        fail($sformatf("al %0d: %0d noise and %0d dci hypotheses measured of %0d", levels[k],
                       noise.hyps, full.hyps, hyps));
        continue;
      end
      begin
        real noise_mean = noise.period_sum / real'(noise.hyps);
        real full_mean = full.period_sum / real'(full.hyps);
        real share = 100.0 * noise_mean / full_mean;
        real record_share = 100.0 * (noise.record_sum / real'(noise.hyps)) /
            (full.record_sum / real'(full.hyps));
        real full_busy_sum = 0.0;
        int full_busy_hyps = 0;
        real full_busy;
        note($sformatf("search noise time al %0d e=%0d: %0.1f%% of a dci hypothesis, engine start to next start (noise mean %0.1f, max %0d, dci mean %0.1f, max %0d cycles, %0d hypotheses each in %0d jobs)",
                       levels[k], e, share, noise_mean, noise.period_max, full_mean,
                       full.period_max, hyps, noise.jobs));
        note($sformatf("  job cycles per hypothesis: %0.1f%% (noise %0.1f, dci %0.1f)",
                       record_share, noise.record_sum / real'(noise.hyps),
                       full.record_sum / real'(full.hyps)));
        note({"  engine waits for the front end, noise: ", wait_text(noise)});
        note({"  engine waits for the front end, dci: ", wait_text(full)});
        note({"  engine waits for a schedule, noise: ", sched_text(noise)});
        note({"  engine waits for a schedule, dci: ", sched_text(full)});
        expect_equal($sformatf("al %0d: hypotheses started without a filled and a built handshake",
                               levels[k]), noise.handoffs_missing + full.handoffs_missing, 0);
        expect_equal($sformatf("al %0d: decodes whose engine was never seen ready after their end",
                               levels[k]), noise.ready_missing + full.ready_missing, 0);
        expect_equal($sformatf("al %0d: decodes without a cycle split or whose split misses busy cycles",
                               levels[k]),
                     noise.split_missing + noise.split_mismatch + full.split_missing +
                     full.split_mismatch, 0);
        note($sformatf("  model: %0d of %0d noise hypotheses ended by flags, %0d abandoned, mean %0.1f%% of positions decided",
                       noise.flagged, noise.hyps, noise.abandoned,
                       100.0 * noise.decided_sum / real'(noise.hyps)));

        // per engine, start to the cycle the engine can take its next start, so that the
        // engine's waits for the shared front end are reported beside it and not counted
        for (int engine = 0; engine < EngineCount; engine++) begin
          full_busy_sum += full.engine_busy_sum[engine];
          full_busy_hyps += full.engine_hyps[engine];
        end
        full_busy = (full_busy_hyps != 0) ? full_busy_sum / real'(full_busy_hyps) : 0.0;
        for (int engine = 0; engine < EngineCount; engine++) begin
          real engine_share = (full_busy != 0.0) ? 100.0 * busy_mean(noise, engine) / full_busy : 0.0;
          note($sformatf("search noise time al %0d engine %0d: %0.1f%% of a full decode, start to the cycle the engine can take its next start (noise mean %0.1f, max %0d over %0d hypotheses, full decode mean %0.1f over %0d dci hypotheses of both engines)",
                         levels[k], engine, engine_share, busy_mean(noise, engine),
                         noise.engine_busy_max[engine], noise.engine_hyps[engine], full_busy,
                         full_busy_hyps));
          note($sformatf("  engine %0d waits for the front end, not counted: noise %0d cycles over %0d of %0d gaps, dci %0d cycles over %0d of %0d gaps",
                         engine, noise.engine_ready_wait[engine], noise.engine_ready_waits[engine],
                         noise.engine_gaps[engine], full.engine_ready_wait[engine],
                         full.engine_ready_waits[engine], full.engine_gaps[engine]));
          note($sformatf("  engine %0d waits for a schedule: noise %0d cycles over %0d hypotheses, %0d of them before its first hypothesis of a job, dci %0d cycles",
                         engine, noise.engine_sched_wait[engine], noise.engine_sched_waits[engine],
                         noise.engine_sched_wait_first[engine], full.engine_sched_wait[engine]));
          note($sformatf("  engine %0d split of a noise decode: %s", engine,
                         split_text(noise, engine)));
          note($sformatf("  engine %0d split of a full decode: %s", engine,
                         split_text(full, engine)));
          note($sformatf("  engine %0d drew noise: %s", engine, draw_text(noise, engine)));

          // a job's first hypothesis on an engine has no decode ahead of it to hide its build
          // behind, so only the later ones count
          expect_equal($sformatf("al %0d engine %0d: cycles the engine waits for a schedule behind a decode",
                                 levels[k], engine),
                       noise.engine_sched_wait[engine] - noise.engine_sched_wait_first[engine] +
                       full.engine_sched_wait[engine] - full.engine_sched_wait_first[engine],
                       64'(0));
          expect_true($sformatf("al %0d engine %0d: noise and dci hypotheses decoded", levels[k],
                                engine),
                      noise.engine_hyps[engine] != 0 && full_busy_hyps != 0);
          expect_true($sformatf("search noise time al %0d engine %0d %0.1f%% within %0d%%",
                                levels[k], engine, engine_share, SearchShareMax),
                      noise.engine_hyps[engine] != 0 && full_busy_hyps != 0 &&
                      engine_share <= real'(SearchShareMax));
        end
      end
    end
    expect_idle(5000);
  endtask

  // rebuilds and schedule waits of the builds recorded from entry first on, and of the starts
  // from start first on
  function automatic void reuse_report(string who, int first, int first_start);
    int rebuilds = 0;
    int reuses = 0;
    longint unsigned rebuild_min = 0;
    longint unsigned rebuild_max = 0;
    longint unsigned reuse_min = 0;
    longint unsigned reuse_max = 0;
    int pair_builds[PairCount];
    string pairs = "";
    time_sum_t sum;
    sum = '{default: 0};
    foreach (pair_builds[p]) pair_builds[p] = 0;
    for (int h = first; h < front_hyps.size(); h++) begin
      longint unsigned answer;
      int pair = front_hyps[h].pair;
      if (front_hyps[h].build_taken_cycle == 0 || front_hyps[h].built_cycle == 0) begin
        fail($sformatf("%s: build of tag %0d not taken or not answered", who, front_hyps[h].tag));
        continue;
      end
      answer = front_hyps[h].built_cycle - front_hyps[h].build_taken_cycle;
      if (pair >= 0 && pair < PairCount) pair_builds[pair]++;
      if (front_hyps[h].rule_reuse) begin
        reuses++;
        if (reuse_min == 0 || answer < reuse_min) reuse_min = answer;
        if (answer > reuse_max) reuse_max = answer;
      end else begin
        rebuilds++;
        if (rebuild_min == 0 || answer < rebuild_min) rebuild_min = answer;
        if (answer > rebuild_max) rebuild_max = answer;
      end
    end
    foreach (pair_builds[p]) pairs = {pairs, $sformatf(" %0d", pair_builds[p])};
    note($sformatf("%s: %0d schedule rebuilds (answered %0d to %0d cycles after being taken) and %0d reuses of the code its pair holds (answered %0d to %0d cycles after), builds per pair%s",
                   who, rebuilds, rebuild_min, rebuild_max, reuses, reuse_min, reuse_max, pairs));
    job_periods(first_start, srch_hyps.size() - first_start, sum);
    for (int engine = 0; engine < EngineCount; engine++) begin
      note($sformatf("%s: engine %0d waits for a schedule %0d cycles over %0d of %0d hypotheses, %0d of the cycles before its first hypothesis of the job",
                     who, engine, sum.engine_sched_wait[engine], sum.engine_sched_waits[engine],
                     sum.engine_hyps[engine], sum.engine_sched_wait_first[engine]));
    end
  endfunction

  // same-code hypotheses next to hypotheses of another payload size or length, each against
  // the model, so that a schedule kept from the wrong code shows
  localparam int ReuseJobs = 3;
  localparam int ReuseCands = 3;

  // job 0 has sizes 100 and 40, and 100 does not fit al 1, so its hypotheses are (40, 108)
  // twice, then (100, 216) and (40, 216). Job 1 alternates sizes 40 and 57 at one length, and
  // job 2 decodes (40, 432) twice, then (40, 864).
  localparam int ReuseSizes[ReuseJobs][2] = '{'{100, 40}, '{40, 57}, '{40, 0}};
  localparam int ReuseThresholds[ReuseJobs] = '{AbandonDefault, 0, AbandonDefault};
  localparam int ReuseStarts[ReuseJobs][ReuseCands] = '{'{0, 1, 2}, '{0, 4, 8}, '{0, 4, 8}};
  localparam int ReuseLevels[ReuseJobs][ReuseCands] = '{'{1, 1, 2}, '{4, 4, 4}, '{4, 4, 8}};
  localparam int ReusePlanted[ReuseJobs][ReuseCands] = '{'{40, 40, 100}, '{40, 57, 40},
                                                         '{40, 40, 40}};

  // a longer two-size search, sizes 40 and 57 at al 4, with a dci of either size on every
  // other candidate
  localparam int ReuseTwoSizeCands = 8;

  task automatic test_search_schedule_reuse();
    search_start(1'b1);
    srch_load("search_dci.txt");
    for (int j = 0; j < ReuseJobs; j++) begin
      region_t region = region_noise(16);
      srch_param_t param;
      cand_t cands[$];
      hyp_expect_t expected[$];
      int picks[$];
      int sizes[$];
      string codes = "";
      job_t job;
      int first = srch_hyps.size();
      int first_build = front_hyps.size();
      string who = $sformatf("reuse job %0d", j);
      param = srch_param(ReuseSizes[j][0], ReuseSizes[j][1], 3, RntiMax, srch_dci[0].rnti);
      param.threshold = ReuseThresholds[j];
      sizes.push_back(ReuseSizes[j][0]);
      if (ReuseSizes[j][1] != 0) sizes.push_back(ReuseSizes[j][1]);
      for (int c = 0; c < ReuseCands; c++) begin
        cands.push_back(cand_t'{ReuseStarts[j][c], ReuseLevels[j][c]});
        picks.push_back(srch_plant(region, cands[c], ReusePlanted[j][c], 4.0));
      end

      // hypotheses in engine order: candidates in list order, sizes in descriptor order
      foreach (cands[c]) begin
        int e = CceLlrs * cands[c].agg_level;
        foreach (sizes[s]) begin
          if (sizes[s] + DciCrcW > e) continue;
          expected.push_back(hyp_model(region, cands[c], sizes[s], param));
          codes = {codes, $sformatf(" (%0d, %0d)", sizes[s], e)};
          if (sizes[s] == ReusePlanted[j][c]) begin
            expect_true($sformatf("%s: model hits the dci of candidate %0d at a=%0d", who, c,
                                  sizes[s]), expected[$].expected.hit);
          end
        end
      end
      note($sformatf("%s: hypotheses (a, e)%s", who, codes));

      submit_search(j % RingCount, region, cands, param, job);
      expect_equal({who, ": reference hits"}, srch_hits[job.case_index].size(), ReuseCands);
      host_drain(200_000);
      check_verdicts(who, first, expected);
      foreach (cands[c]) begin
        if (picks[c] >= 0) check_planted(who, job, c, cands[c], srch_dci[picks[c]]);
      end
      reuse_report(who, first_build, first);
    end

    begin
      region_t region = region_noise(4 * ReuseTwoSizeCands);
      srch_param_t param;
      cand_t cands[$];
      hyp_expect_t expected[$];
      int picks[$];
      int sizes[2] = '{40, 57};
      job_t job;
      int first = srch_hyps.size();
      int first_build = front_hyps.size();
      string who = "two-size reuse job";
      param = srch_param(sizes[0], sizes[1], 3, RntiMax, srch_dci[0].rnti);
      param.threshold = AbandonDefault;
      for (int c = 0; c < ReuseTwoSizeCands; c++) begin
        cands.push_back(cand_t'{4 * c, 4});
        picks.push_back((c % 2 == 0) ? srch_plant(region, cands[c], sizes[(c / 2) % 2], 4.0) : -1);
      end
      foreach (cands[c]) begin
        foreach (sizes[s]) expected.push_back(hyp_model(region, cands[c], sizes[s], param));
      end
      submit_search(0, region, cands, param, job);
      expect_equal({who, ": reference hits"}, srch_hits[job.case_index].size(),
                   ReuseTwoSizeCands / 2);
      host_drain(200_000);
      check_verdicts(who, first, expected);
      foreach (cands[c]) begin
        if (picks[c] >= 0) check_planted(who, job, c, cands[c], srch_dci[picks[c]]);
      end
      reuse_report(who, first_build, first);
    end
    expect_idle(5000);
  endtask
