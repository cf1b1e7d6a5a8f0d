  // both halves of the threshold field in one job, on codes of both rate-matching modes
  localparam int HalvesFields[2] = '{32'h2400_6000, 32'h7000_2400};
  localparam int HalvesLevels[5] = '{1, 2, 4, 8, 16};
  localparam int HalvesTries = 400;
  localparam real HalvesStepDb = 0.25;

  // the half of a field that the specification gives a code, and the other one
  function automatic int field_half(int field, int a, int e, bit own);
    int n_log2;
    int mode;
    bit upper;
    void'(gal_model_code_params(a, e, n_log2, mode));
    upper = (mode != 0) && (field[31:16] != 0);
    return (upper ^ !own) ? int'(field[31:16]) : int'(field[15:0]);
  endfunction

  function automatic string mode_name(int a, int e);
    int n_log2;
    int mode;
    void'(gal_model_code_params(a, e, n_log2, mode));
    case (mode)
      0: return "repetition";
      1: return "puncturing";
      default: return "shortening";
    endcase
  endfunction

  // the model's verdict under the code's own half alone and under the other half alone
  function automatic bit halves_apart(dec_case_t item, int field, byte llr[EMax],
                                      output bit own_hit, output bit other_hit);
    int decided;
    int early_end;
    dec_expect_t own = model_run(item, 3, field_half(field, item.a, item.e, 1'b1), llr, decided,
                                 early_end);
    dec_expect_t other = model_run(item, 3, field_half(field, item.a, item.e, 1'b0), llr,
                                   decided, early_end);
    own_hit = own.hit;
    other_hit = other.hit;
    return own.hit != other.hit;
  endfunction

  function automatic void noisy_llrs(dec_case_t item, real es_n0_db, output byte llr[EMax]);
    real sigma = demap_sigma(es_n0_db);
    for (int i = 0; i < EMax; i++) llr[i] = 0;
    for (int i = 0; i < item.e; i++) begin
      real symbol = item.code[i] ? -1.0 : 1.0;
      llr[i] = demap_llr((symbol + sigma * gauss()) / sigma);
    end
  endfunction

  // Noisy frames of a codeword until the two halves give different verdicts. The snr steps
  // down while both halves hit and up while neither does, so it settles where they part.
  function automatic bit halves_frame(dec_case_t item, int field, inout real es_n0_db,
                                      output byte llr[EMax], output bit own_hit);
    for (int t = 0; t < HalvesTries; t++) begin
      bit other_hit;
      noisy_llrs(item, es_n0_db, llr);
      if (halves_apart(item, field, llr, own_hit, other_hit)) return 1'b1;
      es_n0_db += own_hit ? -HalvesStepDb : HalvesStepDb;
    end
    fail($sformatf("a=%0d e=%0d field 0x%08h: no frame within %0d tries whose verdict depends on the half",
                   item.a, item.e, field, HalvesTries));
    return 1'b0;
  endfunction

  // the same within a search region, planted at a candidate
  function automatic bit halves_plant(region_t region, cand_t cand, dec_case_t item, int field,
                                      inout real es_n0_db, output bit own_hit);
    for (int t = 0; t < HalvesTries; t++) begin
      byte llr[EMax];
      bit other_hit;
      region_plant(region, cand.start, cand.agg_level, item.code, es_n0_db);
      region_llrs(region, cand.start, cand.agg_level, llr);
      if (halves_apart(item, field, llr, own_hit, other_hit)) return 1'b1;
      es_n0_db += own_hit ? -HalvesStepDb : HalvesStepDb;
    end
    fail($sformatf("search cce %0d al %0d field 0x%08h: no frame within %0d tries whose verdict depends on the half",
                   cand.start, cand.agg_level, field, HalvesTries));
    return 1'b0;
  endfunction

  function automatic real halves_start_db(int agg_level);
    case (agg_level)
      1: return 0.0;
      2: return -3.0;
      default: return bench_one_pct_db(agg_level);
    endcase
  endfunction

  // DECODE jobs and one SEARCH job per field, every frame chosen so that the other half would
  // give the other verdict, all checked against the model under the whole field
  task automatic test_threshold_halves();
    int decode_hits = 0;
    int decode_jobs = 0;
    watchdog_raise(8_000_000);
    search_start(1'b1);
    srch_load("search_dci.txt");
    foreach (HalvesFields[f]) begin
      int field = HalvesFields[f];
      region_t region;
      cand_t cands[$];
      bit own_hits[$];
      srch_param_t param;
      job_t job;
      int cce = 0;
      note($sformatf("field 0x%08h: theta 0x%04h for repetition, 0x%04h for puncturing and shortening",
                     field, field[15:0], field[31:16]));

      // one decode job per level
      foreach (HalvesLevels[k]) begin
        int index = srch_pick(40, HalvesLevels[k]);
        real es_n0_db = halves_start_db(HalvesLevels[k]);
        dec_case_t item;
        byte llr[EMax];
        bit own_hit;
        full_job_t entry;
        if (index < 0) continue;
        item = srch_dci[index];
        if (!halves_frame(item, field, es_n0_db, llr, own_hit)) continue;
        submit_full(decode_jobs % RingCount, item, 3, field, llr, entry);
        expect_equal($sformatf("decode a=%0d e=%0d (%s), field 0x%08h: model hit under the field equals its own half",
                               item.a, item.e, mode_name(item.a, item.e), field),
                     dec_expect[entry.index].hit, own_hit);
        note($sformatf("  decode e=%0d %s at %0.2f db: %s under theta 0x%04h, %s under 0x%04h",
                       item.e, mode_name(item.a, item.e), es_n0_db, own_hit ? "hit" : "no hit",
                       field_half(field, item.a, item.e, 1'b1), own_hit ? "no hit" : "hit",
                       field_half(field, item.a, item.e, 1'b0)));
        decode_hits += own_hit;
        decode_jobs++;
      end

      // one search job with two candidates per level below 16
      foreach (HalvesLevels[k]) begin
        int copies = (HalvesLevels[k] == 16) ? 1 : 2;
        for (int c = 0; c < copies; c++) begin
          cands.push_back(cand_t'{cce, HalvesLevels[k]});
          cce += HalvesLevels[k];
        end
      end
      region = region_noise(cce);
      param = srch_param(40, 0, 3, RntiMax, srch_dci[0].rnti);
      param.threshold = field;
      foreach (cands[c]) begin
        int index = srch_pick(40, cands[c].agg_level);
        int e = CceLlrs * cands[c].agg_level;
        real es_n0_db = halves_start_db(cands[c].agg_level);
        bit own_hit;
        if (index < 0) continue;
        expect_true("planted codeword under the job's rnti list",
                    srch_dci[index].rnti == srch_dci[0].rnti);
        if (!halves_plant(region, cands[c], srch_dci[index], field, es_n0_db, own_hit)) continue;
        own_hits.push_back(own_hit);
        note($sformatf("  search cce %0d al %0d %s at %0.2f db: %s under its own half",
                       cands[c].start, cands[c].agg_level, mode_name(40, e), es_n0_db,
                       own_hit ? "hit" : "no hit"));
      end
      if (own_hits.size() != cands.size()) continue;
      submit_search(f % RingCount, region, cands, param, job);

      // the reference under the whole field has a hit exactly where the own half hits
      begin
        gal_hit_t hits[$] = srch_hits[job.case_index];
        int expected = 0;
        foreach (cands[c]) begin
          bit seen = 1'b0;
          foreach (hits[h]) begin
            if (hits[h].cand_index == 16'(c)) seen = 1'b1;
          end
          expect_equal($sformatf("field 0x%08h: reference hit at candidate %0d (al %0d) follows its own half",
                                 field, c, cands[c].agg_level), seen, own_hits[c]);
          expected += own_hits[c];
        end
        note($sformatf("  search of %0d candidates: %0d hits expected", cands.size(), expected));
        expect_true($sformatf("field 0x%08h: search has hits and misses", field),
                    expected > 0 && expected < cands.size());
      end
      host_drain(3_000_000);
    end
    note($sformatf("%0d decode jobs, %0d of them with a hit", decode_jobs, decode_hits));
    expect_equal("decode jobs run", decode_jobs, 2 * $size(HalvesLevels));
    expect_true("decodes with hits and misses", decode_hits > 0 && decode_hits < decode_jobs);
    expect_equal("jobs completed", jobs_completed, decode_jobs + $size(HalvesFields));
    expect_idle(5000);
  endtask
