  // decode helpers
  function automatic addr_t llr_buffer(byte llr[EMax], int e, bit straddle_4k);
    addr_t src = straddle_4k ? alloc_across_4k(e + 64, 16, 16 * urange(1, 8)) : alloc(e + 64, 16);
    mem_fill(src, e + 64, Poison);
    for (int i = 0; i < e; i++) begin
      // bits 7:6 carry noise because the block must ignore them
      mem_write8(src + addr_t'(i), (byte'(llr[i]) & 8'h3F) | byte'(($urandom % 4) << 6));
    end
    return src;
  endfunction

  task automatic submit_decode_llr(input int ring, input dec_case_t item, input int list_log2,
                                   input byte llr[EMax], input addr_t src,
                                   input int unsigned status, input int unsigned alt_status,
                                   output job_t job);
    addr_t dst = alloc(HitBytes, 32);
    dec_expect_t expected;
    int index = expect_next++;
    mem_fill(dst, HitBytes, Poison);
    expected = model_expect(item, list_log2, llr);
    if (expected.hit) model_hits++;
    else model_misses++;
    dec_expect[index] = expected;
    host_submit(ring, desc_decode(item.a, item.e, list_log2, item.rnti_count, item.rnti, src, dst),
                status, alt_status, expected.hit ? 1 : 0, JobDecode, index, 1'b1, job);
    job_set_data(job, HitBytes);
  endtask

  task automatic run_decode_cases(int kind, real sigma_lo, real sigma_hi, int list_override,
                                  bit clean_check, int limit);
    int count = (limit > 0 && limit < dec_cases.size()) ? limit : dec_cases.size();
    for (int i = 0; i < count; i++) begin
      job_t job;
      byte llr[EMax];
      dec_case_t item = dec_cases[i];
      int list_log2 = (list_override >= 0) ? list_override : item.list_log2;
      real sigma = sigma_lo + (sigma_hi - sigma_lo) * real'($urandom % 1000) / 1000.0;
      demap(item.code, item.e, kind, sigma, 10.0, llr);
      if (clean_check) begin
        dec_expect_t check = model_expect(item, list_log2, llr);
        expect_true($sformatf("model decodes the clean frame a=%0d e=%0d to the py3gpp payload",
                              item.a, item.e),
                    check.hit && check.rnti_index == item.rnti_index &&
                    check.payload == item.payload);
      end
      submit_decode_llr($urandom % RingCount, item, list_log2, llr,
                        llr_buffer(llr, item.e, 1'b0), STATUS_OK, ExpectAny, job);
    end
  endtask

  task automatic engine_start(bit random_bus, int log2_size);
    start(random_bus);
    host_setup(log2_size, 6, 1'b1);
    start_service(1'b1);
    model_hits = 0;
    model_misses = 0;
  endtask

  task automatic engine_finish(longint unsigned limit);
    host_drain(limit);
    note($sformatf("%0d jobs, model hits %0d, misses %0d, reads in flight max %0d",
                   jobs_completed, model_hits, model_misses, reads_in_flight_max));
    expect_idle(5000);
  endtask

  // clean frames over every mode and list size
  task automatic test_decode_clean();
    engine_start(1'b1, 3);
    void'(load_decode_cases("decode_clean.txt"));
    run_decode_cases(LlrClean, 0.0, 0.0, -1, 1'b1, 0);
    engine_finish(600_000);
  endtask

  task automatic test_decode_awgn();
    engine_start(1'b1, 3);
    void'(load_decode_cases("decode_awgn.txt"));
    run_decode_cases(LlrAwgn, 0.6, 1.3, -1, 1'b0, 0);
    engine_finish(800_000);
  endtask

  task automatic test_decode_3000();
    int first_event;
    int frames;
    int engine_frames[EngineCount];
    engine_start(1'b1, 4);
    first_event = engine_events.size();
    frames = load_decode_cases_flagged("decode_3000.txt");
    run_decode_cases_flagged(0.6, 1.3);
    engine_finish(60_000_000);
    cover_collect();
    cover_report('0);

    // frames per list engine, from the starts that the engine probes saw
    foreach (engine_frames[e]) engine_frames[e] = 0;
    for (int i = first_event; i < engine_events.size(); i++) begin
      if (engine_events[i].kind == EngineStart) engine_frames[engine_events[i].engine]++;
    end
    expect_equal("engine probes attached", engine_probes, EngineCount);
    foreach (engine_frames[e]) begin
      note($sformatf("list engine %0d decoded %0d of %0d frames", e, engine_frames[e], frames));
      if (EngineCount > 1) begin
        expect_true($sformatf("list engine %0d decoded at least a third of the frames (%0d of %0d)",
                              e, engine_frames[e], frames), 3 * engine_frames[e] >= frames);
      end
    end
    expect_equal("frames decoded over all list engines", engine_frames.sum(), frames);
  endtask

  task automatic test_decode_l1();
    engine_start(1'b1, 3);
    void'(load_decode_cases("decode_awgn.txt"));
    run_decode_cases(LlrClean, 0.0, 0.0, 0, 1'b1, 12);
    run_decode_cases(LlrAwgn, 0.6, 1.2, 0, 1'b0, 24);
    engine_finish(400_000);
  endtask

  task automatic test_decode_n32();
    engine_start(1'b1, 3);
    void'(load_decode_cases("decode_n32.txt"));
    run_decode_cases(LlrClean, 0.0, 0.0, -1, 1'b1, 0);
    run_decode_cases(LlrAwgn, 0.5, 1.0, -1, 1'b0, 0);
    engine_finish(400_000);
  endtask

  task automatic test_decode_zero_llr();
    engine_start(1'b1, 3);
    void'(load_decode_cases("decode_clean.txt"));
    run_decode_cases(LlrZero, 0.0, 0.0, -1, 1'b0, 12);
    engine_finish(300_000);
  endtask

  // repetition of saturated llrs, with some signs flipped so the sums saturate on both sides
  task automatic test_decode_rep_sat();
    dec_case_t picked[$];
    engine_start(1'b1, 3);
    void'(load_decode_cases("decode_clean.txt"));
    foreach (dec_cases[i]) begin
      if (dec_cases[i].e >= 4 * 512 || (dec_cases[i].e >= 1024 && dec_cases[i].a < 40)) begin
        picked.push_back(dec_cases[i]);
      end
    end
    expect_true("repetition cases with at least four copies", picked.size() >= 2);
    foreach (picked[i]) begin
      job_t job;
      byte llr[EMax];
      demap(picked[i].code, picked[i].e, LlrSaturate, 0.0, 0.0, llr);
      submit_decode_llr(i % RingCount, picked[i], 3, llr, llr_buffer(llr, picked[i].e, 1'b0),
                        STATUS_OK, ExpectAny, job);
      for (int j = 0; j < picked[i].e; j++) begin
        if ($urandom % 5 == 0) llr[j] = -llr[j];
      end
      submit_decode_llr(i % RingCount, picked[i], 2, llr, llr_buffer(llr, picked[i].e, 1'b0),
                        STATUS_OK, ExpectAny, job);
    end
    engine_finish(300_000);
  endtask

  // one llr buffer decoded under two sizes, dci in the first and then in the second
  task automatic test_decode_b2b();
    engine_start(1'b1, 3);
    void'(load_decode_cases("decode_clean.txt"));
    for (int i = 0; i < 16; i++) begin
      job_t job;
      byte llr[EMax];
      dec_case_t item = dec_cases[i];
      dec_case_t other = item;
      addr_t src;
      other.a = (item.a + 4 <= DciAMax && item.a + 28 <= item.e) ? item.a + 4 : item.a - 1;
      if (other.a < 1 || other.a + 24 > item.e) continue;
      demap(item.code, item.e, (i % 2 != 0) ? LlrAwgn : LlrClean, 0.7, 10.0, llr);
      src = llr_buffer(llr, item.e, 1'b0);
      if (i % 4 < 2) begin
        submit_decode_llr(1, item, 3, llr, src, STATUS_OK, ExpectAny, job);
        submit_decode_llr(1, other, 3, llr, src, STATUS_OK, ExpectAny, job);
      end else begin
        submit_decode_llr(1, other, 3, llr, src, STATUS_OK, ExpectAny, job);
        submit_decode_llr(1, item, 3, llr, src, STATUS_OK, ExpectAny, job);
      end
    end
    engine_finish(400_000);
  endtask

  // benchmark code N=512, K=64, L=8
  task automatic test_decode_latency();
    dec_case_t item;
    byte llr[EMax];
    full_job_t entry;
    longint unsigned result_aw;
    longint unsigned resident;
    int first;
    engine_start(1'b0, 3);
    full_start_lists();
    void'(load_decode_cases("decode_bench.txt"));
    item = dec_cases[0];
    demap(item.code, item.e, LlrClean, 0.0, 10.0, llr);
    first = hyp_times.size();
    submit_full(0, item, 3, 0, llr, entry);
    host_drain(200_000);
    resident = verdict_time(first, "decode N=512 K=64 L=8");
    void'(resident_time(entry, result_aw));
    note($sformatf("decode N=512 K=64 L=8, class mask 0x%03h: %0d cycles from llrs resident to the verdict (target 1300)",
                   ConsClassEnable, resident));
    expect_true($sformatf("llrs resident to verdict %0d cycles within 1300", resident),
                resident != 0 && resident <= 1300);
    note($sformatf("  %0d cycles from the last llr beat to the result write", result_aw));
    expect_true($sformatf("last llr beat to result write %0d cycles within 1300", result_aw),
                result_aw != 0 && result_aw <= 1300);
    foreach (job_cycles_seen[i]) begin
      note($sformatf("  %0d cycles in the completion record, from dispatch", job_cycles_seen[i]));
      expect_true($sformatf("completion cycles %0d within 1300", job_cycles_seen[i]),
                  job_cycles_seen[i] <= 1300);
    end
    expect_idle(5000);
  endtask

  // bus activity of one job
  function automatic bit read_seen(addr_t lo, addr_t hi, bit finished);
    foreach (read_log[i]) begin
      if (read_log[i].lo <= hi && read_log[i].hi >= lo && (!finished || read_log[i].last_cycle != 0)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit write_waiting(addr_t lo, addr_t hi);
    foreach (write_log[i]) begin
      if (write_log[i].lo <= hi && write_log[i].hi >= lo && write_log[i].b_cycle == 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wait_for(string what, int event_kind, addr_t lo, addr_t hi, int unsigned limit);
    longint unsigned start_cycle = cycle;
    bit seen = 1'b0;
    while (!seen && cycle - start_cycle < limit) begin
      @(negedge clk);
      case (event_kind)
        0: seen = read_seen(lo, hi, 1'b0);
        1: seen = read_seen(lo, hi, 1'b1);
        default: seen = write_waiting(lo, hi);
      endcase
    end
    expect_true($sformatf("%s within %0d cycles", what, limit), seen);
  endtask

  // abort at each phase of a decode, then decodes that must complete
  task automatic test_decode_abort();
    logic [31:0] value;
    string phase_name[5] = '{"gather", "staged", "mid-decode", "result write", "completion write"};
    dec_case_t long_case;
    engine_start(1'b1, 3);
    void'(load_decode_cases("decode_bench.txt"));
    long_case = dec_cases[0];
    void'(load_decode_cases("decode_clean.txt"));
    for (int phase = 0; phase < 5; phase++) begin
      job_t first;
      job_t second;
      byte llr[EMax];
      dec_case_t item = long_case;
      int unsigned status = (phase <= 2) ? STATUS_ABORTED : STATUS_OK;
      int unsigned alt_status = (phase == 3) ? STATUS_ABORTED : ExpectAny;
      int first_done = cpl_seen.size();
      if (phase == 0) begin
        bus_cfg.read_latency_min = 60;
        bus_cfg.read_latency_max = 120;
        void'(load_decode_cases("decode_long.txt"));
        item = dec_cases[0];
        void'(load_decode_cases("decode_clean.txt"));
      end else if (phase >= 3) begin
        bus_cfg.write_latency_min = 300;
        bus_cfg.write_latency_max = 400;
      end
      demap(item.code, item.e, LlrClean, 0.0, 10.0, llr);
      submit_decode_llr(2, item, 3, llr, llr_buffer(llr, item.e, 1'b0), status, alt_status,
                        first);
      if (phase == 1) begin
        submit_decode_llr(2, item, 3, llr, llr_buffer(llr, item.e, 1'b0), status, alt_status,
                          second);
        job_table[job_key(second.ring, second.slot)].hits = ExpectAny;
      end

      // an aborted job counts the hits it wrote, and check_decode matches them with the model
      if (status != STATUS_OK) begin
        job_table[job_key(first.ring, first.slot)].hits = ExpectAny;
      end
      case (phase)
        0: wait_for("gather started", 0, first.src_lo, first.src_lo + addr_t'(item.e - 1), 20000);
        1: wait_for("second job gathered", 1, second.src_lo + addr_t'((item.e - 1) & ~15),
                    second.src_lo + addr_t'(item.e - 1), 20000);
        2: begin
          longint unsigned wait_start;
          wait_for("gather finished", 1, first.src_lo + addr_t'((item.e - 1) & ~15),
                   first.src_lo + addr_t'(item.e - 1), 20000);

          // rate recovery and construction still follow the gather, so wait for the list
          // engine to take the decode
          wait_start = cycle;
          do begin
            @(negedge clk);
          end while (!(|(u_dut.srch_tree_start_valid & u_dut.tree_srch_start_ready)) &&
                     cycle - wait_start < 20000);
          expect_true("decode started within 20000 cycles", cycle - wait_start < 20000);
          wait_cycles(30);
        end
        3: wait_for("result write issued", 2, first.data_lo, first.data_lo + 31, 40000);
        default: wait_for("completion write issued", 2, cpl_base,
                          cpl_base + addr_t'((CplBytes << cpl_log2) - 1), 40000);
      endcase
      note($sformatf("abort in the %s phase", phase_name[phase]));
      reg_write(ring_reg(2, OffsetRingCtrl), 32'h3);
      host_drain(200_000);
      for (int i = first_done; i < cpl_seen.size(); i++) begin
        note($sformatf("  ring %0d slot %0d status %0d hits %0d", cpl_seen[i].ring,
                       cpl_seen[i].slot, cpl_seen[i].status, cpl_seen[i].hit_count));
      end
      reg_read(ring_reg(2, OffsetRingCtrl), value);
      expect_equal("RING_CTRL(2) after the abort", value, 32'h1);
      bus_random();

      // the decoder serves the next jobs correctly
      for (int j = 0; j < 3; j++) begin
        job_t job;
        item = dec_cases[20 + 3 * phase + j];
        demap(item.code, item.e, LlrClean, 0.0, 10.0, llr);
        submit_decode_llr((j == 0) ? 2 : 0, item, 3, llr, llr_buffer(llr, item.e, 1'b0),
                          STATUS_OK, ExpectAny, job);
      end
      host_drain(200_000);
    end
    engine_finish(10_000);
  endtask

  // read error in the gather and write error on the result
  task automatic test_decode_bus_error();
    engine_start(1'b1, 3);
    void'(load_decode_cases("decode_clean.txt"));
    for (int i = 0; i < 8; i++) begin
      job_t job;
      byte llr[EMax];
      dec_case_t item = dec_cases[i];
      addr_t src;
      demap(item.code, item.e, LlrClean, 0.0, 10.0, llr);
      src = llr_buffer(llr, item.e, 1'b0);
      err_clear();
      if (i % 2 == 0) begin
        err_add_range(src + addr_t'((item.e / 2) & ~15), 16, 1'b0,
                      (i % 4 != 0) ? AXI_RESP_DECERR : AXI_RESP_SLVERR);
        submit_decode_llr(i % RingCount, item, 3, llr, src, STATUS_BUS_ERR, ExpectAny, job);
        job_table[job_key(job.ring, job.slot)].hits = 0;
      end else begin
        submit_decode_llr(i % RingCount, item, 3, llr, src, STATUS_BUS_ERR, ExpectAny, job);
        err_add_range(job.data_lo, HitBytes, 1'b1, AXI_RESP_SLVERR);
        job_table[job_key(job.ring, job.slot)].hits = ExpectAny;
      end
      host_drain(200_000);
      err_clear();
      item = dec_cases[i + 16];
      demap(item.code, item.e, LlrClean, 0.0, 10.0, llr);
      submit_decode_llr(i % RingCount, item, 3, llr, llr_buffer(llr, item.e, 1'b0), STATUS_OK,
                        ExpectAny, job);
      host_drain(200_000);
    end
    engine_finish(10_000);
  endtask

  // eight reads in flight during a long gather
  task automatic test_reads_in_flight();
    dec_case_t item;
    job_t job;
    byte llr[EMax];
    engine_start(1'b1, 3);
    bus_cfg.read_latency_min = 80;
    bus_cfg.read_latency_max = 160;
    bus_cfg.ar_ready_pct = 100;
    void'(load_decode_cases("decode_long.txt"));
    stats_clear();
    foreach (dec_cases[i]) begin
      item = dec_cases[i];
      demap(item.code, item.e, LlrAwgn, 0.8, 10.0, llr);
      submit_decode_llr(0, item, 3, llr, llr_buffer(llr, item.e, 1'b0), STATUS_OK, ExpectAny,
                        job);
    end
    engine_finish(300_000);
    note($sformatf("reads in flight max %0d, interleaved beats %0d, reordered bursts %0d",
                   reads_in_flight_max, reads_interleaved, reads_reordered));
    begin
      int bursts[int];
      foreach (read_log[i]) bursts[int'((read_log[i].hi - read_log[i].lo + 1) / AxiBeatBytes)]++;
      foreach (bursts[beats]) note($sformatf("  %0d read bursts of %0d beats", bursts[beats], beats));
    end
    expect_equal("reads in flight reached", reads_in_flight_max, AxiReadsMax);
  endtask

  // buffers across 4 KB boundaries
  task automatic test_split_4k();
    engine_start(1'b1, 3);
    void'(load_decode_cases("decode_long.txt"));
    foreach (dec_cases[i]) begin
      job_t job;
      byte llr[EMax];
      dec_case_t item = dec_cases[i];
      demap(item.code, item.e, LlrClean, 0.0, 10.0, llr);
      submit_decode_llr(i % RingCount, item, 3, llr, llr_buffer(llr, item.e, 1'b1), STATUS_OK,
                        ExpectAny, job);
    end
    void'(load_encode_cases("encode_grid.txt"));
    for (int i = 0; i < 8; i++) begin
      job_t job;
      submit_encode_at(i % RingCount, enc_cases[enc_cases.size() - 1 - i], 1'b1, job);
    end
    engine_finish(400_000);
    expect_equal("4 KB crossings", boundary_errors, 0);
  endtask

  // completions wait for slow data write responses
  task automatic test_cpl_order();
    engine_start(1'b1, 3);
    bus_cfg.write_latency_min = 100;
    bus_cfg.write_latency_max = 600;
    bus_cfg.reorder = 1'b1;
    void'(load_decode_cases("decode_clean.txt"));
    run_decode_cases(LlrClean, 0.0, 0.0, -1, 1'b0, 12);
    void'(load_encode_cases("encode_grid.txt"));
    for (int i = 0; i < 8; i++) begin
      job_t job;
      submit_encode(i % RingCount, enc_cases[i], STATUS_OK, job);
    end
    engine_finish(600_000);
  endtask

  // heavy backpressure on every channel
  task automatic test_bus_stress();
    engine_start(1'b1, 3);
    bus_cfg.ar_ready_pct = 15;
    bus_cfg.r_valid_pct = 20;
    bus_cfg.aw_ready_pct = 15;
    bus_cfg.w_ready_pct = 20;
    bus_cfg.b_valid_pct = 20;
    lite_ready_pct = 30;
    lite_jitter = 6;
    void'(load_decode_cases("decode_awgn.txt"));
    run_decode_cases(LlrAwgn, 0.6, 1.2, -1, 1'b0, 10);
    void'(load_encode_cases("encode_grid.txt"));
    for (int i = 0; i < 6; i++) begin
      job_t job;
      submit_encode(i % RingCount, enc_cases[i + 10], STATUS_OK, job);
    end
    engine_finish(1_500_000);
  endtask

  // one decode job held on every ring, then RUN
  task automatic test_ring_priority();
    logic [31:0] value;
    byte llr[EMax];
    engine_start(1'b1, 3);
    reg_write(OffsetCtrl, 32'h0);
    void'(load_decode_cases("decode_clean.txt"));
    for (int r = RingCount - 1; r >= 0; r--) begin
      job_t job;
      demap(dec_cases[r].code, dec_cases[r].e, LlrClean, 0.0, 10.0, llr);
      submit_decode_llr(r, dec_cases[r], 3, llr, llr_buffer(llr, dec_cases[r].e, 1'b0),
                        STATUS_OK, ExpectAny, job);
    end
    for (int r = 0; r < RingCount; r++) begin
      do begin
        reg_read(ring_reg(r, OffsetRingHead), value);
      end while (value != 1);
    end
    wait_cycles(100);
    reg_write(OffsetCtrl, 32'h1);
    host_drain(500_000);
    foreach (cpl_seen[i]) begin
      expect_equal($sformatf("ring of completion %0d", i), cpl_seen[i].ring, i);
    end

    // encode jobs pass decode jobs of higher and of lower priority
    void'(load_encode_cases("encode_grid.txt"));
    for (int round = 0; round < 2; round++) begin
      job_t job;
      int enc_ring = round == 0 ? 3 : 0;
      int first = cpl_seen.size();
      reg_write(OffsetCtrl, 32'h0);
      for (int r = 0; r < RingCount; r++) begin
        if (r == enc_ring) continue;
        demap(dec_cases[8 + r].code, dec_cases[8 + r].e, LlrClean, 0.0, 10.0, llr);
        submit_decode_llr(r, dec_cases[8 + r], 3, llr, llr_buffer(llr, dec_cases[8 + r].e, 1'b0),
                          STATUS_OK, ExpectAny, job);
      end
      submit_encode(enc_ring, enc_cases[1], STATUS_OK, job);
      wait_cycles(300);
      reg_write(OffsetCtrl, 32'h1);
      host_drain(500_000);
      expect_true($sformatf("encode on ring %0d completes before the last decode", enc_ring),
                  cpl_seen.size() == first + 4 && cpl_seen[first + 3].ring != enc_ring);
    end
    engine_finish(10_000);
  endtask

  // encoder
  task automatic submit_encode_at(input int ring, input enc_case_t item, input bit straddle_4k,
                                  output job_t job);
    int payload_bytes = (item.a + 7) / 8;
    int out_bytes = (item.e + 7) / 8;
    addr_t src = alloc(payload_bytes + 32, 16);
    addr_t dst = straddle_4k ? alloc_across_4k(out_bytes + 32, 16, 32) : alloc(out_bytes + 32, 16);
    int index = expect_next++;
    mem_fill(src, payload_bytes + 32, Poison);
    for (int i = 0; i < payload_bytes; i++) begin
      byte unsigned value = item.payload[8*i+:8];
      if (i == payload_bytes - 1 && item.a % 8 != 0) begin
        value = value | byte'(8'hFF << (item.a % 8));
      end
      mem_write8(src + addr_t'(i), value);
    end
    mem_fill(dst, out_bytes + 32, Poison);
    enc_expect[index].e = item.e;
    enc_expect[index].code = item.code;
    host_submit(ring, desc_encode(item.a, item.e, src, dst), STATUS_OK, ExpectAny, 0, JobEncode,
                index, 1'b1, job);
    job_set_data(job, (out_bytes + 15) / 16 * 16);
  endtask

  task automatic run_encode_cases(int limit);
    int count = (limit > 0 && limit < enc_cases.size()) ? limit : enc_cases.size();
    for (int i = 0; i < count; i++) begin
      job_t job;
      submit_encode_at($urandom % RingCount, enc_cases[i], 1'b0, job);
    end
  endtask

  task automatic test_encode_grid();
    engine_start(1'b1, 3);
    void'(load_encode_cases("encode_grid.txt"));
    run_encode_cases(0);
    engine_finish(600_000);
  endtask

  task automatic test_encode_two_seg();
    engine_start(1'b1, 3);
    void'(load_encode_cases("encode_two_seg.txt"));
    foreach (enc_cases[i]) begin
      job_t job;
      submit_encode_at(1, enc_cases[i], 1'b0, job);
    end
    engine_finish(600_000);
  endtask

  task automatic test_encode_odd_e();
    engine_start(1'b1, 3);
    void'(load_encode_cases("encode_odd_e.txt"));
    run_encode_cases(0);
    engine_finish(300_000);
  endtask

  task automatic test_encode_bus_error();
    engine_start(1'b1, 3);
    void'(load_encode_cases("encode_grid.txt"));
    for (int i = 0; i < 6; i++) begin
      job_t job;
      submit_encode_at(i % RingCount, enc_cases[i], 1'b0, job);
      job_table[job_key(job.ring, job.slot)].status = STATUS_BUS_ERR;
      err_clear();
      if (i % 2 == 0) begin
        addr_t src = addr_t'(mem_desc_src(job));
        err_add_range(src, 16, 1'b0, AXI_RESP_SLVERR);
      end else begin
        err_add_range(job.data_lo, 16, 1'b1, AXI_RESP_DECERR);
      end
      host_drain(200_000);
      err_clear();
      submit_encode_at(i % RingCount, enc_cases[i + 6], 1'b0, job);
      host_drain(200_000);
    end
    engine_finish(10_000);
  endtask

  function automatic longint unsigned mem_desc_src(job_t job);
    gal_desc_t desc;
    addr_t addr = ring_base[job.ring] + addr_t'(job.slot * DescBytes);
    for (int i = 0; i < DescBytes; i++) begin
      desc[8*i+:8] = mem_read8(addr + addr_t'(i));
    end
    return desc.src_addr;
  endfunction

  // last payload beat to last codeword beat, memory without latency or backpressure
  task automatic test_encode_latency();
    engine_start(1'b0, 3);
    void'(load_encode_cases("encode_latency.txt"));
    foreach (enc_cases[i]) begin
      job_t job;
      addr_t src;
      longint unsigned last_r = 0;
      longint unsigned last_w = 0;
      submit_encode_at(0, enc_cases[i], 1'b0, job);
      src = addr_t'(mem_desc_src(job));
      host_drain(100_000);
      foreach (read_log[j]) begin
        if (read_log[j].lo >= src && read_log[j].lo < src + 256 && read_log[j].last_cycle > last_r)
          last_r = read_log[j].last_cycle;
      end
      foreach (write_log[j]) begin
        if (write_log[j].lo >= job.data_lo && write_log[j].lo < job.data_lo + addr_t'(2048) &&
            write_log[j].last_w_cycle > last_w)
          last_w = write_log[j].last_w_cycle;
      end
      note($sformatf("encode a=%0d e=%0d: %0d cycles from the last payload beat to the last codeword beat (target 600)",
                     enc_cases[i].a, enc_cases[i].e, last_w - last_r));
      expect_true($sformatf("encode a=%0d e=%0d within 600 cycles", enc_cases[i].a, enc_cases[i].e),
                  last_r != 0 && last_w > last_r && last_w - last_r <= 600);
    end
    engine_finish(10_000);
  endtask

  // the valid ends of every range run normally
  task automatic test_desc_edges();
    engine_start(1'b1, 3);
    void'(load_decode_cases("decode_edges.txt"));
    foreach (dec_cases[i]) begin
      job_t job;
      byte llr[EMax];
      dec_case_t item = dec_cases[i];
      item.rnti_count = 4;
      item.rnti[3] = item.rnti[item.rnti_index] ^ 16'h0001;
      demap(item.code, item.e, LlrClean, 0.0, 10.0, llr);
      submit_decode_llr(i % RingCount, item, (i % 2) * 3, llr, llr_buffer(llr, item.e, 1'b0),
                        STATUS_OK, ExpectAny, job);
    end
    void'(load_encode_cases("encode_edges.txt"));
    run_encode_cases(0);
    engine_finish(400_000);
  endtask

  // every path of a DECODE and an ENCODE job at N = 128, short enough for a netlist run
  task automatic test_gate_smoke();
    int unsigned services = irq_services;
    int decodes;
    int encodes;
    engine_start(1'b0, 3);
    decodes = load_decode_cases("gate_smoke_decode.txt");
    run_decode_cases(LlrClean, 0.0, 0.0, 1, 1'b1, 0);
    encodes = load_encode_cases("gate_smoke_encode.txt");
    run_encode_cases(0);
    engine_finish(200_000);
    expect_equal("jobs completed", jobs_completed, decodes + encodes);
    expect_equal("decodes that the model expects to hit", model_hits, decodes);
    expect_true("completions collected on the interrupt", irq_services > services);
  endtask
