  // filled handshakes of the front end, probed in gal_top as the hypothesis decode times are
  typedef struct {
    int tag;
    longint unsigned cycle;
  } filled_event_t;

  filled_event_t e2_filled[$];

  always @(posedge clk) begin
    if (rst_n && u_dut.rrec_srch_filled_valid && u_dut.srch_rrec_filled_ready) begin
      e2_filled.push_back(filled_event_t'{int'(u_dut.rrec_srch_filled.tag), cycle});
    end
  end

  // state of the engines over a window of the handshake log
  longint unsigned e2_start_cycle[int];
  longint unsigned e2_verdict_cycle[int];
  int e2_start_engine[int];
  bit e2_verdict_hit[int];
  bit e2_in_flight[int];
  bit e2_pending[int];
  int e2_starts;
  int e2_verdicts;
  int e2_engine_mask;
  int e2_verdicts_early;
  int e2_hits_early;
  int e2_outstanding_max;
  int e2_busy_mask;
  bit e2_hit_waiting;
  bit e2_loaded_idle;
  int e2_faults;

  typedef struct {
    int events;
    int filled;
    longint unsigned cycle;
  } e2_mark_t;

  function automatic e2_mark_t e2_mark();
    return e2_mark_t'{engine_events.size(), e2_filled.size(), cycle};
  endfunction

  // numbers are 8 bits, so b is older than a when the distance is below half the range
  function automatic int tag_distance(int a, int b);
    return (a - b) & 255;
  endfunction

  function automatic bit e2_probed();
    return engine_probes != 0;
  endfunction

  // a filled or started number is assigned, and one without a verdict is not committed, so the
  // numbers from the oldest of those to the newest assigned are all outstanding
  function automatic void e2_assigned(int tag);
    int span = 1;
    e2_pending[tag] = 1'b1;
    foreach (e2_pending[older]) begin
      if (tag_distance(tag, older) < 128 && tag_distance(tag, older) + 1 > span) begin
        span = tag_distance(tag, older) + 1;
      end
    end
    if (span > e2_outstanding_max) e2_outstanding_max = span;
  endfunction

  // events from the mark up to a cycle; faults are counted, and failed only when report is set
  function automatic void e2_scan(e2_mark_t mark, longint unsigned last_cycle, bit report);
    int filled_next = mark.filled;
    e2_start_cycle.delete();
    e2_verdict_cycle.delete();
    e2_start_engine.delete();
    e2_verdict_hit.delete();
    e2_in_flight.delete();
    e2_pending.delete();
    e2_starts = 0;
    e2_verdicts = 0;
    e2_engine_mask = 0;
    e2_verdicts_early = 0;
    e2_hits_early = 0;
    e2_outstanding_max = 0;
    e2_busy_mask = 0;
    e2_hit_waiting = 1'b0;
    e2_loaded_idle = 1'b0;
    e2_faults = 0;
    for (int i = mark.events; i < engine_events.size(); i++) begin
      engine_event_t event_seen = engine_events[i];
      int tag = event_seen.tag;
      if (event_seen.cycle > last_cycle) break;
      while (filled_next < e2_filled.size() && e2_filled[filled_next].cycle <= event_seen.cycle) begin
        e2_assigned(e2_filled[filled_next].tag);
        filled_next++;
      end
      case (event_seen.kind)
        EngineStart: begin
          if (e2_in_flight.exists(tag)) begin
            e2_faults++;
            if (report) fail($sformatf("number %0d started at %0d on engine %0d before its verdict",
                                       tag, event_seen.cycle, event_seen.engine));
          end
          e2_in_flight[tag] = 1'b1;
          e2_start_cycle[tag] = event_seen.cycle;
          e2_start_engine[tag] = event_seen.engine;
          e2_starts++;
          e2_engine_mask |= 1 << event_seen.engine;
          e2_assigned(tag);
        end
        EngineVerdict: begin
          if (!e2_in_flight.exists(tag)) begin
            e2_faults++;
            if (report) fail($sformatf("verdict for number %0d at %0d on engine %0d without a start",
                                       tag, event_seen.cycle, event_seen.engine));
          end else begin
            bit early = 1'b0;
            foreach (e2_in_flight[older]) begin
              if (older != tag && tag_distance(tag, older) < 128) early = 1'b1;
            end
            e2_verdicts_early += early;
            e2_hits_early += early && event_seen.hit;
            e2_in_flight.delete(tag);
          end
          e2_pending.delete(tag);
          e2_verdict_cycle[tag] = event_seen.cycle;
          e2_verdict_hit[tag] = event_seen.hit;
          e2_verdicts++;
        end
        default: ;
      endcase
    end
    while (filled_next < e2_filled.size() && e2_filled[filled_next].cycle <= last_cycle) begin
      e2_assigned(e2_filled[filled_next].tag);
      filled_next++;
    end

    // state at the end of the window
    foreach (e2_in_flight[tag]) begin
      e2_busy_mask |= 1 << e2_start_engine[tag];
      foreach (e2_verdict_hit[later]) begin
        if (e2_verdict_hit[later] && tag_distance(later, tag) != 0 && tag_distance(later, tag) < 128) begin
          e2_hit_waiting = 1'b1;
        end
      end
    end
    for (int i = mark.filled; i < e2_filled.size(); i++) begin
      if (e2_filled[i].cycle <= last_cycle && !e2_start_cycle.exists(e2_filled[i].tag) &&
          !e2_verdict_cycle.exists(e2_filled[i].tag)) begin
        e2_loaded_idle = 1'b1;
      end
    end
  endfunction

  // the number of a scanned window that follows no other started one
  function automatic int e2_first_tag();
    int first_tag = -1;
    foreach (e2_start_cycle[tag]) begin
      if (!e2_start_cycle.exists((tag - 1) & 255)) first_tag = tag;
    end
    return first_tag;
  endfunction

  // handshakes of a window, one line each, with +VERBOSE
  function automatic void e2_trace(string who, e2_mark_t mark);
    if (!verbose) return;
    foreach (front_hyps[h]) begin
      if (front_hyps[h].fill_cycle < mark.cycle) continue;
      note($sformatf("trace %s: number %0d pair %0d fill %0d build taken %0d filled %0d built %0d",
                     who, front_hyps[h].tag, front_hyps[h].pair, front_hyps[h].fill_cycle,
                     front_hyps[h].build_taken_cycle, front_hyps[h].filled_cycle,
                     front_hyps[h].built_cycle));
    end
    for (int i = mark.events; i < engine_events.size(); i++) begin
      engine_event_t event_seen = engine_events[i];
      note($sformatf("trace %s: engine %0d %s number %0d at %0d hit %0d aborted %0d", who,
                     event_seen.engine, event_seen.kind.name(), event_seen.tag, event_seen.cycle,
                     event_seen.hit, event_seen.aborted));
    end
  endfunction

  // a situation that only two engines can create: required with two, reported with one
  function automatic void e2_reached(string what, bit reached);
    if (EngineCount < 2) begin
      note($sformatf("%s: not reached, the two-engine situation needs two engines (%0d built)",
                     what, EngineCount));
    end else begin
      expect_true($sformatf("%s: reached", what), reached);
    end
  endfunction

  function automatic void e2_check_probes();
    if (EngineCount > 1) begin
      expect_equal("engine probes attached", engine_probes, EngineCount);
    end else if (!e2_probed()) begin
      note("no gal_engine in this build: the handshake checks are skipped");
    end
  endfunction

  // numbers of a search in hypothesis order, each mapped to its candidate
  function automatic void e2_hyp_cands(cand_t cands[$], srch_param_t param, ref int hyp_cand[$]);
    bit seen[int];
    int sizes[$];
    hyp_cand.delete();
    sizes.push_back(param.a);
    if (param.size1 != 0) sizes.push_back(param.size1);
    foreach (cands[c]) begin
      foreach (sizes[s]) begin
        int key = (cands[c].start * 32 + cands[c].agg_level) * 256 + sizes[s];
        if (sizes[s] + int'(DciCrcW) > int'(CceLlrs) * cands[c].agg_level) continue;
        if (seen.exists(key)) continue;
        seen[key] = 1'b1;
        hyp_cand.push_back(c);
      end
    end
  endfunction

  function automatic longint unsigned first_write(addr_t lo, addr_t hi);
    foreach (write_log[i]) begin
      if (write_log[i].lo <= hi && write_log[i].hi >= lo) return write_log[i].aw_cycle;
    end
    return 0;
  endfunction

  function automatic int cpl_index(logic [31:0] tag);
    foreach (cpl_seen[i]) begin
      if (cpl_seen[i].tag == tag) return i;
    end
    return -1;
  endfunction

  // hit writes go out in address order, and a hit only after the verdicts of every number of
  // its own and earlier candidates
  function automatic void e2_check_hit_order(string who, job_t job, cand_t cands[$],
                                             srch_param_t param, e2_mark_t mark, bit complete);
    int hyp_cand[$];
    int index = cpl_index(job.tag);
    int written;
    int first_tag = -1;
    longint unsigned last_aw = 0;
    addr_t last_lo = 0;
    if (index < 0) return;
    written = int'(cpl_seen[index].hit_count);

    foreach (write_log[i]) begin
      if (write_log[i].lo >= job.data_lo &&
          write_log[i].lo < job.data_lo + addr_t'(cands.size() * HitBytes)) begin
        expect_true($sformatf("%s: hit write at 0x%0h (cycle %0d) after the one at 0x%0h (cycle %0d)",
                              who, write_log[i].lo, write_log[i].aw_cycle, last_lo, last_aw),
                    write_log[i].lo > last_lo || last_aw == 0);
        last_aw = write_log[i].aw_cycle;
        last_lo = write_log[i].lo;
      end
    end
    if (!e2_probed()) return;

    e2_scan(mark, cycle, 1'b1);
    e2_hyp_cands(cands, param, hyp_cand);
    expect_equal($sformatf("%s: numbers without a verdict", who), e2_in_flight.size(), 0);
    if (complete) begin
      expect_equal($sformatf("%s: decodes started", who), e2_starts, hyp_cand.size());
    end
    expect_true($sformatf("%s: at most %0d numbers outstanding (%0d seen)", who, VerdictSlots,
                          e2_outstanding_max), e2_outstanding_max <= int'(VerdictSlots));
    if (EngineCount == 1) begin
      expect_equal($sformatf("%s: verdicts ahead of an older number on one engine", who),
                   e2_verdicts_early, 0);
    end
    if (!complete) return;

    foreach (e2_start_cycle[tag]) begin
      if (!e2_start_cycle.exists((tag - 1) & 255)) begin
        expect_true($sformatf("%s: one first number (%0d and %0d)", who, first_tag, tag),
                    first_tag < 0);
        first_tag = tag;
      end
    end
    if (first_tag < 0) return;
    for (int h = 0; h < written && h < cands.size(); h++) begin
      gal_hit_t hit = hit_load(job.data_lo + addr_t'(h * HitBytes));
      longint unsigned aw = first_write(job.data_lo + addr_t'(h * HitBytes),
                                        job.data_lo + addr_t'(h * HitBytes + HitBytes - 1));
      foreach (hyp_cand[k]) begin
        int tag = (first_tag + k) & 255;
        if (hyp_cand[k] > int'(hit.cand_index)) break;
        checks++;
        if (!e2_verdict_cycle.exists(tag) || e2_verdict_cycle[tag] >= aw) begin
          fail($sformatf("%s: hit %0d (candidate %0d) written at %0d, number %0d of candidate %0d has its verdict at %0d",
                         who, h, hit.cand_index, aw, tag, hyp_cand[k],
                         e2_verdict_cycle.exists(tag) ? e2_verdict_cycle[tag] : 0));
        end
      end
    end
  endfunction

  // stimulus
  task automatic e2_start(bit random_bus);
    search_start(random_bus);
    srch_load("search_dci.txt");
    e2_check_probes();
  endtask

  function automatic logic [RntiMax-1:0][RntiW-1:0] e2_rnti();
    return srch_dci[0].rnti;
  endfunction

  // a long N = 512 decode at AL16 followed by short AL1 decodes of the same size, the DCIs of
  // the short ones on alternate candidates from the first
  task automatic e2_long_short(input int ring, input int a, input int short_count,
                               input real long_db, output job_t job, output cand_t cands[$],
                               output srch_param_t param, output region_t region);
    region = region_noise(32);
    cands.delete();
    cands.push_back(cand_t'{16, 16});
    void'(srch_plant(region, cands[0], a, long_db));
    for (int c = 0; c < short_count; c++) begin
      cands.push_back(cand_t'{c, 1});
      if (c % 2 == 0) void'(srch_plant(region, cands[c + 1], a, 8.0));
    end
    param = srch_param(a, 0, 3, RntiMax, e2_rnti());
    submit_search(ring, region, cands, param, job);
  endtask

  // sizes 8 and 140: the second number is the longest code (N = 512, K = 164) on engine 1, and
  // 140 is skipped at AL1, so every later number is a short N = 128 decode. Most of those carry
  // noise, which ends them early, because a DCI decode at AL1 runs too long for one engine to
  // pass seven of them while the other decodes the long code.
  // Numbers go to the engine with fewer outstanding, so some short ones wait on engine 1 behind
  // the long decode. With DCIs on candidates 3 and 8 only, their hits mostly come after the long
  // decode, so a stop or reset that needs a hit waiting in the store plants a DCI on every other
  // short candidate instead.
  task automatic e2_fill_store(input int ring, input int short_count, input bit dci_every_other,
                               output job_t job, output cand_t cands[$], output srch_param_t param,
                               output region_t region);
    region = region_noise(32);
    cands.delete();
    cands.push_back(cand_t'{16, 16});
    void'(srch_plant(region, cands[0], 140, 6.0));
    for (int c = 0; c < short_count; c++) begin
      bit dci = dci_every_other ? c % 2 == 0 : c == 2 || c == 7;
      cands.push_back(cand_t'{c, 1});
      if (dci) void'(srch_plant(region, cands[c + 1], 8, 8.0));
    end
    param = srch_param(8, 140, 3, RntiMax, e2_rnti());
    submit_search(ring, region, cands, param, job);
  endtask

  // first gather read of each candidate, in cycles from a start
  function automatic string gather_starts(region_t region, cand_t cands[$], longint unsigned since);
    string text = "";
    foreach (cands[c]) begin
      addr_t lo = region.base + addr_t'(cands[c].start * CceBytes);
      addr_t hi = lo + addr_t'(cands[c].agg_level * CceBytes - 1);
      longint unsigned first = 0;
      foreach (read_log[i]) begin
        if (read_log[i].cycle > since && read_log[i].lo <= hi && read_log[i].hi >= lo) begin
          first = read_log[i].cycle;
          break;
        end
      end
      text = {text, $sformatf(" %0d", first == 0 ? -1 : longint'(first - since))};
    end
    return text;
  endfunction

  task automatic test_engine2_hit_order();
    int early_hits = 0;
    int full_store = 0;
    int max_seen = 0;
    e2_start(1'b0);
    for (int round = 0; round < 6; round++) begin
      job_t job;
      cand_t cands[$];
      srch_param_t param;
      region_t region;
      e2_mark_t mark;
      int first = cpl_seen.size();
      bit store_round = round % 2 == 1;
      string who = $sformatf("round %0d (%s, %s bus)", round,
                             store_round ? "sizes 8 and 140" : "size 20",
                             round < 2 ? "ideal" : "random");
      if (round == 2) bus_random();
      wait_cycles(20);
      mark = e2_mark();
      if (store_round) begin
        e2_fill_store(round % RingCount, 12, 1'b0, job, cands, param, region);
      end else begin
        e2_long_short(round % RingCount, 20, 6, 6.0, job, cands, param, region);
      end
      expect_true($sformatf("%s: the reference has hits after the first candidate", who),
                  srch_hits[job.case_index].size() >= 2);
      host_drain(400_000);
      expect_equal($sformatf("%s: completions of the search", who), cpl_count(job.tag), 1);
      expect_equal($sformatf("%s: completions", who), cpl_seen.size(), first + 1);
      e2_check_hit_order(who, job, cands, param, mark, 1'b1);
      e2_trace(who, mark);
      note($sformatf("%s: gathers begin at%s cycles, %0d cycles in the completion", who,
                     gather_starts(region, cands, mark.cycle),
                     cpl_seen[cpl_seen.size() - 1].cycles));
      if (e2_probed()) begin
        note($sformatf("%s: %0d decodes on engines 0x%0h, %0d verdicts ahead of an older number (%0d hits), at most %0d numbers outstanding",
                       who, e2_starts, e2_engine_mask, e2_verdicts_early, e2_hits_early,
                       e2_outstanding_max));
        early_hits += e2_hits_early;
        if (e2_outstanding_max >= int'(VerdictSlots)) full_store++;
        if (e2_outstanding_max > max_seen) max_seen = e2_outstanding_max;
      end
    end
    e2_reached("a later candidate's hit decided while an earlier decode runs", early_hits > 0);
    e2_reached($sformatf("%0d numbers outstanding (at most %0d seen)", VerdictSlots, max_seen),
               full_store > 0);
    expect_idle(5000);
  endtask

  // both sizes of one candidate, and nested candidates whose decodes finish out of order
  task automatic test_engine2_two_sizes();
    dec_case_t twins[$];
    int split_pairs = 0;
    int ties = 0;
    int unequal = 0;
    int nested_early = 0;
    e2_start(1'b1);
    void'(load_decode_cases("search_twin.txt"));
    twins = dec_cases;
    expect_true("twin cases come in pairs", twins.size() >= 2 && twins.size() % 2 == 0);

    // both sizes pass, at 20 dB and at 0 dB. One codeword serves both sizes, so their metrics
    // tie and the first size must be chosen.
    for (int pair = 0; pair + 1 < twins.size(); pair += 2) begin
      for (int snr = 0; snr < 2; snr++) begin
        region_t region = region_noise(32);
        cand_t cands[$];
        srch_param_t param;
        dec_expect_t verdict[2];
        e2_mark_t mark;
        job_t job;
        string who = $sformatf("sizes %0d and %0d at %0d dB", twins[pair].a, twins[pair + 1].a,
                               snr == 0 ? 20 : 0);
        cands.push_back(cand_t'{16, 16});
        region_plant(region, 16, 16, twins[pair].code, snr == 0 ? 20.0 : 0.0);
        param = srch_param(twins[pair].a, twins[pair + 1].a, 3, twins[pair].rnti_count,
                           twins[pair].rnti);
        for (int s = 0; s < 2; s++) begin
          verdict[s] = srch_verdict(region, cands[0], twins[pair + s].a, param);
          expect_true($sformatf("%s: size %0d passes in the model", who, twins[pair + s].a),
                      verdict[s].hit);
        end
        ties += verdict[0].abs_metric == verdict[1].abs_metric;
        unequal += verdict[0].abs_metric != verdict[1].abs_metric;
        note($sformatf("%s: metrics %0d and %0d", who, verdict[0].abs_metric,
                       verdict[1].abs_metric));
        mark = e2_mark();
        submit_search(pair / 2 % RingCount, region, cands, param, job);
        expect_equal({who, ": reference hits"}, srch_hits[job.case_index].size(), 1);
        host_drain(200_000);
        expect_equal({who, ": completions of the search"}, cpl_count(job.tag), 1);
        e2_check_hit_order(who, job, cands, param, mark, 1'b1);
        if (e2_probed() && e2_engine_mask == 3) split_pairs++;
      end
    end
    expect_true($sformatf("twin metrics tie in %0d jobs, so the first size is chosen", ties),
                ties > 0);
    note($sformatf("twin metrics differ in %0d jobs", unequal));

    // one size passes
    for (int round = 0; round < 4; round++) begin
      region_t region = region_noise(32);
      cand_t cands[$];
      srch_param_t param;
      logic [RntiMax-1:0][RntiW-1:0] rnti = '0;
      e2_mark_t mark;
      job_t job;
      int dci;
      int level = (round < 2) ? 8 : 16;
      string who = $sformatf("one size passing, level %0d, %s", level,
                             round % 2 == 0 ? "first" : "second");
      cands.push_back(cand_t'{16, level});
      dci = srch_plant(region, cands[0], 40, 4.0);
      rnti[0] = srch_dci_rnti(dci);
      param = round % 2 == 0 ? srch_param(40, 57, 3, 1, rnti) : srch_param(57, 40, 3, 1, rnti);
      mark = e2_mark();
      submit_search(round % RingCount, region, cands, param, job);
      expect_equal({who, ": reference hits"}, srch_hits[job.case_index].size(), 1);
      host_drain(200_000);
      expect_equal({who, ": completions of the search"}, cpl_count(job.tag), 1);
      e2_check_hit_order(who, job, cands, param, mark, 1'b1);
      if (e2_probed() && e2_engine_mask == 3) split_pairs++;
    end

    // a long decode on engine 0 holds the AL8 candidate behind it, while engine 1 decodes the
    // AL16 candidate nested over it
    for (int round = 0; round < 4; round++) begin
      region_t region = region_noise(40);
      cand_t cands[$];
      srch_param_t param;
      e2_mark_t mark;
      job_t job;
      int at_zero = 0;
      int a = (round < 2) ? 40 : 57;
      string who = $sformatf("nested round %0d", round);
      cands.push_back(cand_t'{16, 16});
      cands.push_back(cand_t'{32, 1});
      cands.push_back(cand_t'{0, 8});
      cands.push_back(cand_t'{0, 16});
      void'(srch_plant(region, cands[3], a, round % 2 == 0 ? 4.0 : 8.0));
      void'(srch_plant(region, cands[0], a, 6.0));
      param = srch_param(a, 0, 3, RntiMax, e2_rnti());
      mark = e2_mark();
      submit_search(round % RingCount, region, cands, param, job);
      foreach (srch_hits[job.case_index][h]) at_zero += srch_hits[job.case_index][h].start_cce == 0;
      expect_equal({who, ": reference hits at cce 0"}, at_zero, 1);
      host_drain(200_000);
      expect_equal({who, ": completions of the search"}, cpl_count(job.tag), 1);
      e2_check_hit_order(who, job, cands, param, mark, 1'b1);
      if (e2_probed()) begin
        int first_tag = e2_first_tag();
        if (first_tag >= 0 && e2_verdict_cycle.exists((first_tag + 2) & 255) &&
            e2_verdict_cycle.exists((first_tag + 3) & 255) &&
            e2_verdict_cycle[(first_tag + 3) & 255] < e2_verdict_cycle[(first_tag + 2) & 255]) begin
          nested_early++;
        end
      end
    end
    e2_reached("the two sizes of a candidate on different engines", split_pairs > 0);
    e2_reached("the AL16 candidate's verdict ahead of the nested AL8 one's", nested_early > 0);
    note($sformatf("%0d jobs with both engines used, %0d nested rounds out of order",
                   split_pairs, nested_early));
    expect_idle(5000);
  endtask

  // abort and gather error with both engines running, a hit waiting and a pair loaded
  task automatic test_engine2_stop();
    logic [31:0] value;
    e2_start(1'b0);
    for (int round = 0; round < 4; round++) begin
      job_t job;
      cand_t cands[$];
      srch_param_t param;
      region_t region;
      e2_mark_t mark;
      longint unsigned stop_cycle;
      bit gather_error = round % 2 == 1;
      bit situation;
      bit first_open = 1'b0;
      int first = cpl_seen.size();
      int index;
      int ring = 2;
      string who = $sformatf("%s round %0d", gather_error ? "gather error" : "abort", round);
      if (round >= 2) bus_random();
      wait_cycles(20);
      mark = e2_mark();
      rd_err_cycle = 0;
      err_clear();
      if (gather_error) begin
        // the first beat of candidate 5, an AL1 candidate at cce 4, gathered while the long
        // second number decodes
        region = region_noise(32);
        cands.delete();
        cands.push_back(cand_t'{16, 16});
        void'(srch_plant(region, cands[0], 140, 6.0));
        for (int c = 0; c < 12; c++) begin
          cands.push_back(cand_t'{c, 1});
          if (c % 2 == 0) void'(srch_plant(region, cands[c + 1], 8, 8.0));
        end
        err_add_range(region.base + addr_t'(4 * CceBytes), AxiBeatBytes, 1'b0,
                      round == 1 ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
        param = srch_param(8, 140, 3, RntiMax, e2_rnti());
        submit_search(ring, region, cands, param, job);
        job_table[job_key(job.ring, job.slot)].status = STATUS_BUS_ERR;
        job_table[job_key(job.ring, job.slot)].hits = ExpectAny;
        wait_for("gather error response", 1, region.base + addr_t'(4 * CceBytes),
                 region.base + addr_t'(4 * CceBytes + AxiBeatBytes - 1), 40000);
        stop_cycle = rd_err_cycle;
      end else begin
        e2_fill_store(ring, 12, 1'b1, job, cands, param, region);
        job_table[job_key(job.ring, job.slot)].status = STATUS_ABORTED;
        job_table[job_key(job.ring, job.slot)].hits = ExpectAny;
        if (EngineCount > 1) begin
          longint unsigned wait_start = cycle;
          do begin
            @(negedge clk);
            e2_scan(mark, cycle, 1'b0);
          end while (!(e2_busy_mask == 3 && e2_hit_waiting && e2_loaded_idle) &&
                     cpl_count(job.tag) == 0 && cycle - wait_start < 40000);
        end else begin
          wait_for("gather of candidate 3", 1, region.base + addr_t'(2 * CceBytes),
                   region.base + addr_t'(2 * CceBytes + 15), 40000);
          wait_cycles(20);
        end
        reg_write(ring_reg(ring, OffsetRingCtrl), 32'h3);
        stop_cycle = cycle;
      end

      // the state of the engines when the stop was taken
      e2_scan(mark, stop_cycle, 1'b0);
      situation = e2_probed() && e2_busy_mask == 3 && e2_hit_waiting && e2_loaded_idle;
      note($sformatf("%s: stop at %0d, engines busy 0x%0h, hit waiting %0d, a number filled and not started %0d",
                     who, stop_cycle, e2_busy_mask, e2_hit_waiting, e2_loaded_idle));
      e2_reached({who, ": both engines running, a later hit waiting and a pair filled"}, situation);

      host_drain(400_000);
      err_clear();
      e2_trace(who, mark);
      index = cpl_index(job.tag);
      expect_equal($sformatf("%s: completions of the search", who), cpl_count(job.tag), 1);
      expect_equal($sformatf("%s: completions", who), cpl_seen.size(), first + 1);
      if (gather_error) expect_true($sformatf("%s: error response given", who), rd_err_cycle != 0);
      expect_equal($sformatf("%s: hit writes issued after the stop", who),
                   hit_writes_after(job.data_lo, cands.size() * HitBytes, stop_cycle + 16), 0);

      // with a number of the first candidate still open at the stop nothing may be committed, so
      // nothing is written
      if (e2_probed()) begin
        int first_tag;
        e2_scan(mark, cycle, 1'b0);
        first_tag = e2_first_tag();
        for (int k = 0; k < 2 && first_tag >= 0; k++) begin
          int tag = (first_tag + k) & 255;
          if (e2_verdict_cycle.exists(tag) && e2_verdict_cycle[tag] <= stop_cycle) continue;
          first_open = 1'b1;
        end
      end
      if (situation && first_open && index >= 0) begin
        expect_equal($sformatf("%s: hits counted with the first candidate undecided", who),
                     cpl_seen[index].hit_count, 0);
        expect_equal($sformatf("%s: hit writes with the first candidate undecided", who),
                     hit_writes_after(job.data_lo, cands.size() * HitBytes, 0), 0);
      end
      if (e2_probed()) begin
        e2_scan(mark, cycle, 1'b1);
        expect_equal($sformatf("%s: started decodes without a verdict", who), e2_in_flight.size(), 0);
      end
      reg_read(ring_reg(ring, OffsetRingCtrl), value);
      expect_equal($sformatf("%s: RING_CTRL(2) after the stop", who), value, 32'h1);

      // a decode and a search that must be exact, and nothing more in the stopped job's buffer
      after_error_jobs(who);
      if (index >= 0) begin
        expect_equal($sformatf("%s: writes to the stopped job's hit buffer after its completion", who),
                     hit_writes_after(job.data_lo, cands.size() * HitBytes, cpl_seen_cycle[index]), 0);
      end
    end
    expect_idle(5000);
  endtask

  // reset under a two-engine search, an access in the first cycle after it, then a clean search
  task automatic test_engine2_reset();
    e2_start(1'b1);
    for (int round = 0; round < 3; round++) begin
      job_t job;
      job_t next;
      cand_t cands[$];
      cand_t next_cands[$];
      srch_param_t param;
      srch_param_t next_param;
      region_t region;
      region_t next_region;
      longint unsigned reset_cycle;
      e2_mark_t mark;
      logic [31:0] value;
      logic [1:0] resp;
      addr_t old_lo = alloc_next;
      addr_t old_hi;
      string who = $sformatf("reset round %0d", round);
      wait_cycles(20);
      mark = e2_mark();
      if (round == 1) begin
        e2_long_short(round, 20, 6, 6.0, job, cands, param, region);
      end else begin
        e2_fill_store(round, 12, round == 0, job, cands, param, region);
      end
      old_hi = alloc_next;
      if (EngineCount > 1 && round < 2) begin
        longint unsigned wait_start = cycle;
        do begin
          @(negedge clk);
          e2_scan(mark, cycle, 1'b0);
        end while (!(e2_busy_mask == 3 && (round == 1 || e2_hit_waiting)) &&
                   cpl_count(job.tag) == 0 && cycle - wait_start < 40000);
        e2_reached({who, ": both engines decoding at the reset"}, e2_busy_mask == 3);
      end else begin
        wait_for("gather of candidate 2", 1, region.base + addr_t'(CceBytes),
                 region.base + addr_t'(CceBytes + 15), 40000);
        wait_cycles(urange(10, 300));
      end

      e2_trace(who, mark);
      reset_pulse(urange(1, 5), reset_cycle);
      lite_busy = 1'b1;
      if (round % 2 == 0) begin
        lite_read_raw(OffsetJobsDone, 0, value, resp);
        expect_equal({who, ": JOBS_DONE read in the first cycle after reset"}, value, 0);
        expect_equal({who, ": response of that read"}, resp, AXI_RESP_OKAY);
      end else begin
        lite_write_raw(OffsetCoalTimer, 32'h0000_1234, 4'hF, 0, resp);
        expect_equal({who, ": write response in the first cycle after reset"}, resp,
                     AXI_RESP_OKAY);
      end
      lite_busy = 1'b0;
      if (round % 2 == 1) begin
        reg_read(OffsetCoalTimer, value);
        expect_equal({who, ": COAL_TIMER written in the first cycle after reset"}, value,
                     32'h0000_1234);
        reg_write(OffsetCoalTimer, 32'h0);
      end
      reg_read(OffsetStatus, value);
      expect_equal({who, ": STATUS after the reset (IDLE only)"}, value, 32'h8);
      host_model_clear();

      // a search that must complete exactly, with none of the old job's traffic
      host_setup(3, 6, 1'b1);
      start_service(1'b1);
      mark = e2_mark();
      e2_fill_store(round % RingCount, 12, 1'b0, next, next_cands, next_param, next_region);
      host_drain(400_000);
      expect_equal({who, ": completions after the reset"}, cpl_seen.size(), 1);
      expect_equal({who, ": completions of the search after the reset"}, cpl_count(next.tag), 1);
      e2_check_hit_order({who, ", search after the reset"}, next, next_cands, next_param, mark,
                         1'b1);
      check_no_access(old_lo, old_hi, reset_cycle, $sformatf("the search of %s", who));
    end
    expect_idle(5000);
  endtask

  // list sizes per job, a DECODE behind a SEARCH, and ENCODE jobs beside a search of many codes
  task automatic test_engine2_mixed_jobs();
    int list_order[4] = '{3, 0, 2, 1};
    dec_case_t decodes[$];
    e2_start(1'b1);
    void'(load_decode_cases("decode_clean.txt"));
    decodes = dec_cases;
    void'(load_encode_cases("encode_grid.txt"));

    // a DECODE right behind a two-engine search on the same ring and on another
    for (int round = 0; round < 2; round++) begin
      job_t job;
      job_t decode;
      cand_t cands[$];
      srch_param_t param;
      region_t region;
      e2_mark_t mark;
      byte llr[EMax];
      dec_case_t item = decodes[round];
      int first = cpl_seen.size();
      mark = e2_mark();
      e2_long_short(0, 20, 6, 6.0, job, cands, param, region);
      demap(item.code, item.e, LlrAwgn, 0.8, 10.0, llr);
      submit_decode_llr(round == 0 ? 0 : 1, item, item.list_log2, llr,
                        llr_buffer(llr, item.e, 1'b0), STATUS_OK, ExpectAny, decode);
      host_drain(400_000);
      expect_equal($sformatf("decode behind a search, round %0d: completions", round),
                   cpl_seen.size(), first + 2);
      expect_equal($sformatf("decode behind a search, round %0d: completions of the search", round),
                   cpl_count(job.tag), 1);
      expect_equal($sformatf("decode behind a search, round %0d: completions of the decode", round),
                   cpl_count(decode.tag), 1);
      e2_check_hit_order($sformatf("search ahead of a decode, round %0d", round), job, cands,
                         param, mark, 1'b0);
    end

    // consecutive jobs with L = 8, 1, 4 and 2, searches and decodes alternating on one ring
    for (int round = 0; round < 2; round++) begin
      int first = cpl_seen.size();
      for (int j = 0; j < 4; j++) begin
        job_t job;
        int list_log2 = list_order[j];
        if ((j + round) % 2 == 0) begin
          region_t region = region_noise(32);
          cand_t cands[$];
          srch_param_t param;
          cands.push_back(cand_t'{16, 16});
          cands.push_back(cand_t'{0, 1});
          cands.push_back(cand_t'{4, 4});
          cands.push_back(cand_t'{8, 8});
          cands.push_back(cand_t'{2, 2});
          foreach (cands[c]) begin
            if (c % 2 == 0) void'(srch_plant(region, cands[c], 40, 6.0));
          end
          param = srch_param(40, 57, list_log2, RntiMax, e2_rnti());
          submit_search(1, region, cands, param, job);
        end else begin
          byte llr[EMax];
          dec_case_t item = decodes[(4 * round + j) % decodes.size()];
          demap(item.code, item.e, LlrAwgn, 0.7, 10.0, llr);
          submit_decode_llr(1, item, list_log2, llr, llr_buffer(llr, item.e, 1'b0), STATUS_OK,
                            ExpectAny, job);
        end
      end
      host_drain(800_000);
      expect_equal($sformatf("jobs with L = 8, 1, 4 and 2, round %0d: completions", round),
                   cpl_seen.size(), first + 4);
    end

    // every hypothesis of this search needs a build of its own code, and the encodes ask
    // gal_cons for masks while the engines wait for them
    for (int round = 0; round < 2; round++) begin
      job_t job;
      job_t encodes[$];
      region_t region = region_noise(48);
      cand_t cands[$];
      srch_param_t param;
      int first = cpl_seen.size();
      for (int c = 0; c < 10; c++) begin
        int level = 1 << (c % 5);
        cands.push_back(cand_t'{(c * 5) % (48 - level + 1), level});
      end
      void'(srch_plant(region, cands[4], 41, 6.0));
      void'(srch_plant(region, cands[7], 70, 6.0));
      param = srch_param(41, 70, 3 - round, RntiMax, e2_rnti());
      submit_search(0, region, cands, param, job);
      for (int e = 0; e < 3; e++) begin
        job_t encode;
        submit_encode_at(2 + e % 2, enc_cases[(3 * round + e) % enc_cases.size()], 1'b0, encode);
        encodes.push_back(encode);
      end
      host_drain(800_000);
      expect_equal($sformatf("search beside encodes, round %0d: completions", round),
                   cpl_seen.size(), first + 4);
      expect_equal($sformatf("search beside encodes, round %0d: completions of the search", round),
                   cpl_count(job.tag), 1);
      foreach (encodes[e]) begin
        expect_equal($sformatf("search beside encodes, round %0d: completions of encode %0d", round, e),
                     cpl_count(encodes[e].tag), 1);
      end
    end
    note($sformatf("%0d jobs, %0d model decodes for the searches", jobs_completed, srch_decodes));
    expect_idle(5000);
  endtask
