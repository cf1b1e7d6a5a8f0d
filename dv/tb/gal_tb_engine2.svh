  // filled handshakes of the front end, probed in gal_top as the hypothesis decode times are
  typedef struct {
    int tag;
    longint unsigned cycle;
  } filled_event_t;

  filled_event_t e2_filled[$];
  filled_event_t e2_built[$];

  always @(posedge clk) begin
    if (rst_n && u_dut.rrec_srch_filled_valid && u_dut.srch_rrec_filled_ready) begin
      e2_filled.push_back(filled_event_t'{int'(u_dut.rrec_srch_filled.tag), cycle});
    end
    if (rst_n && u_dut.cons_srch_built_valid && u_dut.srch_cons_built_ready) begin
      e2_built.push_back(filled_event_t'{int'(u_dut.cons_srch_built.tag), cycle});
    end
  end

  // cycles in which an ENCODE job holds gal_cons, from its mask request to its last mask beat,
  // while every list engine is idle with a build of one of its pairs offered or taken
  logic e2_enc_hold;
  logic [EngineCount-1:0] e2_running;
  logic [SrchPairs-1:0] e2_build_due;
  int e2_cons_waits;
  int e2_cons_wait_cycles;
  int e2_enc_hold_cycles;
  int e2_build_wait_cycles;
  bit e2_cons_waiting;
  longint unsigned e2_build_takes[$];
  longint unsigned e2_mask_takes[$];
  longint unsigned e2_cons_wait_starts[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_enc_hold = 1'b0;
      e2_running = '0;
      e2_build_due = '0;
      e2_cons_waiting = 1'b0;
    end else begin
      // static variables of the block, so they are set here and not where declared
      bit all_waiting;
      bit due;
      all_waiting = 1'b1;
      for (int e = 0; e < EngineCount; e++) begin
        due = 1'b0;
        for (int b = 0; b < PairsPerEngine; b++) due |= e2_build_due[PairsPerEngine * e + b];
        all_waiting &= !e2_running[e] && due;
      end
      e2_build_wait_cycles += all_waiting;
      e2_enc_hold_cycles += e2_enc_hold;
      all_waiting &= e2_enc_hold;
      if (all_waiting && !e2_cons_waiting) begin
        e2_cons_waits++;
        e2_cons_wait_starts.push_back(cycle);
      end
      e2_cons_wait_cycles += all_waiting;
      e2_cons_waiting = all_waiting;

      if (u_dut.enc_cons_req_valid && u_dut.cons_enc_req_ready) begin
        e2_enc_hold = 1'b1;
        e2_mask_takes.push_back(cycle);
      end
      if (u_dut.srch_cons_build_valid && u_dut.cons_srch_build_ready) begin
        e2_build_takes.push_back(cycle);
      end
      if (u_dut.cons_enc_mask_valid && u_dut.enc_cons_mask_ready && u_dut.cons_enc_mask.last) begin
        e2_enc_hold = 1'b0;
      end
      for (int e = 0; e < EngineCount; e++) begin
        if (u_dut.srch_tree_start_valid[e] && u_dut.tree_srch_start_ready[e]) e2_running[e] = 1'b1;
        if (u_dut.tree_srch_end_valid[e]) e2_running[e] = 1'b0;
      end
      if (u_dut.srch_cons_build_valid) e2_build_due[u_dut.srch_cons_build.buffer] = 1'b1;
      if (u_dut.cons_srch_built_valid && u_dut.srch_cons_built_ready) begin
        e2_build_due[u_dut.cons_srch_built.buffer] = 1'b0;
      end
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
    int built;
    longint unsigned cycle;
  } e2_mark_t;

  function automatic e2_mark_t e2_mark();
    return e2_mark_t'{engine_events.size(), e2_filled.size(), e2_built.size(), cycle};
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
    // a number is loaded once its llrs are filled and its schedule is built
    for (int i = mark.filled; i < e2_filled.size(); i++) begin
      bit built = 1'b0;
      int tag = e2_filled[i].tag;
      if (e2_filled[i].cycle > last_cycle) continue;
      for (int j = mark.built; j < e2_built.size(); j++) begin
        built |= e2_built[j].tag == tag && e2_built[j].cycle <= last_cycle;
      end
      if (built && !e2_start_cycle.exists(tag) && !e2_verdict_cycle.exists(tag)) begin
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

  // runs of a full verdict store since a mark in which the number after the eight held is one
  // of the job's own, so that hypothesis could not be assigned until an entry left
  function automatic int e2_held_ninth(string who, e2_mark_t mark, int first_tag, int hyp_count);
    int held = 0;
    foreach (store_full_spans[i]) begin
      store_full_t span = store_full_spans[i];
      int ninth = (span.oldest_tag + int'(VerdictSlots)) & 255;
      if (span.first_cycle < mark.cycle || first_tag < 0) continue;
      if (tag_distance(span.oldest_tag, first_tag) >= hyp_count) continue;
      if (tag_distance(ninth, first_tag) >= hyp_count) continue;
      expect_equal($sformatf("%s: number assigned after the full store from %0d to %0d", who,
                             span.first_cycle, span.last_cycle), span.next_tag, ninth);
      expect_true($sformatf("%s: number %0d assigned at %0d, after the store was full up to %0d",
                            who, ninth, span.next_cycle, span.last_cycle),
                  span.next_cycle > span.last_cycle);
      note($sformatf("%s: store full from %0d to %0d with numbers %0d to %0d, %0d verdicts in, number %0d held until %0d",
                     who, span.first_cycle, span.last_cycle, span.oldest_tag,
                     (span.oldest_tag + int'(VerdictSlots) - 1) & 255, span.verdicts_in, ninth,
                     span.next_cycle));
      held++;
    end
    return held;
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
    int held_rounds = 0;
    int max_seen = 0;
    e2_start(1'b0);
    if (EngineCount > 1) begin
      expect_equal("verdict store probes attached", store_probes, 1);
    end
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
        if (e2_outstanding_max > max_seen) max_seen = e2_outstanding_max;
        begin
          int hyp_cand[$];
          e2_hyp_cands(cands, param, hyp_cand);
          held_rounds += e2_held_ninth(who, mark, e2_first_tag(), hyp_cand.size()) > 0;
        end
      end
    end
    e2_reached("a later candidate's hit decided while an earlier decode runs", early_hits > 0);
    expect_equal("cycles with a full verdict store and room given", store_probe_faults, 0);
    e2_reached($sformatf("a ninth number held back by %0d entries in use in the verdict store (%0d rounds, at most %0d numbers outstanding at the ports)",
                         VerdictSlots, held_rounds, max_seen), held_rounds > 0);
    expect_idle(5000);
  endtask

  // blends of a twin codeword with a codeword of one size, in percent of the differing LLRs
  // that favour the second codeword
  localparam int TwinDraws = 48;
  localparam int TwinShares[3] = '{60, 70, 55};

  // a planted codeword of the twin's size and level under one of the job's RNTIs
  function automatic int twin_other(dec_case_t twin, srch_param_t param);
    foreach (srch_dci[i]) begin
      if (srch_dci[i].a != twin.a || srch_dci[i].e != twin.e) continue;
      for (int r = 0; r < param.rnti_count; r++) begin
        if (srch_dci_rnti(i) == param.rnti[r]) return i;
      end
    end
    return -1;
  endfunction

  // both sizes of one candidate, and nested candidates whose decodes finish out of order
  task automatic test_engine2_two_sizes();
    dec_case_t twins[$];
    int split_pairs = 0;
    int split_ties = 0;
    int split_second = 0;
    int split_first = 0;
    int ties = 0;
    int unequal = 0;
    int nested_early = 0;
    e2_start(1'b1);
    void'(load_decode_cases("search_twin.txt"));
    twins = dec_cases;
    expect_true("twin cases come in pairs", twins.size() >= 2 && twins.size() % 2 == 0);

    // both sizes pass. The twin codeword at 20 dB gives both sizes the same path and metric, so
    // the first size must be written. A decoded twin always ties, so a strict winner needs a
    // second codeword that passes at one size only: where the two codewords differ, a share of
    // the LLRs favours that codeword and the rest the twin, weakly, so that one size decodes each
    // and the size of the other codeword has the lower metric.
    for (int pair = 0; pair + 1 < twins.size(); pair += 2) begin
      for (int kind = 0; kind < 3; kind++) begin
        region_t region = region_noise(32);
        cand_t cands[$];
        srch_param_t param;
        dec_expect_t verdict[2];
        e2_mark_t mark;
        job_t job;
        int index;
        int winner;
        int other = -1;
        int draws = 0;
        bit drawn = 1'b0;
        string who;
        cands.push_back(cand_t'{16, 16});
        param = srch_param(twins[pair].a, twins[pair + 1].a, 3, twins[pair].rnti_count,
                           twins[pair].rnti);
        if (kind == 0) begin
          who = $sformatf("sizes %0d and %0d, twin at 20 dB", twins[pair].a, twins[pair + 1].a);
          region_plant(region, 16, 16, twins[pair].code, 20.0);
          for (int s = 0; s < 2; s++) begin
            verdict[s] = srch_verdict(region, cands[0], twins[pair + s].a, param);
          end
        end else begin
          other = twin_other(twins[pair + 2 - kind], param);
          who = $sformatf("sizes %0d and %0d, twin blended with a size %0d codeword",
                          twins[pair].a, twins[pair + 1].a, twins[pair + 2 - kind].a);
          while (other >= 0 && !drawn && draws < TwinDraws) begin
            int share = TwinShares[draws % $size(TwinShares)];
            int faint = 1 + (draws / $size(TwinShares)) % 4;
            for (int i = 0; i < CceLlrs * 16; i++) begin
              bit bit_twin = twins[pair].code[i];
              bit bit_other = srch_dci[other].code[i];
              bit bit_used = bit_twin;
              int magnitude = 20;
              if (bit_twin != bit_other) begin
                bit_used = urange(1, 100) <= share ? bit_other : bit_twin;
                magnitude = faint;
              end
              region_put(region_llr_addr(region, 16, i), byte'(bit_used ? -magnitude : magnitude));
            end
            for (int s = 0; s < 2; s++) begin
              verdict[s] = srch_verdict(region, cands[0], twins[pair + s].a, param);
            end
            draws++;
            drawn = verdict[0].hit && verdict[1].hit &&
                (kind == 1 ? verdict[1].abs_metric < verdict[0].abs_metric :
                             verdict[0].abs_metric < verdict[1].abs_metric);
          end
          expect_true($sformatf("%s: a codeword of that size only under one of its RNTIs", who),
                      other >= 0);

          // some blends leave one size without a hit in every draw, and that job is left out
          if (!drawn) begin
            note($sformatf("%s: no blend of %0d passes both sizes with that size lower, left out",
                           who, draws));
            continue;
          end
        end
        for (int s = 0; s < 2; s++) begin
          expect_true($sformatf("%s: size %0d passes in the model", who, twins[pair + s].a),
                      verdict[s].hit);
        end
        winner = (verdict[1].hit && (!verdict[0].hit ||
                                     verdict[1].abs_metric < verdict[0].abs_metric)) ? 1 : 0;
        note($sformatf("%s: metrics %0d and %0d in the model after %0d draws, size %0d chosen",
                       who, verdict[0].abs_metric, verdict[1].abs_metric, draws,
                       twins[pair + winner].a));
        mark = e2_mark();
        submit_search(pair / 2 % RingCount, region, cands, param, job);
        expect_equal({who, ": reference hits"}, srch_hits[job.case_index].size(), 1);
        host_drain(200_000);
        expect_equal({who, ": completions of the search"}, cpl_count(job.tag), 1);
        e2_check_hit_order(who, job, cands, param, mark, 1'b1);

        // the record written is the one of the chosen size, with that size's metric
        index = cpl_index(job.tag);
        if (index >= 0 && cpl_seen[index].hit_count == 1) begin
          gal_hit_t hit = hit_load(job.data_lo);
          expect_equal({who, ": size of the hit written"}, hit.a_len, twins[pair + winner].a);
          expect_equal({who, ": metric of the hit written"}, hit.abs_metric,
                       verdict[winner].abs_metric);
        end else begin
          fail({who, ": no single hit record written"});
        end

        // the two numbers of the candidate on different engines
        if (e2_probed() && verdict[0].hit && verdict[1].hit) begin
          int first_tag = e2_first_tag();
          int second_tag = (first_tag + 1) & 255;
          if (first_tag >= 0 && e2_start_engine.exists(second_tag) &&
              e2_start_engine[first_tag] != e2_start_engine[second_tag]) begin
            if (verdict[0].abs_metric == verdict[1].abs_metric) split_ties++;
            else if (winner == 1) split_second++;
            else split_first++;
          end
        end
        ties += verdict[0].hit && verdict[1].hit && verdict[0].abs_metric == verdict[1].abs_metric;
        unequal += verdict[0].hit && verdict[1].hit && verdict[0].abs_metric != verdict[1].abs_metric;
      end
    end
    expect_true($sformatf("both sizes pass with equal metrics in %0d jobs", ties), ties > 0);
    expect_true($sformatf("both sizes pass with unequal metrics in %0d jobs", unequal), unequal > 0);
    e2_reached($sformatf("both sizes passing on different engines with equal metrics (%0d jobs)",
                         split_ties), split_ties > 0);
    e2_reached($sformatf("both sizes passing on different engines, the second size's metric lower (%0d jobs)",
                         split_second), split_second > 0);
    e2_reached($sformatf("both sizes passing on different engines, the first size's metric lower (%0d jobs)",
                         split_first), split_first > 0);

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
    e2_reached("one size passing, the two sizes on different engines", split_pairs > 0);
    e2_reached("the AL16 candidate's verdict ahead of the nested AL8 one's", nested_early > 0);
    note($sformatf("both sizes passing on different engines: %0d jobs with equal metrics, %0d with the second size lower, %0d with the first lower",
                   split_ties, split_second, split_first));
    note($sformatf("%0d jobs of one passing size with both engines used, %0d nested rounds out of order",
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
      int fail_cand = -1;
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
        begin
          int hyp_cand[$];
          e2_hyp_cands(cands, param, hyp_cand);
          foreach (hyp_cand[k]) begin
            cand_t cand = cands[hyp_cand[k]];
            if (fail_cand < 0 && cand.start <= 4 && cand.start + cand.agg_level > 4) begin
              fail_cand = hyp_cand[k];
            end
          end
        end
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
      note($sformatf("%s: stop at %0d, engines busy 0x%0h, hit waiting %0d, a number filled, built and not started %0d",
                     who, stop_cycle, e2_busy_mask, e2_hit_waiting, e2_loaded_idle));
      e2_reached({who, ": both engines running, a later hit waiting and a pair loaded"}, situation);

      host_drain(400_000);
      err_clear();
      e2_trace(who, mark);
      index = cpl_index(job.tag);
      expect_equal($sformatf("%s: completions of the search", who), cpl_count(job.tag), 1);
      expect_equal($sformatf("%s: completions", who), cpl_seen.size(), first + 1);
      if (gather_error) begin
        int written;
        expect_true($sformatf("%s: error response given", who), rd_err_cycle != 0);

        // the records are a prefix of the reference, all of candidates before the failing one
        written = stop_hits_written(who, job, srch_hits[job.case_index], cands.size(),
                                    cpl_write_cycle(first, job.submit_cycle));
        expect_true($sformatf("%s: candidate %0d gathers the failing block", who, fail_cand),
                    fail_cand > 0);
        for (int h = 0; h < written; h++) begin
          gal_hit_t seen = hit_load(job.data_lo + addr_t'(h * HitBytes));
          expect_true($sformatf("%s: hit %0d of candidate %0d, the error was on candidate %0d",
                                who, h, seen.cand_index, fail_cand),
                      int'(seen.cand_index) < fail_cand);
        end
        note($sformatf("%s: %0d hit records written ahead of failing candidate %0d", who, written,
                       fail_cand));
      end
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

  localparam int MixedEncodes = 6;
  localparam int MixedTries = 4;
  localparam int MixedLimit = 20_000;
  localparam int MixedLead = 5;

  // descriptor release to candidate list release, corrected after each try
  int mixed_offset = -6;

  function automatic bit mixed_read_issued(int from, addr_t addr);
    for (int i = from; i < read_log.size(); i++) begin
      if (read_log[i].lo <= addr && read_log[i].hi >= addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // list sizes per job, a DECODE behind a SEARCH, and ENCODE jobs beside a search of many codes
  task automatic test_engine2_mixed_jobs();
    int list_order[4] = '{3, 0, 2, 1};
    dec_case_t decodes[$];
    bus_cfg_t saved_bus;
    int longest = 0;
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

    // Both engines wait for builds together only while gal_cons makes the first builds of a
    // search, so the first encode's mask request must reach gal_cons after the search's first
    // build is taken and before the second is. The memory model holds the search's candidate
    // list and the encode's descriptor, and releases them an offset apart. A try that misses
    // the window is repeated with the offset corrected by the latencies it measured. The bus is
    // ideal here, because a random read latency moves both latencies by more than the window.
    // The held encode has the longest E of the grid, so that its masks hold gal_cons longest.
    saved_bus = bus_cfg;
    bus_ideal();
    for (int e = 0; e < enc_cases.size(); e++) begin
      if (enc_cases[e].e > enc_cases[longest].e) longest = e;
    end
    for (int round = 0; round < 2; round++) begin
      int waits = 0;
      int tries = 0;
      while (waits == 0 && tries < MixedTries) begin
        job_t job;
        job_t encodes[$];
        region_t region = region_noise(48);
        cand_t cands[$];
        srch_param_t param;
        e2_mark_t mark;
        addr_t list_addr;
        addr_t desc_addr;
        int reads = read_log.size();
        longint unsigned read_done;
        longint unsigned wait_start;
        longint unsigned list_released;
        longint unsigned desc_released;
        longint unsigned first_build = 0;
        longint unsigned mask_taken = 0;
        longint unsigned second_build = 0;
        string who = $sformatf("search beside encodes, round %0d, try %0d", round, tries);
        int first = cpl_seen.size();
        int builds = e2_build_takes.size();
        int masks = e2_mask_takes.size();
        int starts = e2_cons_wait_starts.size();
        int waited = e2_cons_wait_cycles;
        int held = e2_enc_hold_cycles;
        int idle = e2_build_wait_cycles;
        int offset = mixed_offset;
        waits = e2_cons_waits;
        for (int c = 0; c < 10; c++) begin
          int level = 1 << (c % 5);
          cands.push_back(cand_t'{(c * 5) % (48 - level + 1), level});
        end
        void'(srch_plant(region, cands[4], 41, 6.0));
        void'(srch_plant(region, cands[7], 70, 6.0));
        param = srch_param(41, 70, 3 - round, RntiMax, e2_rnti());
        mark = e2_mark();

        // both reads held
        list_addr = cand_list_store(cands);
        read_hold(list_addr, cands.size() * CandEntryBytes);
        submit_search_list(0, region, cands, param, list_addr, job);
        desc_read_wait(job, MixedLimit, read_done);
        expect_true({who, ": descriptor of the search read"}, read_done != 0);
        desc_addr = ring_base[2] + addr_t'(ring_tail[2] * DescBytes);
        read_hold(desc_addr, DescBytes);
        begin
          job_t encode;
          submit_encode_at(2, enc_cases[longest], 1'b0, encode);
          encodes.push_back(encode);
        end
        wait_start = cycle;
        while (!(mixed_read_issued(reads, list_addr) && mixed_read_issued(reads, desc_addr)) &&
               cycle - wait_start < MixedLimit) begin
          @(negedge clk);
        end
        expect_true({who, ": candidate list and encode descriptor read while held"},
                    mixed_read_issued(reads, list_addr) && mixed_read_issued(reads, desc_addr));

        // released an offset apart, the descriptor first when the offset is positive
        if (offset >= 0) begin
          read_release(desc_addr);
          desc_released = cycle;
          repeat (offset) @(negedge clk);
          read_release(list_addr);
          list_released = cycle;
        end else begin
          read_release(list_addr);
          list_released = cycle;
          repeat (-offset) @(negedge clk);
          read_release(desc_addr);
          desc_released = cycle;
        end

        // the other encodes follow its mask request on two rings, so that none of them comes
        // between the search's first builds
        wait_start = cycle;
        while (e2_mask_takes.size() == masks && cycle - wait_start < MixedLimit) @(negedge clk);
        for (int e = 1; e < MixedEncodes; e++) begin
          job_t encode;
          submit_encode_at(2 + e % 2,
                           enc_cases[(MixedEncodes * (2 * round + tries) + e) % enc_cases.size()],
                           1'b0, encode);
          encodes.push_back(encode);
        end
        host_drain(800_000);

        if (e2_build_takes.size() > builds) first_build = e2_build_takes[builds];
        if (e2_build_takes.size() > builds + 1) second_build = e2_build_takes[builds + 1];
        if (e2_mask_takes.size() > masks) mask_taken = e2_mask_takes[masks];
        waits = e2_cons_waits - waits;
        waited = e2_cons_wait_cycles - waited;
        held = e2_enc_hold_cycles - held;
        idle = e2_build_wait_cycles - idle;
        note($sformatf("%s: offset %0d, candidate list released at %0d, first build taken at %0d, second build taken at %0d, descriptor released at %0d, mask request taken at %0d",
                       who, offset, list_released, first_build, second_build, desc_released,
                       mask_taken));
        note($sformatf("%s: %0d times (%0d cycles, first at %0d) every engine idle with a build due while an encode held gal_cons, %0d cycles with every engine idle and a build due, %0d cycles of encodes holding gal_cons",
                       who, waits, waited,
                       e2_cons_wait_starts.size() > starts ? e2_cons_wait_starts[starts] : 0, idle,
                       held));
        expect_true({who, ": first build and mask request taken"},
                    first_build != 0 && mask_taken != 0);
        expect_equal({who, ": completions"}, cpl_seen.size(), first + MixedEncodes + 1);
        expect_equal({who, ": completions of the search"}, cpl_count(job.tag), 1);
        foreach (encodes[e]) begin
          expect_equal($sformatf("%s: completions of encode %0d", who, e),
                       cpl_count(encodes[e].tag), 1);
        end
        e2_check_hit_order(who, job, cands, param, mark, 1'b1);

        // aim the mask request MixedLead cycles after the first build is taken
        if (first_build != 0 && mask_taken != 0) begin
          mixed_offset = int'(mask_taken - desc_released) - int'(first_build - list_released) -
              MixedLead;
        end
        tries++;
        if (EngineCount < 2) break;
      end
      e2_reached($sformatf("search beside encodes, round %0d: both engines waiting for builds while an encode holds gal_cons (%0d of %0d tries)",
                           round, tries, MixedTries), waits > 0);
    end
    bus_cfg = saved_bus;
    note($sformatf("%0d jobs, %0d model decodes for the searches", jobs_completed, srch_decodes));
    expect_idle(5000);
  endtask

  // random stops of two-engine searches
  localparam int StopNone = 0;
  localparam int StopAbort = 1;
  localparam int StopError = 2;
  localparam int StopBoth = 3;
  localparam int StopKinds[8] = '{StopAbort, StopError, StopAbort, StopError, StopNone, StopAbort,
                                  StopError, StopBoth};
  localparam int StopJobs = 26;
  localparam int StopJobCycles = 60_000;

  // a hit write or a start that the stop must have prevented, counted from the ABORT write
  localparam int StopLate = 16;

  int stop_aborted;
  int stop_bus_errors;
  int stop_finished_first;
  int stop_short_prefix;
  int stop_empty_prefix;
  int stop_both_sizes;
  int stop_nested_hits;
  int stop_unstopped;

  function automatic string stop_kind_name(int kind);
    case (kind)
      StopAbort: return "abort";
      StopError: return "gather error";
      StopBoth: return "abort and gather error";
      default: return "no stop";
    endcase
  endfunction

  function automatic bit cand_same(cand_t a, cand_t b);
    return a.start == b.start && a.agg_level == b.agg_level;
  endfunction

  function automatic bit cand_overlap(cand_t a, cand_t b);
    return a.start < b.start + b.agg_level && b.start < a.start + a.agg_level;
  endfunction

  // random candidates, repeated entries, and candidates nested in or around an earlier one
  function automatic void stop_cands(int cce_count, int count, bit twin_round,
                                     ref cand_t cands[$]);
    cands.delete();
    if (twin_round) cands.push_back(cand_t'{urange(0, cce_count - 16), 16});
    while (cands.size() < count) begin
      cand_t cand = random_cand(cce_count);
      int pick = $urandom % 100;
      if (cands.size() > 0 && pick < 10) begin
        cand = cands[$urandom % cands.size()];
      end else if (cands.size() > 0 && pick < 45) begin
        cand_t outer = cands[$urandom % cands.size()];
        if (outer.agg_level > 1) begin
          int steps = 0;
          for (int level = outer.agg_level; level > 1; level /= 2) steps++;
          cand.agg_level = outer.agg_level >> urange(1, steps);
          cand.start = outer.start + cand.agg_level * urange(0, outer.agg_level / cand.agg_level - 1);
        end else begin
          int level = SearchLevels[urange(1, 4)];
          int start = outer.start - outer.start % level;
          if (start + level <= cce_count) cand = cand_t'{start, level};
        end
      end
      cands.push_back(cand);
    end
  endfunction

  // the cycle in which a job's descriptor read ended, 0 when it did not end within the limit
  task automatic desc_read_wait(input job_t job, input longint unsigned limit,
                                output longint unsigned done);
    addr_t addr = ring_base[job.ring] + addr_t'(job.slot * DescBytes);
    longint unsigned start = cycle;
    done = 0;
    while (done == 0 && cycle - start < limit) begin
      for (int i = read_log.size() - 1; i >= 0 && read_log[i].cycle >= job.submit_cycle; i--) begin
        if (read_log[i].lo <= addr && read_log[i].hi >= addr && read_log[i].last_cycle != 0) begin
          done = read_log[i].last_cycle;
        end
      end
      if (done == 0) @(negedge clk);
    end
  endtask

  // address phase of the completion write to a ring entry, 0 when there is none since a cycle
  function automatic longint unsigned cpl_write_cycle(int entry, longint unsigned since);
    addr_t addr = cpl_base + addr_t'((entry % (1 << cpl_log2)) * CplBytes);
    foreach (write_log[i]) begin
      if (write_log[i].lo == addr && write_log[i].aw_cycle >= since) return write_log[i].aw_cycle;
    end
    return 0;
  endfunction

  // hit records of a job from its writes: one write per record in record order, each answered
  // before the completion write, each the model's record of its place, and as many as counted
  function automatic int stop_hits_written(string who, job_t job, gal_hit_t expected[$],
                                           int cand_count, longint unsigned cpl_aw);
    int index = cpl_index(job.tag);
    int written = 0;
    int last_cand = -1;
    addr_t lo = job.data_lo;
    addr_t hi = job.data_lo + addr_t'(cand_count * HitBytes + SearchSlack) - 1;
    expect_true($sformatf("%s: completion write found", who), cpl_aw != 0);
    foreach (write_log[i]) begin
      if (write_log[i].lo > hi || write_log[i].hi < lo) continue;
      expect_equal($sformatf("%s: address of hit write %0d", who, written), write_log[i].lo,
                   lo + addr_t'(written * HitBytes));
      expect_equal($sformatf("%s: bytes of hit write %0d", who, written),
                   write_log[i].hi - write_log[i].lo + 1, HitBytes);
      expect_true($sformatf("%s: hit write %0d (aw %0d, b %0d) answered before the completion write at %0d",
                            who, written, write_log[i].aw_cycle, write_log[i].b_cycle, cpl_aw),
                  write_log[i].b_cycle != 0 && write_log[i].b_cycle < cpl_aw);
      written++;
    end
    if (index >= 0) begin
      expect_equal($sformatf("%s: hit_count against the hit records written", who),
                   cpl_seen[index].hit_count, written);
    end
    for (int h = 0; h < written && h < cand_count; h++) begin
      gal_hit_t seen = hit_load(lo + addr_t'(h * HitBytes));
      checks++;
      if (h >= expected.size()) begin
        fail($sformatf("%s: hit %0d beyond the model's %0d: %s", who, h, expected.size(),
                       hit_text(seen)));
        continue;
      end
      if (seen != expected[h]) begin
        fail($sformatf("%s: hit %0d expected %s, seen %s%s", who, h, hit_text(expected[h]),
                       hit_text(seen), seen.payload != expected[h].payload ? ", payloads differ" : ""));
      end
      expect_true($sformatf("%s: hit %0d of candidate %0d follows candidate %0d", who, h,
                            seen.cand_index, last_cand), int'(seen.cand_index) > last_cand);
      last_cand = int'(seen.cand_index);
    end
    return written;
  endfunction

  // one job run clean, stopped and clean again. Every draw of the job is made right after the
  // round's reseed and before it runs, so the seed fixes the stimulus and the place of the stop
  // in the job's span; the cycles themselves follow the RTL's timing.
  task automatic stop_round(input int round, input int seed, input dec_case_t twins[$],
                            output bit alive);
    int kind = StopKinds[round % 8];
    int ring = round % RingCount;
    int cce_count;
    int cand_count;
    int twin = -1;
    int twin_cand = -1;
    int a;
    int size1 = 0;
    real stop_fraction;
    real error_fraction;
    int error_beat;
    logic [1:0] error_resp;
    region_t region;
    cand_t cands[$];
    srch_param_t param;
    gal_hit_t expected[$];
    int hyp_cand[$];
    job_t clean;
    job_t stopped;
    job_t again;
    e2_mark_t mark;
    e2_mark_t stop_mark;
    longint unsigned read_done;
    longint unsigned clean_aw;
    longint unsigned stop_aw;
    longint unsigned again_aw;
    longint unsigned span;
    longint unsigned abort_begin = 0;
    longint unsigned abort_cycle = 0;
    longint unsigned block_first[int];
    int error_block = -1;
    int fail_cand = -1;
    int entry;
    int index;
    int status;
    int written;
    int errors_before = error_count;
    string who;
    alive = 1'b0;
    void'($urandom(seed));

    // memory latency of the round
    if (round % 7 == 3) begin
      bus_ideal();
    end else begin
      bus_random();
      bus_cfg.read_latency_min = urange(1, 30);
      bus_cfg.read_latency_max = bus_cfg.read_latency_min + urange(0, 120);
      bus_cfg.write_latency_min = urange(1, 20);
      bus_cfg.write_latency_max = bus_cfg.write_latency_min + urange(0, 80);
      bus_cfg.ar_ready_pct = urange(40, 100);
      bus_cfg.r_valid_pct = urange(50, 100);
      bus_cfg.aw_ready_pct = urange(40, 100);
    end

    // the job: one or two sizes, a twin codeword passing at both sizes in some rounds
    stop_fraction = real'(urange(0, 1000)) / 1000.0;
    error_fraction = real'(urange(0, 1000)) / 1000.0;
    error_beat = urange(0, (CceLlrs - 1) / AxiBeatBytes);
    error_resp = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    cce_count = urange(20, 40);
    cand_count = urange(6, 10);
    a = SearchSizes[$urandom % 9];
    if (chance(60)) begin
      if (chance(50)) begin
        twin = 2 * urange(0, twins.size() / 2 - 1);
        a = twins[twin].a;
        size1 = twins[twin + 1].a;
      end else begin
        size1 = chance(10) ? a : SearchSizes[$urandom % 9];
      end
    end
    region = region_noise(cce_count);
    stop_cands(cce_count, cand_count, twin >= 0, cands);
    foreach (cands[c]) begin
      bit repeated = 1'b0;
      int size = (size1 != 0 && chance(50)) ? size1 : a;
      for (int d = 0; d < c; d++) repeated |= cand_same(cands[d], cands[c]);
      if (!repeated && chance(45) && size + int'(DciCrcW) <= int'(CceLlrs) * cands[c].agg_level) begin
        void'(srch_plant(region, cands[c], size, real'(urange(20, 90)) / 10.0));
      end
    end

    // the twin goes in last, over the candidates nested in it
    if (twin >= 0) begin
      region_plant(region, cands[0].start, 16, twins[twin].code, real'(urange(30, 100)) / 10.0);
      twin_cand = 0;
    end
    param = srch_param(a, size1, urange(0, 3), RntiMax, srch_dci[0].rnti);
    param.threshold = chance(50) ? AbandonDefault : 0;
    e2_hyp_cands(cands, param, hyp_cand);
    who = $sformatf("round %0d (seed %0d, %s, ring %0d)", round, seed, stop_kind_name(kind), ring);

    // the clean run gives the span, from the descriptor read to the completion write
    wait_cycles(20);
    mark = e2_mark();
    entry = cpl_seen.size();
    submit_search(ring, region, cands, param, clean);
    expected = srch_hits[clean.case_index];
    desc_read_wait(clean, StopJobCycles, read_done);
    host_drain(StopJobCycles);
    if (job_table.size() != 0) return;
    clean_aw = cpl_write_cycle(entry, clean.submit_cycle);
    span = (clean_aw > read_done && read_done != 0) ? clean_aw - read_done : 1;
    expect_equal({who, ": completions of the clean run"}, cpl_count(clean.tag), 1);
    expect_equal({who, ": hit records of the clean run"},
                 stop_hits_written({who, ", clean run"}, clean, expected, cands.size(), clean_aw),
                 expected.size());
    e2_check_hit_order({who, ", clean run"}, clean, cands, param, mark, 1'b1);

    // the error goes on the block whose first gather came first at or after the drawn point
    foreach (read_log[i]) begin
      int block;
      if (read_log[i].cycle < read_done || read_log[i].cycle > clean_aw) continue;
      if (read_log[i].lo < region.base ||
          read_log[i].lo >= region.base + addr_t'(cce_count * CceBytes)) continue;
      block = int'((read_log[i].lo - region.base) / CceBytes);
      if (!block_first.exists(block)) block_first[block] = read_log[i].cycle - read_done;
    end
    if (kind == StopError || kind == StopBoth) begin
      longint unsigned point = longint'(error_fraction * real'(span));
      longint unsigned best = 0;
      longint unsigned latest = 0;
      int latest_block = -1;
      foreach (block_first[block]) begin
        if (block_first[block] >= point && (error_block < 0 || block_first[block] < best)) begin
          best = block_first[block];
          error_block = block;
        end
        if (latest_block < 0 || block_first[block] > latest) begin
          latest = block_first[block];
          latest_block = block;
        end
      end
      if (error_block < 0) error_block = latest_block;
      expect_true({who, ": a gathered block for the error"}, error_block >= 0);
      foreach (hyp_cand[k]) begin
        cand_t cand = cands[hyp_cand[k]];
        if (fail_cand < 0 && error_block >= cand.start && error_block < cand.start + cand.agg_level) begin
          fail_cand = hyp_cand[k];
        end
      end
    end

    // the stopped run
    err_clear();
    if (error_block >= 0) begin
      err_add_range(region.base + addr_t'(error_block * CceBytes + error_beat * AxiBeatBytes),
                    AxiBeatBytes, 1'b0, error_resp);
    end
    rd_err_cycle = 0;
    wait_cycles(20);
    stop_mark = e2_mark();
    entry = cpl_seen.size();
    submit_search(ring, region, cands, param, stopped);
    job_table[job_key(stopped.ring, stopped.slot)].status = ExpectAny;
    job_table[job_key(stopped.ring, stopped.slot)].hits = ExpectAny;
    desc_read_wait(stopped, StopJobCycles, read_done);
    expect_true({who, ": descriptor of the stopped run read"}, read_done != 0);
    if (kind == StopAbort || kind == StopBoth) begin
      longint unsigned offset = longint'(stop_fraction * real'(span) * 1.125);
      if (cycle < read_done + offset) wait_cycles(int'(read_done + offset - cycle));
      abort_begin = cycle;
      reg_write(ring_reg(ring, OffsetRingCtrl), 32'h3);
      abort_cycle = cycle;
    end
    host_drain(StopJobCycles);
    if (job_table.size() != 0) return;
    begin
      logic [31:0] value;
      longint unsigned wait_start = cycle;
      do begin
        reg_read(ring_reg(ring, OffsetRingCtrl), value);
      end while (value[1] && cycle - wait_start < StopJobCycles);
      expect_equal({who, ": RING_CTRL after the stop"}, value, 32'h1);
      if (value[1]) return;
    end
    err_clear();

    // status of the stop that won, and the hit records it left
    stop_aw = cpl_write_cycle(entry, stopped.submit_cycle);
    index = cpl_index(stopped.tag);
    expect_equal({who, ": completions of the stopped run"}, cpl_count(stopped.tag), 1);
    expect_equal({who, ": completions"}, cpl_seen.size(), entry + 1);
    status = (index >= 0) ? int'(cpl_seen[index].status) : -1;
    case (kind)
      StopAbort: begin
        if (stop_aw != 0 && stop_aw < abort_begin) begin
          expect_equal({who, ": status of a job completed before the ABORT"}, status, STATUS_OK);
        end else begin
          expect_true($sformatf("%s: status %0d, STATUS_ABORTED or STATUS_OK", who, status),
                      status == STATUS_ABORTED || status == STATUS_OK);
        end
      end
      StopError: begin
        expect_true({who, ": error response given"}, rd_err_cycle != 0);
        expect_equal({who, ": status"}, status, STATUS_BUS_ERR);
      end
      StopBoth: begin
        expect_true($sformatf("%s: status %0d, STATUS_ABORTED, or STATUS_BUS_ERR after an error response",
                              who, status),
                    status == STATUS_ABORTED || (status == STATUS_BUS_ERR && rd_err_cycle != 0));
      end
      default: expect_equal({who, ": status"}, status, STATUS_OK);
    endcase
    written = stop_hits_written({who, ", stopped run"}, stopped, expected, cands.size(), stop_aw);
    if (status == STATUS_OK) begin
      expect_equal({who, ": hit records of a job that ran to its end"}, written, expected.size());
    end
    if (rd_err_cycle != 0) begin
      for (int h = 0; h < written; h++) begin
        gal_hit_t seen = hit_load(stopped.data_lo + addr_t'(h * HitBytes));
        expect_true($sformatf("%s: hit %0d of candidate %0d, the error was on candidate %0d", who,
                              h, seen.cand_index, fail_cand), int'(seen.cand_index) < fail_cand);
      end
    end
    if (abort_cycle != 0) begin
      expect_equal($sformatf("%s: hit writes issued %0d cycles after the ABORT", who, StopLate),
                   hit_writes_after(stopped.data_lo, cands.size() * HitBytes, abort_cycle + StopLate),
                   0);
    end
    if (e2_probed()) begin
      e2_scan(stop_mark, cycle, 1'b1);
      expect_equal({who, ": started decodes without a verdict"}, e2_in_flight.size(), 0);
      for (int i = stop_mark.events; i < engine_events.size(); i++) begin
        engine_event_t event_seen = engine_events[i];
        if (event_seen.kind == EngineStart && abort_cycle != 0 &&
            event_seen.cycle > abort_cycle + StopLate) begin
          fail($sformatf("%s: number %0d started on engine %0d at %0d, ABORT written at %0d", who,
                         event_seen.tag, event_seen.engine, event_seen.cycle, abort_cycle));
        end
        if (event_seen.kind == EngineVerdict && event_seen.aborted) begin
          expect_true($sformatf("%s: aborted verdict of number %0d without a hit", who,
                                event_seen.tag), !event_seen.hit);
        end
      end
    end

    // the same search again, exact and with nothing more in the stopped job's buffer
    wait_cycles(20);
    mark = e2_mark();
    entry = cpl_seen.size();
    submit_search(ring, region, cands, param, again);
    host_drain(StopJobCycles);
    if (job_table.size() != 0) return;
    again_aw = cpl_write_cycle(entry, again.submit_cycle);
    expect_equal({who, ": completions of the next run"}, cpl_count(again.tag), 1);
    expect_equal({who, ": hit records of the next run"},
                 stop_hits_written({who, ", next run"}, again, srch_hits[again.case_index],
                                   cands.size(), again_aw),
                 expected.size());
    e2_check_hit_order({who, ", next run"}, again, cands, param, mark, 1'b1);
    expect_equal({who, ": writes to the stopped job's hit buffer after its completion write"},
                 hit_writes_after(stopped.data_lo, cands.size() * HitBytes + SearchSlack,
                                  stop_aw), 0);

    // what the round reached
    stop_aborted += status == STATUS_ABORTED;
    stop_bus_errors += status == STATUS_BUS_ERR;
    stop_finished_first += (kind == StopAbort) && status == STATUS_OK;
    stop_unstopped += (kind == StopNone) && status == STATUS_OK;
    stop_short_prefix += status != STATUS_OK && written > 0 && written < expected.size();
    stop_empty_prefix += status != STATUS_OK && written == 0 && expected.size() > 0;
    if (twin_cand >= 0) begin
      dec_expect_t first_size = srch_verdict(region, cands[twin_cand], a, param);
      dec_expect_t second_size = srch_verdict(region, cands[twin_cand], size1, param);
      foreach (expected[h]) begin
        stop_both_sizes += int'(expected[h].cand_index) == twin_cand && first_size.hit &&
            second_size.hit;
      end
    end
    foreach (expected[h]) begin
      bit nested = 1'b0;
      cand_t cand = cands[expected[h].cand_index];
      foreach (cands[c]) nested |= !cand_same(cands[c], cand) && cand_overlap(cands[c], cand);
      stop_nested_hits += nested;
    end
    note($sformatf("%s: %0d candidates over %0d blocks, sizes %0d/%0d, L=%0d, threshold 0x%08h, read latency %0d-%0d, %0d hypotheses, %0d hits in the model, span %0d",
                   who, cands.size(), cce_count, a, size1, 1 << param.list_log2, param.threshold,
                   bus_cfg.read_latency_min, bus_cfg.read_latency_max, hyp_cand.size(),
                   expected.size(), span));
    note($sformatf("%s: %s%s, status %0d with %0d of %0d hits, completion written at +%0d%s", who,
                   abort_cycle != 0 ? $sformatf("ABORT at +%0d ", abort_cycle - read_done) : "",
                   error_block >= 0 ? $sformatf("error on block %0d beat %0d (candidate %0d) answered at %0s",
                                                error_block, error_beat, fail_cand,
                                                rd_err_cycle != 0 ? $sformatf("+%0d", longint'(rd_err_cycle - read_done)) : "no read")
                                    : "",
                   status, written, expected.size(), longint'(stop_aw - read_done),
                   error_count != errors_before ? ", FAILED" : ""));
    alive = 1'b1;
  endtask

  task automatic test_engine2_stop_random();
    dec_case_t twins[$];
    int base_seed = 1;
    int first_round = 0;
    int rounds = 0;
    void'($value$plusargs("SEED=%d", base_seed));
    void'($value$plusargs("STOP_FIRST=%d", first_round));
    stop_aborted = 0;
    stop_bus_errors = 0;
    stop_finished_first = 0;
    stop_short_prefix = 0;
    stop_empty_prefix = 0;
    stop_both_sizes = 0;
    stop_nested_hits = 0;
    stop_unstopped = 0;
    search_start(1'b1);
    void'(load_decode_cases("search_twin.txt"));
    twins = dec_cases;
    expect_true("twin cases come in pairs", twins.size() >= 2 && twins.size() % 2 == 0);
    srch_load("search_dci.txt");
    e2_check_probes();
    for (int round = first_round; round < StopJobs; round++) begin
      bit alive;
      stop_round(round, 1000 * base_seed + round, twins, alive);
      if (!alive) begin
        fail($sformatf("round %0d: a job or an abort did not end within %0d cycles, the rest is skipped",
                       round, StopJobCycles));
        break;
      end
      rounds++;
    end
    note($sformatf("%0d rounds: %0d stopped by ABORT, %0d by a bus error, %0d finished before their ABORT, %0d unstopped, %0d shorter non-empty prefixes, %0d empty, %0d hits passing at both sizes, %0d hits of nested candidates",
                   rounds, stop_aborted, stop_bus_errors, stop_finished_first, stop_unstopped,
                   stop_short_prefix, stop_empty_prefix, stop_both_sizes, stop_nested_hits));
    if (first_round == 0) begin
      expect_true("jobs stopped by ABORT", stop_aborted >= 4);
      expect_true("jobs stopped by a bus error", stop_bus_errors >= 4);
      expect_true("stopped jobs that wrote part of their hits", stop_short_prefix >= 1);
      expect_true("hits of candidates passing at both sizes", stop_both_sizes >= 1);
      expect_true("hits of nested candidates", stop_nested_hits >= 1);
    end
    expect_idle(5000);
  endtask
