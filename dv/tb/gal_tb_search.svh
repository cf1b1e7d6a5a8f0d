  // blind search jobs
  localparam int CandEntryBytes = 4;
  localparam int unsigned SearchSlack = 64;

  typedef struct {
    int start;
    int agg_level;
  } cand_t;

  typedef struct {
    int a;
    int size1;
    int list_log2;
    int rnti_count;
    logic [RntiMax-1:0][RntiW-1:0] rnti;
    int threshold;
  } srch_param_t;

  // expected outcome per job, keyed by the job's case index
  gal_hit_t srch_hits[int][$];
  int srch_status[int];
  int srch_cand_count[int];
  int srch_threshold[int];
  longint unsigned srch_cycles[int];
  int unsigned srch_decodes;

  dec_case_t srch_dci[$];

  function automatic void srch_load(string file);
    void'(load_decode_cases(file));
    srch_dci = dec_cases;
  endfunction

  // a planted codeword of payload size a over agg_level blocks, -1 when the case file has none
  function automatic int srch_pick(int a, int agg_level);
    int found[$];
    foreach (srch_dci[i]) begin
      if (srch_dci[i].a == a && srch_dci[i].e == CceLlrs * agg_level) found.push_back(i);
    end
    if (found.size() == 0) begin
      fail($sformatf("no planted codeword for a=%0d at level %0d", a, agg_level));
      return -1;
    end
    return found[$urandom % found.size()];
  endfunction

  function automatic logic [RntiW-1:0] srch_dci_rnti(int index);
    return srch_dci[index].rnti[srch_dci[index].rnti_index];
  endfunction

  function automatic bit agg_level_valid(int agg_level);
    return agg_level == 1 || agg_level == 2 || agg_level == 4 || agg_level == 8 ||
        agg_level == 16;
  endfunction

  // model verdict on one hypothesis of a search
  function automatic dec_expect_t srch_verdict(region_t region, cand_t cand, int a,
                                               srch_param_t param);
    byte llr[EMax];
    dec_case_t item;
    int decided;
    int early_end;
    region_llrs(region, cand.start, cand.agg_level, llr);
    item.a = a;
    item.e = CceLlrs * cand.agg_level;
    item.rnti_count = param.rnti_count;
    item.rnti = param.rnti;
    srch_decodes++;
    return model_run(item, param.list_log2, param.threshold, llr, decided, early_end);
  endfunction

  // reference: hits of a search from the model's verdict on each hypothesis. The size is chosen
  // first, and a chosen hit that repeats a written one leaves the candidate without a hit.
  function automatic int srch_reference(region_t region, cand_t cands[$], srch_param_t param,
                                        ref gal_hit_t hits[$]);
    int sizes[$];
    dec_expect_t verdicts[int];
    hits.delete();
    foreach (cands[c]) begin
      if (!agg_level_valid(cands[c].agg_level) ||
          cands[c].start + cands[c].agg_level > region.cce_count) begin
        return STATUS_BAD_DESC;
      end
    end
    sizes.push_back(param.a);
    if (param.size1 != 0) sizes.push_back(param.size1);

    foreach (cands[c]) begin
      int e = CceLlrs * cands[c].agg_level;
      bit found = 1'b0;
      dec_expect_t best;
      gal_hit_t hit;
      bit repeated = 1'b0;
      foreach (sizes[s]) begin
        int key = (cands[c].start * 32 + cands[c].agg_level) * 256 + sizes[s];
        if (sizes[s] + DciCrcW > e) continue;

        // a repeated hypothesis is decoded once
        if (!verdicts.exists(key)) begin
          verdicts[key] = srch_verdict(region, cands[c], sizes[s], param);
        end
        if (verdicts[key].hit && (!found || verdicts[key].abs_metric < best.abs_metric)) begin
          best  = verdicts[key];
          found = 1'b1;
        end
      end
      if (!found) continue;

      hit = '0;
      hit.abs_metric = 32'(best.abs_metric);
      hit.rnti = best.rnti;
      hit.rnti_index = 8'(best.rnti_index);
      hit.a_len = 8'(best.a);
      hit.cand_index = 16'(c);
      hit.start_cce = 8'(cands[c].start);
      hit.agg_level = 8'(cands[c].agg_level);
      hit.payload = best.payload;
      foreach (hits[h]) begin
        if (hits[h].start_cce == hit.start_cce && hits[h].a_len == hit.a_len &&
            hits[h].rnti == hit.rnti) begin
          repeated = 1'b1;
        end
      end
      if (!repeated) hits.push_back(hit);
    end
    return STATUS_OK;
  endfunction

  function automatic addr_t cand_list_store(cand_t cands[$]);
    int bytes = (cands.size() * CandEntryBytes + AxiBeatBytes - 1) / AxiBeatBytes * AxiBeatBytes;
    addr_t addr = alloc(bytes, AxiBeatBytes);
    for (int i = 0; i < bytes; i++) begin
      mem_write8(addr + addr_t'(i), byte'($urandom));
    end
    foreach (cands[c]) begin
      mem_write8(addr + addr_t'(CandEntryBytes * c), byte'(cands[c].start));
      mem_write8(addr + addr_t'(CandEntryBytes * c + 1), byte'(cands[c].agg_level));
    end
    return addr;
  endfunction

  task automatic submit_search(input int ring, input region_t region, input cand_t cands[$],
                               input srch_param_t param, output job_t job);
    submit_search_list(ring, region, cands, param, cand_list_store(cands), job);
  endtask

  task automatic submit_search_list(input int ring, input region_t region, input cand_t cands[$],
                                    input srch_param_t param, input addr_t cand_addr,
                                    output job_t job);
    int index = expect_next++;
    int status;
    int bytes = cands.size() * HitBytes;
    gal_desc_t desc;
    addr_t dst = alloc(bytes + SearchSlack, HitBytes);
    gal_hit_t hits[$];
    mem_fill(dst, bytes + SearchSlack, Poison);
    status = srch_reference(region, cands, param, hits);
    srch_hits[index] = hits;
    srch_status[index] = status;
    srch_cand_count[index] = cands.size();
    srch_threshold[index] = param.threshold;
    desc = desc_search(param.a, param.size1, param.list_log2, param.rnti_count, param.rnti,
                       region.base, region.cce_count, cand_addr, cands.size(), dst);
    desc.threshold = 32'(param.threshold);
    host_submit(ring, desc, status, ExpectAny, hits.size(), JobSearch, index, 1'b1, job);
    job_set_data(job, bytes);
  endtask

  function automatic string hit_text(gal_hit_t hit);
    return $sformatf("cand %0d cce %0d al %0d a %0d rnti 0x%04h (%0d) metric %0d", hit.cand_index,
                     hit.start_cce, hit.agg_level, hit.a_len, hit.rnti, hit.rnti_index,
                     hit.abs_metric);
  endfunction

  // hit records against the reference, and nothing past the hits written
  task automatic check_search(job_t job, gal_cpl_t record);
    int index = job.case_index;
    int cand_count = srch_cand_count[index];
    gal_hit_t hits[$] = srch_hits[index];
    int written = int'(record.hit_count);
    string who = $sformatf("search ring %0d slot %0d", job.ring, job.slot);
    srch_cycles[index] = record.cycles;
    if (verbose) begin
      note($sformatf("%s status %0d hits %0d of %0d expected, %0d cycles", who, record.status,
                     written, hits.size(), record.cycles));
    end
    case (record.status)
      STATUS_OK: expect_equal({who, " hit count"}, written, hits.size());
      STATUS_ABORTED, STATUS_BUS_ERR:
      expect_true($sformatf("%s: %0d hits counted, the reference has %0d", who, written,
                            hits.size()), written <= hits.size());
      default: expect_equal({who, " hit count"}, written, 0);
    endcase
    if (written > cand_count) written = cand_count;
    for (int h = 0; h < written; h++) begin
      gal_hit_t seen = hit_load(job.data_lo + addr_t'(h * HitBytes));
      if (h >= hits.size()) begin
        fail($sformatf("%s: hit %0d not in the reference: %s", who, h, hit_text(seen)));
        continue;
      end
      checks++;
      if (seen != hits[h]) begin
        fail($sformatf("%s: hit %0d expected %s, seen %s", who, h, hit_text(hits[h]),
                       hit_text(seen)));
        if (seen.payload != hits[h].payload) note("  payloads differ");
      end
    end
    expect_true($sformatf("%s: nothing written past its %0d hit records", who, written),
                region_untouched(job.data_lo + addr_t'(written * HitBytes),
                                 (cand_count - written) * HitBytes + SearchSlack));
  endtask

  // job parameters, unused rnti entries 0
  function automatic srch_param_t srch_param(int a, int size1, int list_log2, int rnti_count,
                                             logic [RntiMax-1:0][RntiW-1:0] rnti);
    srch_param_t param;
    param.a = a;
    param.size1 = size1;
    param.list_log2 = list_log2;
    param.rnti_count = rnti_count;
    param.rnti = rnti;
    param.threshold = 0;
    for (int i = rnti_count; i < RntiMax; i++) param.rnti[i] = '0;
    return param;
  endfunction

  task automatic search_start(bit random_bus);
    start(random_bus);
    host_setup(3, 6, 1'b1);
    start_service(1'b1);
    srch_decodes = 0;
  endtask

  // a codeword of size a from the case file, planted at a candidate
  function automatic int srch_plant(region_t region, cand_t cand, int a, real es_n0_db);
    int index = srch_pick(a, cand.agg_level);
    if (index >= 0) region_plant(region, cand.start, cand.agg_level, srch_dci[index].code, es_n0_db);
    return index;
  endfunction

  // 1% points of the model at a = 40 and L = 8 (gal_model_bler, 20,000 frames, seeds 6, 4 and 5)
  function automatic real bench_one_pct_db(int agg_level);
    case (agg_level)
      4: return -7.27;
      8: return -10.31;
      default: return -13.35;
    endcase
  endfunction

  // fnv-1a over a benchmark's candidate list, threshold and llr region
  function automatic int unsigned bench_fingerprint(region_t region, cand_t cands[$],
                                                    int threshold);
    int unsigned hash = 32'h811C9DC5;
    foreach (cands[c]) begin
      hash = (hash ^ 32'(cands[c].start)) * 32'h0100_0193;
      hash = (hash ^ 32'(cands[c].agg_level)) * 32'h0100_0193;
    end
    hash = (hash ^ 32'(threshold)) * 32'h0100_0193;
    for (int i = 0; i < region.cce_count * CceBytes; i++) begin
      hash = (hash ^ 32'(mem_read8(region.base + addr_t'(i)))) * 32'h0100_0193;
    end
    return hash;
  endfunction

  int bench_runs = 0;

  // 40 hypotheses, 4 carrying a dci. Under +BENCH_RESEED=<n> each run draws its stimulus from
  // seed n plus its place in the test, so that builds of different timing get the same benchmark
  task automatic bench_run(string bus_name, int threshold, output longint unsigned cycles);
    region_t region;
    cand_t cands[$];
    cand_t dci_cands[4] = '{'{0, 16}, '{16, 8}, '{24, 4}, '{28, 4}};
    logic [RntiMax-1:0][RntiW-1:0] rnti;
    srch_param_t param;
    job_t job;
    int first = cpl_seen.size();
    int first_verdict = hyp_times.size();
    real verdict_sum = 0.0;
    int reseed;
    int unsigned fingerprint;
    int found = 0;
    if ($value$plusargs("BENCH_RESEED=%d", reseed)) void'($urandom(reseed + bench_runs));
    bench_runs++;
    region = region_noise(160);
    rnti = srch_dci[0].rnti;

    // dcis at each level 1 db above its 1% point, noise candidates on noise-only blocks
    foreach (dci_cands[i]) begin
      cands.push_back(dci_cands[i]);
    end
    for (int i = 0; i < 8; i++) cands.push_back(cand_t'{32 + 16 * i, 16});
    for (int i = 0; i < 12; i++) cands.push_back(cand_t'{32 + 8 * i, 8});
    for (int i = 0; i < 16; i++) cands.push_back(cand_t'{32 + 4 * i, 4});
    cands.shuffle();
    foreach (dci_cands[i]) begin
      expect_true($sformatf("benchmark codeword %0d has a=40 and E=%0d", i,
                            CceLlrs * dci_cands[i].agg_level),
                  srch_dci[i].a == 40 && srch_dci[i].e == CceLlrs * dci_cands[i].agg_level);
      region_plant(region, dci_cands[i].start, dci_cands[i].agg_level, srch_dci[i].code,
                   bench_one_pct_db(dci_cands[i].agg_level) + 1.0);
    end
    param = srch_param(40, 0, 3, 2, rnti);
    param.threshold = threshold;
    fingerprint = bench_fingerprint(region, cands, threshold);
    submit_search(0, region, cands, param, job);
    host_drain(400_000);

    // the planted dcis among the hit records written
    begin
      int at = cpl_find(job.tag);
      if (at >= 0) begin
        for (int h = 0; h < int'(cpl_seen[at].hit_count); h++) begin
          gal_hit_t hit = hit_load(job.data_lo + addr_t'(h * HitBytes));
          foreach (dci_cands[i]) begin
            if (hit.start_cce == 8'(dci_cands[i].start) &&
                hit.agg_level == 8'(dci_cands[i].agg_level) && hit.a_len == 8'd40 &&
                hit.rnti == srch_dci_rnti(i) && hit.payload == srch_dci[i].payload) begin
              found++;
            end
          end
        end
      end
    end

    // every planted dci found with its size and rnti, and nothing else
    begin
      gal_hit_t hits[$] = srch_hits[job.case_index];
      expect_equal("benchmark hits in the reference", hits.size(), 4);
      for (int i = 0; i < 4; i++) begin
        bit seen = 1'b0;
        foreach (hits[h]) begin
          if (hits[h].start_cce == 8'(dci_cands[i].start) &&
              hits[h].agg_level == 8'(dci_cands[i].agg_level) && hits[h].a_len == 8'd40 &&
              hits[h].rnti == srch_dci_rnti(i) &&
              hits[h].payload == srch_dci[i].payload) begin
            seen = 1'b1;
          end
        end
        expect_true($sformatf("planted dci at cce %0d level %0d found with its size and rnti",
                              dci_cands[i].start, dci_cands[i].agg_level), seen);
      end
    end
    cycles = srch_cycles.exists(job.case_index) ? srch_cycles[job.case_index] : 0;
    expect_true("benchmark completed", cpl_seen.size() == first + 1);
    for (int i = first_verdict; i < hyp_times.size(); i++) begin
      verdict_sum += real'(hyp_times[i].verdict_cycle - hyp_times[i].filled_cycle);
    end
    note($sformatf("search of 40 hypotheses (4 dci, 36 noise), a=40 L=8, threshold 0x%08h: %0d cycles from dispatch to completion (target 36000), memory %s",
                   threshold, cycles, bus_name));
    if (hyp_times.size() > first_verdict) begin
      note($sformatf("  %0d verdicts, mean %0.1f cycles from llrs resident to verdict",
                     hyp_times.size() - first_verdict,
                     verdict_sum / real'(hyp_times.size() - first_verdict)));
    end
    expect_true($sformatf("search within 36000 cycles (%0d, memory %s)", cycles, bus_name),
                cycles != 0 && cycles <= 36000);
    expect_equal("planted dcis found with their size and rnti in the hit records written", found,
                 4);
    note($sformatf("bench figure: memory %s threshold 0x%08h engines %0d cycles %0d dci found %0d of 4 fingerprint %08h",
                   (bus_cfg.read_latency_max == 1 && bus_cfg.r_valid_pct == 100) ? "ideal" : "random",
                   threshold, EngineCount, cycles, found, fingerprint));
  endtask

  task automatic test_search_bench(int threshold);
    longint unsigned cycles_ideal;
    longint unsigned cycles_random;
    search_start(1'b0);
    srch_load("search_bench.txt");
    bench_run("read and write latency 1, no backpressure", threshold, cycles_ideal);
    bus_random();
    bench_run($sformatf("read latency %0d-%0d, write latency %0d-%0d, ready %0d-%0d%%, reordered",
                        bus_cfg.read_latency_min, bus_cfg.read_latency_max,
                        bus_cfg.write_latency_min, bus_cfg.write_latency_max,
                        bus_cfg.ar_ready_pct, bus_cfg.r_valid_pct), threshold, cycles_random);
    note($sformatf("total cycles %0d", cycle));
    expect_idle(5000);
  endtask

  // random lists: duplicates, nested candidates, skipped sizes and bad lists
  localparam int SearchSizes[9] = '{8, 20, 40, 41, 57, 70, 84, 100, 140};
  localparam int SearchLevels[5] = '{1, 2, 4, 8, 16};
  localparam int BadLevels[8] = '{0, 3, 5, 6, 7, 12, 32, 255};

  function automatic cand_t random_cand(int cce_count);
    cand_t cand;
    do begin
      cand.agg_level = SearchLevels[$urandom % 5];
    end while (cand.agg_level > cce_count);
    cand.start = urange(0, cce_count - cand.agg_level);
    return cand;
  endfunction

  // off, the default, or halves between a fifth and three quarters, the upper one at times 0
  function automatic int random_threshold();
    int pick = $urandom % 10;
    int lower = urange(32'h3000, 32'hC000);
    if (pick < 4) return 0;
    if (pick < 8) return AbandonDefault;
    if (pick < 9) return lower;
    return (urange(32'h3000, 32'hC000) << 16) | lower;
  endfunction

  task automatic random_search(int ring, int cand_max, bit allow_bad, output job_t job);
    region_t region;
    cand_t cands[$];
    srch_param_t param;
    logic [RntiMax-1:0][RntiW-1:0] rnti;
    int order[$] = '{0, 1, 2, 3};
    int cce_count = chance(20) ? urange(1, 16) : urange(16, 96);
    int cand_count = urange(1, cand_max);
    int a = SearchSizes[$urandom % 9];
    int size1 = 0;
    int rnti_count = urange(1, 4);
    if (chance(50)) size1 = chance(15) ? a : SearchSizes[$urandom % 9];
    region = region_noise(cce_count);
    order.shuffle();
    rnti = '0;
    for (int i = 0; i < rnti_count; i++) begin
      rnti[i] = srch_dci[0].rnti[order[i]];
      if (chance(10)) rnti[i] = 16'($urandom);
    end

    for (int c = 0; c < cand_count; c++) begin
      cand_t cand = random_cand(cce_count);
      if (c > 0 && chance(15)) begin
        cand = cands[$urandom % cands.size()];
      end else if (c > 0 && chance(15)) begin
        cand.start = cands[$urandom % cands.size()].start;
        do begin
          cand.agg_level = SearchLevels[$urandom % 5];
        end while (cand.start + cand.agg_level > cce_count);
      end
      cands.push_back(cand);
    end

    // dcis of either size under any of the case file's rntis
    foreach (cands[c]) begin
      int size = (size1 != 0 && chance(50)) ? size1 : a;
      if (chance(35) && size + DciCrcW <= CceLlrs * cands[c].agg_level) begin
        void'(srch_plant(region, cands[c], size, real'(urange(0, 100)) / 10.0 - 4.0));
      end
    end

    if (allow_bad && chance(20)) begin
      int c = $urandom % cands.size();
      if (chance(50)) begin
        cands[c].agg_level = BadLevels[$urandom % 8];
        cands[c].start = urange(0, cce_count - 1);
      end else begin
        int lowest;
        cands[c].agg_level = SearchLevels[$urandom % 5];
        lowest = cce_count - cands[c].agg_level + 1;
        cands[c].start = (lowest < 0) ? 0 : urange(lowest, 255);
      end
    end
    param = srch_param(a, size1, $urandom % 4, rnti_count, rnti);
    param.threshold = random_threshold();
    submit_search(ring, region, cands, param, job);
    if (verbose || srch_status[job.case_index] != STATUS_OK) begin
      note($sformatf("search ring %0d: %0d cands over %0d cces, sizes %0d/%0d, %0d rntis, threshold 0x%08h, %0d hits, status %0d",
                     ring, cand_count, cce_count, a, size1, rnti_count, param.threshold,
                     srch_hits[job.case_index].size(), srch_status[job.case_index]));
    end
  endtask

  task automatic test_search_random();
    int hits = 0;
    int bad = 0;
    int rule_on = 0;
    search_start(1'b1);
    srch_load("search_dci.txt");
    for (int i = 0; i < 24; i++) begin
      job_t job;
      random_search($urandom % RingCount, (i % 4 == 0) ? 64 : 16, 1'b1, job);
      hits += srch_hits[job.case_index].size();
      bad += srch_status[job.case_index] == STATUS_BAD_DESC;
      rule_on += srch_threshold[job.case_index] != 0;
      if (i % 6 == 5) host_drain(2_000_000);
    end
    host_drain(2_000_000);
    note($sformatf("%0d searches, %0d with the abandonment rule on, %0d model decodes, %0d hits expected, %0d bad lists",
                   jobs_completed, rule_on, srch_decodes, hits, bad));
    expect_true("random searches include hits and bad lists", hits > 0 && bad > 0);
    expect_true("random searches run with the rule on and off", rule_on > 0 && rule_on < 24);
    expect_idle(5000);
  endtask

  // one set of blocks under two sizes
  task automatic test_search_two_sizes();
    int pairs[5][2] = '{'{40, 57}, '{57, 40}, '{40, 40}, '{40, 100}, '{100, 40}};
    search_start(1'b1);
    srch_load("search_dci.txt");
    foreach (pairs[p]) begin
      for (int level = 1; level <= 16; level *= 2) begin
        region_t region = region_noise(32);
        cand_t cands[$];
        logic [RntiMax-1:0][RntiW-1:0] rnti = '0;
        job_t job;
        int dci;
        cand_t cand = cand_t'{16, level};
        cands.push_back(cand);
        dci = srch_plant(region, cand, 40, 4.0);
        rnti[0] = srch_dci_rnti(dci);
        submit_search(p % RingCount, region, cands,
                      srch_param(pairs[p][0], pairs[p][1], 3, 1, rnti), job);
        expect_equal($sformatf("reference hits for sizes %0d and %0d at level %0d", pairs[p][0],
                               pairs[p][1], level), srch_hits[job.case_index].size(), 1);
        if (srch_hits[job.case_index].size() == 1) begin
          expect_equal("reference hit size", srch_hits[job.case_index][0].a_len, 40);
        end
      end
    end
    host_drain(1_000_000);
    expect_idle(5000);
  endtask

  // al8 and al16 candidates at cce 0 with the dci at al16
  task automatic test_search_nested();
    search_start(1'b1);
    srch_load("search_dci.txt");
    for (int round = 0; round < 4; round++) begin
      region_t region = region_noise(24);
      cand_t cands[$];
      logic [RntiMax-1:0][RntiW-1:0] rnti = '0;
      job_t job;
      int dci;
      int a = (round < 2) ? 40 : 57;
      dci = srch_plant(region, cand_t'{0, 16}, a, 4.0);
      rnti[0] = srch_dci_rnti(dci);
      if (round % 2 == 0) begin
        cands.push_back(cand_t'{0, 8});
        cands.push_back(cand_t'{0, 16});
      end else begin
        cands.push_back(cand_t'{0, 16});
        cands.push_back(cand_t'{0, 8});
      end
      submit_search(round % RingCount, region, cands, srch_param(a, 0, 3, 1, rnti), job);
      expect_equal($sformatf("reference hits of round %0d", round),
                   srch_hits[job.case_index].size(), 1);
      host_drain(200_000);
      expect_equal($sformatf("hits of nested round %0d", round), cpl_seen[$].hit_count, 1);
    end
    expect_idle(5000);
  endtask

  // every hit write to a buffer after a cycle
  function automatic int hit_writes_after(addr_t lo, int unsigned bytes, longint unsigned after);
    int count = 0;
    foreach (write_log[i]) begin
      if (write_log[i].lo < lo + addr_t'(bytes) && write_log[i].hi >= lo &&
          write_log[i].aw_cycle > after) begin
        count++;
      end
    end
    return count;
  endfunction

  // hits early in a long list, so every phase has work after it
  task automatic abort_search(output job_t job, output region_t region, output cand_t cands[$]);
    cands.delete();
    region = region_noise(64);
    for (int c = 0; c < 40; c++) cands.push_back(cand_t'{c, 16});
    for (int c = 0; c < 3; c++) begin
      void'(srch_plant(region, cands[16 * c], 40, 4.0));
    end
    submit_search(2, region, cands, srch_param(40, 0, 3, RntiMax, srch_dci[0].rnti), job);
  endtask

  task automatic test_search_abort();
    logic [31:0] value;
    string phase_name[5] = '{"list fetch", "gather", "mid-decode", "hit write", "completion write"};
    search_start(1'b1);
    srch_load("search_dci.txt");
    for (int phase = 0; phase < 5; phase++) begin
      job_t job;
      region_t region;
      cand_t cands[$];
      longint unsigned abort_cycle;
      addr_t cand_addr;
      int first_done = cpl_seen.size();
      int late;
      if (phase == 0) begin
        bus_cfg.read_latency_min = 150;
        bus_cfg.read_latency_max = 250;
      end else if (phase >= 3) begin
        bus_cfg.write_latency_min = 300;
        bus_cfg.write_latency_max = 400;
      end
      if (phase < 4) begin
        abort_search(job, region, cands);
      end else begin
        // a short list, so the completion write is reached with the job still counted
        logic [RntiMax-1:0][RntiW-1:0] rnti = '0;
        int dci;
        region = region_noise(16);
        cands.push_back(cand_t'{0, 16});
        dci = srch_plant(region, cands[0], 40, 4.0);
        rnti[0] = srch_dci_rnti(dci);
        submit_search(2, region, cands, srch_param(40, 0, 3, 1, rnti), job);
      end
      job_table[job_key(job.ring, job.slot)].status = (phase < 4) ? STATUS_ABORTED : STATUS_OK;
      job_table[job_key(job.ring, job.slot)].hits = ExpectAny;
      cand_addr = addr_t'(mem_desc_cand(job));
      case (phase)
        0: wait_for("candidate list read issued", 0, cand_addr, cand_addr + 15, 20000);
        1: wait_for("gather started", 0, region.base, region.base + addr_t'(CceBytes * 16 - 1),
                    20000);
        2: begin
          wait_for("first candidate gathered", 1, region.base + addr_t'(CceBytes * 15),
                   region.base + addr_t'(CceBytes * 16 - 1), 20000);
          wait_cycles(100);
        end
        3: wait_for("hit write issued", 2, job.data_lo, job.data_lo + addr_t'(HitBytes - 1), 60000);
        default: wait_for("completion write issued", 2, cpl_base,
                          cpl_base + addr_t'((CplBytes << cpl_log2) - 1), 60000);
      endcase
      note($sformatf("abort in the %s phase", phase_name[phase]));
      reg_write(ring_reg(2, OffsetRingCtrl), 32'h3);
      abort_cycle = cycle;
      host_drain(400_000);
      expect_equal($sformatf("completions of the job aborted in the %s phase", phase_name[phase]),
                   cpl_seen.size(), first_done + 1);
      for (int i = first_done; i < cpl_seen.size(); i++) begin
        note($sformatf("  ring %0d slot %0d status %0d hits %0d cycles %0d", cpl_seen[i].ring,
                       cpl_seen[i].slot, cpl_seen[i].status, cpl_seen[i].hit_count,
                       cpl_seen[i].cycles));
      end

      // a hit handed to the memory port as the abort arrives may still issue within a few cycles
      late = hit_writes_after(job.data_lo, srch_cand_count[job.case_index] * HitBytes, abort_cycle + 16);
      expect_true($sformatf("%0d hit writes issued after the abort in the %s phase", late,
                            phase_name[phase]), phase == 4 || late == 0);
      reg_read(ring_reg(2, OffsetRingCtrl), value);
      expect_equal("RING_CTRL(2) after the abort", value, 32'h1);
      bus_random();

      // the next searches carry no stale hit
      for (int j = 0; j < 2; j++) begin
        job_t next;
        random_search(j == 0 ? 2 : 0, 12, 1'b0, next);
      end
      host_drain(1_000_000);
      expect_equal($sformatf("writes to the hit buffer of the job aborted in the %s phase after its completion",
                             phase_name[phase]),
                   hit_writes_after(job.data_lo, srch_cand_count[job.case_index] * HitBytes, cpl_seen_cycle[first_done]), 0);
    end
    expect_idle(5000);
  endtask

  function automatic longint unsigned mem_desc_cand(job_t job);
    gal_desc_t desc;
    addr_t addr = ring_base[job.ring] + addr_t'(job.slot * DescBytes);
    for (int i = 0; i < DescBytes; i++) begin
      desc[8*i+:8] = mem_read8(addr + addr_t'(i));
    end
    return desc.cand_addr;
  endfunction

  // reset in mid-search
  task automatic test_search_reset();
    logic [31:0] value;
    search_start(1'b1);
    srch_load("search_dci.txt");
    for (int round = 0; round < 3; round++) begin
      job_t job;
      region_t region;
      cand_t cands[$];
      longint unsigned reset_cycle;
      addr_t cand_addr;
      abort_search(job, region, cands);
      cand_addr = addr_t'(mem_desc_cand(job));
      case (round)
        0: wait_for("gather started", 0, region.base, region.base + addr_t'(CceBytes * 16 - 1),
                    20000);
        1: wait_for("hit write issued", 2, job.data_lo, job.data_lo + addr_t'(HitBytes - 1), 60000);
        default: wait_cycles(urange(2000, 6000));
      endcase
      service_on = 1'b0;
      while (service_busy) @(negedge clk);
      note($sformatf("reset in round %0d at cycle %0d", round, cycle));
      @(negedge clk);
      rst_n = 1'b0;
      lite_idle();
      reset_cycle = cycle;
      wait_cycles(urange(1, 5));
      rst_n = 1'b1;
      lite_busy = 1'b1;
      begin
        logic [1:0] resp;
        lite_read_raw(OffsetJobsDone, 0, value, resp);
        expect_equal("JOBS_DONE read in the first cycle after reset", value, 0);
        expect_equal("response of that read", resp, AXI_RESP_OKAY);
      end
      lite_busy = 1'b0;
      check_reset_values();
      host_model_clear();

      // a clean search with exact hits, and no write of the old job after the reset
      host_setup(3, 6, 1'b1);
      start_service(1'b1);
      begin
        job_t next;
        random_search(round % RingCount, 24, 1'b0, next);
        host_drain(1_000_000);
      end
      expect_equal($sformatf("writes to the old hit buffer after the reset of round %0d", round),
                   hit_writes_after(job.data_lo, srch_cand_count[job.case_index] * HitBytes, reset_cycle), 0);
      foreach (read_log[i]) begin
        if (read_log[i].cycle > reset_cycle &&
            ((read_log[i].lo >= region.base && read_log[i].lo < region.base + addr_t'(64 * CceBytes)) ||
             (read_log[i].lo >= cand_addr && read_log[i].lo < cand_addr + addr_t'(160)))) begin
          fail($sformatf("read at 0x%0h of the search reset in round %0d", read_log[i].lo, round));
        end
      end
    end
    expect_idle(5000);
  endtask

  // search, decode and encode jobs on all rings under backpressure
  task automatic test_mixed_rings();
    dec_case_t decodes[$];
    search_start(1'b1);
    bus_cfg.ar_ready_pct = 40;
    bus_cfg.r_valid_pct = 50;
    bus_cfg.aw_ready_pct = 40;
    bus_cfg.w_ready_pct = 50;
    bus_cfg.b_valid_pct = 50;
    bus_cfg.read_latency_max = 80;
    bus_cfg.write_latency_max = 80;
    srch_load("search_dci.txt");
    void'(load_decode_cases("decode_awgn.txt"));
    decodes = dec_cases;
    void'(load_encode_cases("encode_grid.txt"));
    for (int i = 0; i < 36; i++) begin
      job_t job;
      int ring = $urandom % RingCount;
      case (i % 3)
        0: random_search(ring, 8, 1'b1, job);
        1: begin
          byte llr[EMax];
          dec_case_t item = decodes[i % decodes.size()];
          demap(item.code, item.e, LlrAwgn, 0.8, 10.0, llr);
          submit_decode_llr(ring, item, item.list_log2, llr, llr_buffer(llr, item.e, 1'b0),
                            STATUS_OK, ExpectAny, job);
        end
        default: submit_encode_at(ring, enc_cases[i % enc_cases.size()], 1'b0, job);
      endcase
    end
    host_drain(3_000_000);
    expect_equal("jobs completed", jobs_completed, 36);
    expect_idle(5000);
  endtask

  // first read beat answered with an error since the last clear
  longint unsigned rd_err_cycle;

  always @(posedge clk) begin
    if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rresp != AXI_RESP_OKAY &&
        rd_err_cycle == 0) begin
      rd_err_cycle = cycle;
    end
  end

  function automatic int cpl_count(logic [31:0] tag);
    int count = 0;
    foreach (cpl_seen[i]) begin
      if (cpl_seen[i].tag == tag) count++;
    end
    return count;
  endfunction

  // the engine and its buffers are free again: a clean decode and a search with a hit
  task automatic after_error_jobs(string who);
    job_t job;
    byte llr[EMax];
    dec_case_t item = srch_dci[$urandom % srch_dci.size()];
    region_t region = region_noise(16);
    cand_t cands[$];
    logic [RntiMax-1:0][RntiW-1:0] rnti = '0;
    int dci;
    int first = cpl_seen.size();
    demap(item.code, item.e, LlrClean, 0.0, 10.0, llr);
    submit_decode_llr(1, item, 3, llr, llr_buffer(llr, item.e, 1'b0), STATUS_OK, ExpectAny, job);
    cands.push_back(cand_t'{8, 8});
    dci = srch_plant(region, cands[0], 40, 4.0);
    rnti[0] = srch_dci_rnti(dci);
    submit_search(2, region, cands, srch_param(40, 0, 3, 1, rnti), job);
    host_drain(200_000);
    expect_equal($sformatf("jobs after %s completed", who), cpl_seen.size(), first + 2);
    for (int i = first; i < cpl_seen.size(); i++) begin
      expect_equal($sformatf("status of job %0d after %s", i - first, who), cpl_seen[i].status,
                   STATUS_OK);
      expect_equal($sformatf("hits of job %0d after %s", i - first, who), cpl_seen[i].hit_count,
                   1);
    end
  endtask

  // an error response on the candidate list read
  task automatic test_search_cand_error();
    search_start(1'b1);
    srch_load("search_dci.txt");
    for (int round = 0; round < 3; round++) begin
      region_t region = region_noise(48);
      cand_t cands[$];
      addr_t cand_addr;
      int beats;
      int bad_beat;
      job_t job;
      int first = cpl_seen.size();
      for (int c = 0; c < 12 + 14 * round; c++) cands.push_back(cand_t'{(c % 12) * 4, 4});
      for (int c = 0; c < 3; c++) begin
        void'(srch_plant(region, cands[4 * c], 40, 4.0));
      end
      beats = (cands.size() * CandEntryBytes + AxiBeatBytes - 1) / AxiBeatBytes;
      bad_beat = (round == 0) ? 0 : (round == 1) ? beats - 1 : beats / 2;
      cand_addr = cand_list_store(cands);
      err_clear();
      err_add_range(cand_addr + addr_t'(AxiBeatBytes * bad_beat), AxiBeatBytes, 1'b0,
                    (round % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
      rd_err_cycle = 0;
      submit_search_list(round % RingCount, region, cands,
                         srch_param(40, 0, 3, RntiMax, srch_dci[0].rnti), cand_addr, job);
      expect_true($sformatf("round %0d: the list holds hits for the search", round),
                  srch_hits[job.case_index].size() != 0);
      job_table[job_key(job.ring, job.slot)].status = STATUS_BUS_ERR;
      job_table[job_key(job.ring, job.slot)].hits = 0;
      host_drain(200_000);
      note($sformatf("round %0d: error on beat %0d of %0d of the candidate list at cycle %0d",
                     round, bad_beat, beats, rd_err_cycle));
      expect_true($sformatf("round %0d: error response given", round), rd_err_cycle != 0);
      expect_equal($sformatf("round %0d: completions of the search", round),
                   cpl_count(job.tag), 1);
      expect_equal($sformatf("round %0d: completions", round), cpl_seen.size(), first + 1);
      expect_equal($sformatf("round %0d: hit writes", round),
                   hit_writes_after(job.data_lo, cands.size() * HitBytes, 0), 0);
      err_clear();
      after_error_jobs($sformatf("the list error of round %0d", round));
    end
    expect_idle(5000);
  endtask

  // an error response on the gather of a candidate in the middle of the list, after hits
  task automatic test_search_gather_error();
    search_start(1'b1);
    srch_load("search_dci.txt");
    for (int round = 0; round < 4; round++) begin
      int level = (round < 2) ? 4 : 8;
      int cand_total = 14;
      int bad_cand = 8 + round;
      region_t region = region_noise(cand_total * level);
      cand_t cands[$];
      logic [RntiMax-1:0][RntiW-1:0] rnti = srch_dci[0].rnti;
      srch_param_t param;
      addr_t bad_addr;
      gal_hit_t hits[$];
      int ahead = 0;
      int late = 0;
      job_t job;
      int first = cpl_seen.size();
      for (int c = 0; c < cand_total; c++) cands.push_back(cand_t'{c * level, level});
      cands.shuffle();
      void'(srch_plant(region, cands[0], 40, 4.0));
      void'(srch_plant(region, cands[2], (round % 2 == 0) ? 40 : 57, 4.0));
      void'(srch_plant(region, cands[bad_cand + 2], 40, 4.0));

      // the first or the last beat that holds llrs, in one block of the candidate
      bad_addr = region.base + addr_t'(CceBytes * (cands[bad_cand].start + round % level));
      if (round % 2 != 0) bad_addr += addr_t'((CceLlrs - 1) / AxiBeatBytes * AxiBeatBytes);
      err_clear();
      err_add_range(bad_addr, AxiBeatBytes, 1'b0,
                    (round % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
      rd_err_cycle = 0;
      param = srch_param(40, (round % 2 == 0) ? 0 : 57, 3, RntiMax, rnti);
      param.threshold = (round < 2) ? 0 : AbandonDefault;
      submit_search(round % RingCount, region, cands, param, job);

      // hits of the candidates well ahead of the error are written, none from it onwards. The
      // three candidates just ahead carry no hit, because a hit still decoding when the error
      // arrives may be written or not.
      hits = srch_hits[job.case_index];
      foreach (hits[h]) begin
        if (hits[h].cand_index < 16'(bad_cand)) ahead++;
        if (hits[h].cand_index < 16'(bad_cand) && hits[h].cand_index + 16'd3 >= 16'(bad_cand)) late++;
      end
      expect_true($sformatf("round %0d: reference hits ahead of candidate %0d (%0d)", round,
                            bad_cand, ahead), ahead >= 1);
      expect_equal($sformatf("round %0d: reference hits within three candidates of the error",
                             round), late, 0);
      job_table[job_key(job.ring, job.slot)].status = STATUS_BUS_ERR;
      job_table[job_key(job.ring, job.slot)].hits = ahead;
      host_drain(400_000);
      note($sformatf("round %0d: error on the gather of candidate %0d of %0d (level %0d) at cycle %0d, %0d hits ahead of it",
                     round, bad_cand, cand_total, level, rd_err_cycle, ahead));
      expect_true($sformatf("round %0d: error response given", round), rd_err_cycle != 0);
      expect_equal($sformatf("round %0d: completions of the search", round),
                   cpl_count(job.tag), 1);
      expect_equal($sformatf("round %0d: hit writes after the error response", round),
                   hit_writes_after(job.data_lo, cands.size() * HitBytes, rd_err_cycle), 0);
      expect_equal($sformatf("round %0d: hit writes", round),
                   hit_writes_after(job.data_lo, cands.size() * HitBytes, 0), ahead);
      err_clear();
      after_error_jobs($sformatf("the gather error of round %0d", round));
    end
    expect_idle(5000);
  endtask

  // both sizes of a candidate pass and the chosen one repeats a written hit
  task automatic test_search_size_repeat();
    dec_case_t twins[$];
    string order_name[3] = '{"al8 then al16", "al16 then al8", "al16 twice"};
    search_start(1'b1);
    void'(load_decode_cases("search_twin.txt"));
    twins = dec_cases;
    expect_true("twin cases come in pairs", twins.size() >= 2 && twins.size() % 2 == 0);
    for (int pair = 0; pair + 1 < twins.size(); pair += 2) begin
      for (int order = 0; order < 3; order++) begin
        region_t region = region_noise(32);
        cand_t cands[$];
        srch_param_t param;
        dec_expect_t verdict[2][2];
        int chosen[2];
        string who = $sformatf("sizes %0d and %0d, %s", twins[pair].a, twins[pair + 1].a,
                               order_name[order]);
        job_t job;
        expect_true({who, ": one codeword for both sizes"},
                    twins[pair].code == twins[pair + 1].code && twins[pair].e == 16 * CceLlrs);
        region_plant(region, 16, 16, twins[pair].code, (order == 1) ? 6.0 : 20.0);
        case (order)
          0: begin
            cands.push_back(cand_t'{16, 8});
            cands.push_back(cand_t'{16, 16});
          end
          1: begin
            cands.push_back(cand_t'{16, 16});
            cands.push_back(cand_t'{16, 8});
          end
          default: begin
            cands.push_back(cand_t'{16, 16});
            cands.push_back(cand_t'{16, 16});
          end
        endcase
        param = srch_param(twins[pair].a, twins[pair + 1].a, 3, twins[pair].rnti_count,
                           twins[pair].rnti);
        param.threshold = (pair % 4 == 0) ? 0 : AbandonDefault;

        // the model passes both sizes on both candidates, and the second candidate's choice
        // repeats the first one's hit
        for (int c = 0; c < 2; c++) begin
          for (int s = 0; s < 2; s++) begin
            verdict[c][s] = srch_verdict(region, cands[c], twins[pair + s].a, param);
            expect_true($sformatf("%s: candidate %0d passes size %0d in the model", who, c,
                                  twins[pair + s].a), verdict[c][s].hit);
          end
          chosen[c] = (verdict[c][1].hit && (!verdict[c][0].hit ||
                       verdict[c][1].abs_metric < verdict[c][0].abs_metric)) ? 1 : 0;
        end
        expect_true({who, ": the second candidate's chosen hit repeats the first one's"},
                    chosen[0] == chosen[1] &&
                    verdict[0][chosen[0]].rnti == verdict[1][chosen[1]].rnti);
        note($sformatf("%s: sizes chosen %0d and %0d, metrics %0d/%0d and %0d/%0d, rntis 0x%04h/0x%04h",
                       who, twins[pair + chosen[0]].a, twins[pair + chosen[1]].a,
                       verdict[0][0].abs_metric, verdict[0][1].abs_metric,
                       verdict[1][0].abs_metric, verdict[1][1].abs_metric,
                       verdict[1][0].rnti, verdict[1][1].rnti));

        submit_search(pair / 2 % RingCount, region, cands, param, job);
        expect_equal({who, ": reference hits"}, srch_hits[job.case_index].size(), 1);
        host_drain(200_000);
      end
    end
    expect_idle(5000);
  endtask

  // one job per combination of repeated candidates, sizes, dci or noise and threshold, each
  // with a candidate at every level
  localparam int CoverStarts[5] = '{30, 28, 24, 16, 0};

  task automatic test_search_cover();
    int jobs = 0;
    search_start(1'b1);
    srch_load("search_dci.txt");
    for (int threshold_on = 0; threshold_on < 2; threshold_on++) begin
      for (int two_sizes = 0; two_sizes < 2; two_sizes++) begin
        for (int duplicate = 0; duplicate < 2; duplicate++) begin
          for (int planted = 0; planted < 2; planted++) begin
            region_t region = region_noise(32);
            cand_t cands[$];
            cand_t repeats[$];
            srch_param_t param;
            job_t job;
            string who = $sformatf("sizes %0d, %s, %s, threshold 0x%08h", two_sizes + 1,
                                   duplicate ? "repeated candidates" : "unique candidates",
                                   planted ? "dci" : "noise",
                                   threshold_on ? AbandonDefault : 0);

            for (int l = 0; l < 5; l++) begin
              cand_t cand = cand_t'{CoverStarts[l], SearchLevels[l]};
              cands.push_back(cand);
              if (duplicate) repeats.push_back(cand);
              if (planted) begin
                void'(srch_plant(region, cand, (two_sizes && l % 2 == 1) ? 57 : 40, 4.0));
              end
            end
            repeats.shuffle();
            foreach (repeats[c]) cands.push_back(repeats[c]);

            // 40 and 57 both fit E = 108 at level 1, so no size is skipped
            param = srch_param(40, two_sizes ? 57 : 0, 2, RntiMax, srch_dci[0].rnti);
            param.threshold = threshold_on ? AbandonDefault : 0;
            submit_search(jobs % RingCount, region, cands, param, job);
            jobs++;

            // the reference must give the cell its hit or its miss at every level
            expect_equal({who, ": status in the reference"}, srch_status[job.case_index],
                         STATUS_OK);
            for (int l = 0; l < 5; l++) begin
              int found = 0;
              foreach (srch_hits[job.case_index][h]) begin
                found += srch_hits[job.case_index][h].agg_level == 8'(SearchLevels[l]);
              end
              expect_equal($sformatf("%s: reference hits at level %0d", who, SearchLevels[l]),
                           found, planted);
            end
          end
        end
      end
      host_drain(2_000_000);
    end
    note($sformatf("%0d searches, %0d model decodes", jobs, srch_decodes));
    expect_idle(5000);
  endtask

  // abort with jobs of the ring decoding, staged, held and unread, then with a hit write waiting
  task automatic test_search_abort_phases();
    logic [31:0] value;
    search_start(1'b1);
    srch_load("search_dci.txt");
    for (int round = 0; round < 2; round++) begin
      job_t jobs[$];
      int first_done = cpl_seen.size();
      longint unsigned abort_cycle;
      longint unsigned wait_start;
      string who = (round == 0) ? "decoding, staged, held and unread jobs" : "hit write waiting";

      if (round == 0) begin
        // four long lists: two at the decoder, one held and one left unread
        for (int j = 0; j < 4; j++) begin
          job_t job;
          region_t region;
          cand_t cands[$];
          abort_search(job, region, cands);
          job_table[job_key(job.ring, job.slot)].status = STATUS_ABORTED;
          job_table[job_key(job.ring, job.slot)].hits = ExpectAny;
          jobs.push_back(job);
        end
        job_table[job_key(jobs[3].ring, jobs[3].slot)].tag = 0;
        wait_start = cycle;
        do begin
          reg_read(ring_reg(2, OffsetRingHead), value);
        end while (value < 3 && cycle - wait_start < 20000);
        wait_cycles(50);
        reg_read(ring_reg(2, OffsetRingHead), value);
        expect_equal("RING_HEAD(2) with two jobs at the decoder and one held", value, 32'd3);
      end else begin
        // one candidate, so its hit write is the last thing the job does
        job_t job;
        region_t region = region_noise(16);
        cand_t cands[$];
        logic [RntiMax-1:0][RntiW-1:0] rnti = '0;
        int dci;
        bus_cfg.write_latency_min = 300;
        bus_cfg.write_latency_max = 400;
        cands.push_back(cand_t'{0, 16});
        dci = srch_plant(region, cands[0], 40, 4.0);
        rnti[0] = srch_dci_rnti(dci);
        submit_search(2, region, cands, srch_param(40, 0, 3, 1, rnti), job);
        job_table[job_key(job.ring, job.slot)].status = STATUS_ABORTED;
        job_table[job_key(job.ring, job.slot)].hits = ExpectAny;
        jobs.push_back(job);
        wait_for("hit write issued", 2, job.data_lo, job.data_lo + addr_t'(HitBytes - 1), 60000);
      end
      reg_write(ring_reg(2, OffsetRingCtrl), 32'h3);
      abort_cycle = cycle;
      host_drain(400_000);
      expect_equal($sformatf("completions after the abort with %s", who), cpl_seen.size(),
                   first_done + jobs.size());
      for (int i = first_done; i < cpl_seen.size(); i++) begin
        note($sformatf("  ring %0d slot %0d status %0d hits %0d cycles %0d", cpl_seen[i].ring,
                       cpl_seen[i].slot, cpl_seen[i].status, cpl_seen[i].hit_count,
                       cpl_seen[i].cycles));
      end
      foreach (jobs[j]) begin
        expect_equal($sformatf("hit writes of job %0d issued after the abort with %s", j, who),
                     hit_writes_after(jobs[j].data_lo,
                                      srch_cand_count[jobs[j].case_index] * HitBytes,
                                      abort_cycle + 16), 0);
      end
      reg_read(ring_reg(2, OffsetRingCtrl), value);
      expect_equal("RING_CTRL(2) after the abort", value, 32'h1);
      bus_random();

      // clean searches on the aborted ring and another
      for (int j = 0; j < 2; j++) begin
        job_t next;
        random_search(j == 0 ? 2 : 0, 12, 1'b0, next);
      end
      host_drain(1_000_000);
      foreach (jobs[j]) begin
        expect_equal($sformatf("writes to the hit buffer of aborted job %0d after its completion", j),
                     hit_writes_after(jobs[j].data_lo,
                                      srch_cand_count[jobs[j].case_index] * HitBytes,
                                      cpl_seen_cycle[first_done + j]), 0);
      end
    end
    expect_idle(5000);
  endtask
