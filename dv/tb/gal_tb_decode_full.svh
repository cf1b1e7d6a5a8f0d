  // decode jobs on the full node-class set
  localparam int ClassCount = 9;
  localparam int CoverSizes = 3;
  localparam int CoverLevelLo = 3;
  localparam int ListSizes = 4;
  localparam int ScheduleMax = 512;
  localparam int NoiseShareMax = 45;

  function automatic string class_name(int node_class);
    case (node_class)
      0: return "RATE0";
      1: return "RATE1";
      2: return "REP";
      3: return "SPC";
      4: return "TYPE1";
      5: return "TYPE2";
      6: return "TYPE3";
      7: return "TYPE4";
      8: return "TYPE5";
      default: return "?";
    endcase
  endfunction

  typedef struct {
    job_t job;
    dec_case_t item;
    int list_log2;
    int threshold;
    int index;
    int decided;
    int early_end;
    int n;
    addr_t src;
    bit [ClassCount-1:0][CoverSizes-1:0] cells;
  } full_job_t;

  full_job_t full_jobs[$];
  int unsigned cover_count[ListSizes][ClassCount][CoverSizes];
  bit dec_threshold_flag[$];

  // the watchdog is declared after the includes
  function automatic void watchdog_raise(longint unsigned limit);
    if (gal_tb.watchdog_limit < limit) gal_tb.watchdog_limit = limit;
  endfunction

  // default threshold field for software, 0.332 for punctured and shortened codes (bits 31:16)
  // and 0.336 for repetition (bits 15:0)
  localparam int AbandonDefault = 32'h5500_5600;

  // the whole field in hex (+THRESHOLD=55005600)
  function automatic int plusarg_threshold();
    int threshold = AbandonDefault;
    void'($value$plusargs("THRESHOLD=%h", threshold));
    return threshold;
  endfunction

  function automatic int code_n(int a, int e);
    int n_log2;
    int mode;
    if (gal_model_code_params(a, e, n_log2, mode) < 0) begin
      return 0;
    end
    return 1 << n_log2;
  endfunction

  // cells of the first nodes of the model's schedule
  function automatic bit [ClassCount-1:0][CoverSizes-1:0] schedule_cells(int a, int e, int nodes);
    int records[1536];
    bit [ClassCount-1:0][CoverSizes-1:0] cells = '0;
    int count = gal_model_schedule(a, e, int'(ConsClassEnable), records, ScheduleMax);
    if (count < 0) begin
      fail($sformatf("model has no schedule for a=%0d e=%0d", a, e));
      return cells;
    end
    for (int i = 0; i < count && i < nodes; i++) begin
      int size_index = records[3*i] - CoverLevelLo;
      int node_class = records[3*i+2];
      if (size_index >= 0 && size_index < CoverSizes && node_class < ClassCount) begin
        cells[node_class][size_index] = 1'b1;
      end
    end
    return cells;
  endfunction

  // like model_expect, with the threshold and where the model ended
  function automatic dec_expect_t model_run(dec_case_t item, int list_log2, int threshold,
                                            byte llr[EMax], output int decided,
                                            output int early_end);
    dec_expect_t expected;
    int rnti_index;
    int abs_metric;
    int list_steps;
    int nodes;
    bit [PayloadW-1:0] payload;
    int verdict = gal_model_decode(item.a, item.e, 1 << list_log2, item.rnti_count,
                                   int'(item.rnti[0]), int'(item.rnti[1]), int'(item.rnti[2]),
                                   int'(item.rnti[3]), int'(ConsClassEnable), threshold, llr,
                                   rnti_index, abs_metric, payload, list_steps, nodes, decided,
                                   early_end);
    if (verdict < 0) begin
      fail($sformatf("model rejects a=%0d e=%0d", item.a, item.e));
    end
    expected.hit = (verdict == 1);
    expected.rnti_index = rnti_index;
    expected.rnti = (verdict == 1) ? item.rnti[rnti_index] : '0;
    expected.a = item.a;
    expected.abs_metric = abs_metric;
    expected.payload = payload;
    expected.list_steps = list_steps;
    expected.nodes = nodes;
    return expected;
  endfunction

  task automatic submit_full(input int ring, input dec_case_t item, input int list_log2,
                             input int threshold, input byte llr[EMax], output full_job_t entry);
    gal_desc_t desc;
    dec_expect_t expected;
    addr_t dst = alloc(HitBytes, 32);
    int decided;
    int early_end;
    entry.index = expect_next++;
    entry.src = llr_buffer(llr, item.e, 1'b0);
    mem_fill(dst, HitBytes, Poison);
    expected = model_run(item, list_log2, threshold, llr, decided, early_end);
    if (expected.hit) model_hits++;
    else model_misses++;
    dec_expect[entry.index] = expected;
    desc = desc_decode(item.a, item.e, list_log2, item.rnti_count, item.rnti, entry.src, dst);
    desc.threshold = 32'(threshold);
    host_submit(ring, desc, STATUS_OK, ExpectAny, expected.hit ? 1 : 0, JobDecode, entry.index,
                1'b1, entry.job);
    job_set_data(entry.job, HitBytes);
    entry.item = item;
    entry.list_log2 = list_log2;
    entry.threshold = threshold;
    entry.decided = decided;
    entry.early_end = early_end;
    entry.n = code_n(item.a, item.e);
    entry.cells = schedule_cells(item.a, item.e, expected.nodes);
    full_jobs.push_back(entry);
  endtask

  function automatic int cpl_find(logic [31:0] tag);
    foreach (cpl_seen[i]) begin
      if (cpl_seen[i].tag == tag) begin
        return i;
      end
    end
    return -1;
  endfunction

  // the result of a finished job equals the model's, without raising errors
  function automatic bit full_job_matches(full_job_t entry);
    dec_expect_t expected = dec_expect[entry.index];
    gal_hit_t hit;
    int at = cpl_find(entry.job.tag);
    if (at < 0 || cpl_seen[at].status != STATUS_OK) begin
      return 1'b0;
    end
    if (cpl_seen[at].hit_count != (expected.hit ? 1 : 0)) begin
      return 1'b0;
    end
    if (!expected.hit) begin
      return 1'b1;
    end
    hit = hit_load(entry.job.data_lo);
    return hit.payload == expected.payload && hit.abs_metric == 32'(expected.abs_metric) &&
        hit.rnti_index == 8'(expected.rnti_index);
  endfunction

  // credit the cells of every job that the rtl decoded as the model did
  function automatic void cover_collect();
    foreach (full_jobs[i]) begin
      if (!full_job_matches(full_jobs[i])) continue;
      for (int c = 0; c < ClassCount; c++) begin
        for (int s = 0; s < CoverSizes; s++) begin
          if (full_jobs[i].cells[c][s]) cover_count[full_jobs[i].list_log2][c][s]++;
        end
      end
    end
  endfunction

  // every class has a size range that holds 8, 16 and 32
  function automatic void cover_report(bit [ListSizes-1:0] required);
    note("decodes that reached each class, by node size and list size (L=1 2 4 8)");
    for (int c = 0; c < ClassCount; c++) begin
      string line = $sformatf("  %-6s", class_name(c));
      for (int s = 0; s < CoverSizes; s++) begin
        line = {line, $sformatf("  size %2d:", 8 << s)};
        for (int l = 0; l < ListSizes; l++) begin
          line = {line, $sformatf(" %4d", cover_count[l][c][s])};
        end
      end
      note(line);
    end
    for (int l = 0; l < ListSizes; l++) begin
      if (!required[l]) continue;
      for (int c = 0; c < ClassCount; c++) begin
        for (int s = 0; s < CoverSizes; s++) begin
          expect_true($sformatf("class %s of size %0d decoded at L=%0d", class_name(c), 8 << s,
                                1 << l), cover_count[l][c][s] != 0);
        end
      end
    end
  endfunction

  // payload and rnti of clean frames straight against py3gpp
  function automatic void full_check_py3gpp();
    foreach (full_jobs[i]) begin
      full_job_t entry = full_jobs[i];
      gal_hit_t hit = hit_load(entry.job.data_lo);
      int at = cpl_find(entry.job.tag);
      string who = $sformatf("a=%0d e=%0d L=%0d", entry.item.a, entry.item.e,
                             1 << entry.list_log2);
      expect_true({who, ": completion with one hit"},
                  at >= 0 && cpl_seen[at].status == STATUS_OK && cpl_seen[at].hit_count == 1);
      expect_equal({who, ": payload equals the py3gpp payload"}, hit.payload,
                   entry.item.payload);
      expect_equal({who, ": rnti equals the py3gpp rnti"}, hit.rnti,
                   entry.item.rnti[entry.item.rnti_index]);
    end
  endfunction

  function automatic void full_start_lists();
    full_jobs.delete();
    for (int l = 0; l < ListSizes; l++) begin
      for (int c = 0; c < ClassCount; c++) begin
        for (int s = 0; s < CoverSizes; s++) begin
          cover_count[l][c][s] = 0;
        end
      end
    end
  endfunction

  function automatic void llr_equal_magnitude(dec_case_t item, int magnitude, int flip_pct,
                                              output byte llr[EMax]);
    demap(item.code, item.e, LlrClean, 0.0, real'(magnitude), llr);
    for (int i = 0; i < item.e; i++) begin
      if (chance(flip_pct)) llr[i] = -llr[i];
    end
  endfunction

  // random codes, rntis and modes, each frame at every list size
  task automatic test_decode_full_clean();
    watchdog_raise(4_000_000);
    engine_start(1'b1, 3);
    full_start_lists();
    void'(load_decode_cases("decode_full.txt"));
    foreach (dec_cases[i]) begin
      byte llr[EMax];
      demap(dec_cases[i].code, dec_cases[i].e, LlrClean, 0.0, 10.0, llr);
      for (int l = 0; l < ListSizes; l++) begin
        full_job_t entry;
        dec_expect_t check = model_expect(dec_cases[i], l, llr);
        expect_true($sformatf("model decodes the clean frame a=%0d e=%0d L=%0d to the py3gpp payload",
                              dec_cases[i].a, dec_cases[i].e, 1 << l),
                    check.hit && check.rnti_index == dec_cases[i].rnti_index &&
                    check.payload == dec_cases[i].payload);
        submit_full($urandom % RingCount, dec_cases[i], l, 0, llr, entry);
      end
    end
    engine_finish(2_000_000);
    full_check_py3gpp();
    cover_collect();
    cover_report('0);
  endtask

  // codes chosen so that together they reach every class at sizes 8, 16 and 32
  task automatic test_decode_class_cover();
    watchdog_raise(4_000_000);
    engine_start(1'b1, 3);
    full_start_lists();
    void'(load_decode_cases("decode_cover.txt"));
    foreach (dec_cases[i]) begin
      for (int l = 0; l < ListSizes; l++) begin
        full_job_t entry;
        byte llr[EMax];
        demap(dec_cases[i].code, dec_cases[i].e, LlrClean, 0.0, 10.0, llr);
        submit_full($urandom % RingCount, dec_cases[i], l, 0, llr, entry);
        demap(dec_cases[i].code, dec_cases[i].e, LlrAwgn, 0.6 + 0.1 * real'($urandom % 6), 10.0,
              llr);
        submit_full($urandom % RingCount, dec_cases[i], l, 0, llr, entry);
      end
    end
    engine_finish(2_500_000);
    cover_collect();
    cover_report('1);
  endtask

  // list size 1 with every class
  task automatic test_decode_full_l1();
    watchdog_raise(4_000_000);
    engine_start(1'b1, 3);
    full_start_lists();
    void'(load_decode_cases("decode_cover.txt"));
    foreach (dec_cases[i]) begin
      for (int round = 0; round < 3; round++) begin
        full_job_t entry;
        byte llr[EMax];
        demap(dec_cases[i].code, dec_cases[i].e, (round == 0) ? LlrClean : LlrAwgn,
              0.5 + 0.3 * real'(round), 10.0, llr);
        submit_full($urandom % RingCount, dec_cases[i], 0, 0, llr, entry);
      end
    end
    engine_finish(1_000_000);
    cover_collect();
    cover_report(4'b0001);
  endtask

  // erased llrs, where every metric is 0 and every choice falls to the tie rule
  task automatic test_decode_full_zero();
    watchdog_raise(4_000_000);
    engine_start(1'b1, 3);
    full_start_lists();
    void'(load_decode_cases("decode_cover.txt"));
    foreach (dec_cases[i]) begin
      byte llr[EMax];
      demap(dec_cases[i].code, dec_cases[i].e, LlrZero, 0.0, 0.0, llr);
      for (int l = 0; l < ListSizes; l++) begin
        full_job_t entry;
        submit_full($urandom % RingCount, dec_cases[i], l, 0, llr, entry);
      end
    end
    engine_finish(1_000_000);
    cover_collect();
    cover_report('0);
  endtask

  // equal magnitudes, so that candidates and flip orders tie
  task automatic test_decode_full_ties();
    int magnitude[4] = '{1, 2, 7, 31};
    watchdog_raise(4_000_000);
    engine_start(1'b1, 3);
    full_start_lists();
    void'(load_decode_cases("decode_cover.txt"));
    foreach (dec_cases[i]) begin
      for (int l = 0; l < ListSizes; l++) begin
        full_job_t entry;
        byte llr[EMax];
        llr_equal_magnitude(dec_cases[i], magnitude[(i + l) % 4], 5 + 5 * (l % 3), llr);
        submit_full($urandom % RingCount, dec_cases[i], l, 0, llr, entry);

        // magnitudes of 0 and 1 only
        for (int k = 0; k < dec_cases[i].e; k++) begin
          if (chance(30)) llr[k] = 0;
          else if (llr[k] > 0) llr[k] = 1;
          else llr[k] = -1;
        end
        submit_full($urandom % RingCount, dec_cases[i], l, 0, llr, entry);
      end
    end
    engine_finish(1_500_000);
    cover_collect();
    cover_report('0);
  endtask

  // repetition with many copies of saturated llrs
  task automatic test_decode_full_rep_sat();
    int picked = 0;
    watchdog_raise(4_000_000);
    engine_start(1'b1, 3);
    full_start_lists();
    void'(load_decode_cases("decode_full.txt"));
    foreach (dec_cases[i]) begin
      int n = code_n(dec_cases[i].a, dec_cases[i].e);
      if (n == 0 || dec_cases[i].e < 4 * n) continue;
      picked++;
      for (int l = 0; l < ListSizes; l++) begin
        full_job_t entry;
        byte llr[EMax];
        demap(dec_cases[i].code, dec_cases[i].e, LlrSaturate, 0.0, 0.0, llr);
        for (int k = 0; k < dec_cases[i].e; k++) begin
          if (chance(10 + 8 * l)) llr[k] = -llr[k];
        end
        submit_full($urandom % RingCount, dec_cases[i], l, 0, llr, entry);
      end
    end
    expect_true($sformatf("%0d codes with at least four copies of each bit", picked),
                picked >= 6);
    engine_finish(1_500_000);
  endtask

  // the N=32 codes whose root is one special node
  task automatic test_decode_full_root();
    watchdog_raise(4_000_000);
    engine_start(1'b1, 3);
    full_start_lists();
    void'(load_decode_cases("decode_cover.txt"));
    foreach (dec_cases[i]) begin
      int records[1536];
      if (gal_model_schedule(dec_cases[i].a, dec_cases[i].e, int'(ConsClassEnable), records,
                             ScheduleMax) != 1) begin
        continue;
      end
      note($sformatf("a=%0d e=%0d: root is one %s node of size 32", dec_cases[i].a,
                     dec_cases[i].e, class_name(records[2])));
      for (int l = 0; l < ListSizes; l++) begin
        for (int round = 0; round < 5; round++) begin
          full_job_t entry;
          byte llr[EMax];
          case (round)
            0: demap(dec_cases[i].code, dec_cases[i].e, LlrClean, 0.0, 10.0, llr);
            1: demap(dec_cases[i].code, dec_cases[i].e, LlrAwgn, 0.8, 10.0, llr);
            2: demap(dec_cases[i].code, dec_cases[i].e, LlrAwgn, 1.2, 10.0, llr);
            3: demap(dec_cases[i].code, dec_cases[i].e, LlrZero, 0.0, 0.0, llr);
            default: llr_equal_magnitude(dec_cases[i], 3, 15, llr);
          endcase
          submit_full($urandom % RingCount, dec_cases[i], l, 0, llr, entry);
        end
      end
    end
    expect_true($sformatf("%0d codes whose root is one node", full_jobs.size() / 20),
                full_jobs.size() >= 4 * 20);
    engine_finish(1_000_000);
  endtask

  // hypothesis decode times, probed through hierarchical references into gal_top because the
  // front end's filled handshake and the verdict handshake are not on its ports
  typedef struct {
    int tag;
    longint unsigned filled_cycle;
    longint unsigned verdict_cycle;
    bit hit;
  } hyp_time_t;

  longint unsigned hyp_filled_cycle[int];
  hyp_time_t hyp_times[$];
  hyp_time_t hyp_probe;

  always @(posedge clk) begin
    if (!rst_n) begin
      hyp_filled_cycle.delete();
    end else begin
      if (u_dut.rrec_srch_filled_valid && u_dut.srch_rrec_filled_ready) begin
        hyp_filled_cycle[int'(u_dut.rrec_srch_filled.tag)] = cycle;
      end
      for (int e = 0; e < EngineCount; e++) begin
        if (u_dut.crc_srch_verdict_valid[e] && u_dut.srch_crc_verdict_ready[e]) begin
          hyp_probe.tag = int'(u_dut.crc_srch_verdict[e].tag);
          hyp_probe.filled_cycle = hyp_filled_cycle.exists(hyp_probe.tag) ?
              hyp_filled_cycle[hyp_probe.tag] : 0;
          hyp_probe.verdict_cycle = cycle;
          hyp_probe.hit = u_dut.crc_srch_verdict[e].hit;
          hyp_times.push_back(hyp_probe);
          hyp_filled_cycle.delete(hyp_probe.tag);
        end
      end
    end
  end

  // llrs resident to verdict of the one hypothesis decoded since hyp_times held first entries
  function automatic longint unsigned verdict_time(int first, string who);
    if (hyp_times.size() != first + 1) begin
      fail($sformatf("%s: %0d verdicts seen, one expected", who, hyp_times.size() - first));
      return 0;
    end
    if (hyp_times[first].filled_cycle == 0) begin
      fail($sformatf("%s: verdict for tag %0d without a filled handshake", who,
                     hyp_times[first].tag));
      return 0;
    end
    return hyp_times[first].verdict_cycle - hyp_times[first].filled_cycle;
  endfunction

  // decode time of one job alone, from the last llr beat to its completion write
  function automatic longint unsigned resident_time(full_job_t entry, output longint unsigned
                                                    result_aw);
    longint unsigned last_beat = 0;
    longint unsigned cpl_aw = 0;
    addr_t cpl_hi = cpl_base + addr_t'((CplBytes << cpl_log2) - 1);
    result_aw = 0;
    foreach (read_log[i]) begin
      if (read_log[i].lo < entry.src + addr_t'(entry.item.e) && read_log[i].hi >= entry.src &&
          read_log[i].last_cycle > last_beat) begin
        last_beat = read_log[i].last_cycle;
      end
    end
    foreach (write_log[i]) begin
      if (write_log[i].aw_cycle <= last_beat) continue;
      if (write_log[i].lo >= cpl_base && write_log[i].hi <= cpl_hi &&
          (cpl_aw == 0 || write_log[i].aw_cycle < cpl_aw)) begin
        cpl_aw = write_log[i].aw_cycle;
      end
      if (write_log[i].lo == entry.job.data_lo &&
          (result_aw == 0 || write_log[i].aw_cycle < result_aw)) begin
        result_aw = write_log[i].aw_cycle;
      end
    end
    if (last_beat == 0 || cpl_aw == 0) begin
      fail($sformatf("no llr read or completion write found for tag 0x%0h", entry.job.tag));
      return 0;
    end
    if (result_aw != 0) begin
      result_aw = result_aw - last_beat;
    end
    return cpl_aw - last_beat;
  endfunction

  // noise-only decodes against full decodes of the same codes at the same threshold, one job at
  // a time
  task automatic test_noise_time();
    int threshold = plusarg_threshold();
    int e_list[3] = '{432, 864, 1728};
    int noise_frames = 24;
    int full_frames = 4;
    void'($value$plusargs("NOISE_FRAMES=%d", noise_frames));
    watchdog_raise(longint'(full_frames + noise_frames) * 3 * 40_000 + 1_000_000);
    engine_start(1'b0, 3);
    full_start_lists();
    void'(load_decode_cases("decode_noise.txt"));
    note($sformatf("abandonment threshold 0x%08h, %0d full and %0d noise frames per level",
                   threshold, full_frames, noise_frames));
    foreach (e_list[k]) begin
      real noise_sum = 0.0;
      real full_sum = 0.0;
      real record_noise = 0.0;
      real record_full = 0.0;
      real decided_sum = 0.0;
      longint unsigned noise_max = 0;
      int flagged = 0;
      int abandoned = 0;
      int false_hits = 0;
      int noise_seen = 0;
      int full_seen = 0;
      int case_index = -1;
      dec_case_t item;
      foreach (dec_cases[i]) begin
        if (dec_cases[i].a == 40 && dec_cases[i].e == e_list[k] && case_index < 0) case_index = i;
      end
      if (case_index < 0) begin
        fail($sformatf("decode_noise.txt has no case with a=40 e=%0d", e_list[k]));
        continue;
      end
      item = dec_cases[case_index];
      for (int f = 0; f < full_frames + noise_frames; f++) begin
        full_job_t entry;
        byte llr[EMax];
        bit noise = f >= full_frames;
        longint unsigned time_seen;
        int first = hyp_times.size();
        int at;
        if (noise) begin
          for (int i = 0; i < EMax; i++) llr[i] = (i < item.e) ? llr_quantize(6.0 * gauss()) : 0;
        end else begin
          demap(item.code, item.e, LlrClean, 0.0, 10.0, llr);
        end
        submit_full(0, item, 3, threshold, llr, entry);
        host_drain(100_000);
        time_seen = verdict_time(first, $sformatf("e=%0d frame %0d", item.e, f));
        at = cpl_find(entry.job.tag);
        if (at < 0 || time_seen == 0) continue;
        if (noise) begin
          noise_seen++;
          noise_sum += real'(time_seen);
          if (time_seen > noise_max) noise_max = time_seen;
          record_noise += real'(cpl_seen[at].cycles);
          decided_sum += real'(entry.decided) / real'(entry.n);
          if (entry.early_end == 1) flagged++;
          if (entry.early_end == 2) abandoned++;
          if (cpl_seen[at].hit_count != 0) false_hits++;
        end else begin
          full_seen++;
          full_sum += real'(time_seen);
          record_full += real'(cpl_seen[at].cycles);
          expect_equal($sformatf("full decode e=%0d runs to the end in the model", item.e),
                       entry.early_end, 0);
          expect_equal($sformatf("full decode e=%0d gives its hit", item.e),
                       cpl_seen[at].hit_count, 1);
        end

        // an early end of the model must shorten the rtl's decode too
        if (noise && entry.early_end != 0 && full_seen != 0 &&
            entry.decided * 2 <= entry.n) begin
          expect_true($sformatf("noise e=%0d ended by the model after %0d of %0d positions: rtl %0d cycles below the full %0.0f",
                                item.e, entry.decided, entry.n, time_seen, full_sum / full_seen),
                      real'(time_seen) < full_sum / real'(full_seen));
        end
      end
      expect_equal($sformatf("noise frames at e=%0d that give a hit", item.e), false_hits, 0);
      if (noise_seen == 0 || full_seen == 0) begin
        fail($sformatf("e=%0d: no finished job to measure", item.e));
        continue;
      end
      begin
        real share = 100.0 * (noise_sum / noise_seen) / (full_sum / full_seen);
        real record_share = 100.0 * (record_noise / noise_seen) / (record_full / full_seen);
        note($sformatf("noise time a=40 e=%0d L=8: %0.1f%% of a full decode, llrs resident to verdict (noise mean %0.1f, max %0d, full mean %0.1f cycles, %0d noise frames)",
                       item.e, share, noise_sum / noise_seen, noise_max, full_sum / full_seen,
                       noise_seen));
        note($sformatf("  completion record cycles: %0.1f%% (noise mean %0.1f, full mean %0.1f)",
                       record_share, record_noise / noise_seen, record_full / full_seen));
        note($sformatf("  model: %0d of %0d frames ended by flags, %0d abandoned, mean %0.1f%% of positions decided",
                       flagged, noise_seen, abandoned, 100.0 * decided_sum / noise_seen));
        expect_true($sformatf("noise time e=%0d %0.1f%% within %0d%%", item.e, share,
                              NoiseShareMax), share <= real'(NoiseShareMax));
      end
    end
    expect_idle(5000);
  endtask

  // 3,000-frame run with a share of the frames given the threshold
  function automatic int load_decode_cases_flagged(string file);
    int fd = $fopen(case_path(file), "r");
    dec_cases.delete();
    dec_threshold_flag.delete();
    if (fd == 0) begin
      fail($sformatf("cannot open case file %s", case_path(file)));
      return 0;
    end
    while (!$feof(fd)) begin
      dec_case_t item;
      int r0, r1, r2, r3;
      int flag;
      int got = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %h %h %d\n", item.a, item.e,
                        item.list_log2, item.rnti_count, r0, r1, r2, r3, item.rnti_index,
                        item.payload, item.code, flag);
      if (got != 12) begin
        if (got > 0) begin
          fail($sformatf("unparsed line %0d in %s", dec_cases.size() + 1, file));
        end
        break;
      end
      item.rnti = {16'(r3), 16'(r2), 16'(r1), 16'(r0)};
      dec_cases.push_back(item);
      dec_threshold_flag.push_back(flag != 0);
    end
    $fclose(fd);
    if (dec_cases.size() == 0) begin
      fail($sformatf("no cases in %s", file));
    end
    return dec_cases.size();
  endfunction

  task automatic run_decode_cases_flagged(real sigma_lo, real sigma_hi);
    int threshold = plusarg_threshold();
    int given = 0;
    full_start_lists();
    foreach (dec_cases[i]) begin
      full_job_t entry;
      byte llr[EMax];
      real sigma = sigma_lo + (sigma_hi - sigma_lo) * real'($urandom % 1000) / 1000.0;
      int frame_threshold = dec_threshold_flag[i] ? threshold : 0;
      demap(dec_cases[i].code, dec_cases[i].e, LlrAwgn, sigma, 10.0, llr);
      if (frame_threshold != 0) given++;
      submit_full($urandom % RingCount, dec_cases[i], dec_cases[i].list_log2, frame_threshold,
                  llr, entry);
    end
    note($sformatf("%0d of %0d frames decoded with threshold 0x%08h", given, dec_cases.size(),
                   threshold));
  endtask
