  // repetition sums that saturate and then turn
  localparam int RepTurnCopy = 5;
  localparam int RepCopiesMin = 7;

  function automatic int llr_saturate(int value);
    return (value > 127) ? 127 : (value < -127) ? -127 : value;
  endfunction

  // Kind 0 puts every copy on the side of the code bit until the sum has saturated, and up to 160
  // against it in the last copies. Kind 1 puts every copy against the bit until the sum has
  // saturated, and four to six on its side at the end. Either way the recovered llr holds only
  // when each addition saturates in ascending k.
  function automatic void rep_turn_llrs(dec_case_t item, int n, int kind, output byte llr[EMax]);
    for (int i = 0; i < EMax; i++) llr[i] = 0;
    for (int m = 0; m < n; m++) begin
      int copies = (item.e - m + n - 1) / n;
      byte with_bit = item.code[m] ? -8'sd32 : 8'sd31;
      byte against_bit = item.code[m] ? 8'sd31 : -8'sd32;
      for (int c = 0; c < copies; c++) llr[m+c*n] = with_bit;
      if (kind == 0) begin
        int against = urange(0, 160);
        for (int c = copies - 1; c >= RepTurnCopy && against > 0; c--) begin
          int take = (against > 31) ? 31 : against;
          llr[m+c*n] = item.code[m] ? byte'(take) : byte'(-take);
          against -= take;
        end
      end else begin
        int turn = copies - urange(4, 6);
        for (int c = 0; c < turn; c++) llr[m+c*n] = against_bit;
      end
    end
  endfunction

  // root positions whose saturating sum differs from the saturated exact sum
  function automatic int rep_order_count(byte llr[EMax], int e, int n);
    int count = 0;
    for (int m = 0; m < n; m++) begin
      int running = 0;
      int total = 0;
      for (int k = m; k < e; k += n) begin
        running = llr_saturate(running + int'(llr[k]));
        total += int'(llr[k]);
      end
      if (running != llr_saturate(total)) count++;
    end
    return count;
  endfunction

  function automatic int rep_code_breaks(dec_case_t item, int n);
    int count = 0;
    for (int k = n; k < item.e; k++) begin
      if (item.code[k] != item.code[k%n]) count++;
    end
    return count;
  endfunction

  task automatic test_corner_rep_order();
    int frames = 0;
    int hits = 0;
    int metric_hits = 0;
    watchdog_raise(4_000_000);
    engine_start(1'b1, 3);
    full_start_lists();
    void'(load_decode_cases("corner_rep.txt"));
    foreach (dec_cases[i]) begin
      int n = code_n(dec_cases[i].a, dec_cases[i].e);
      string who = $sformatf("a=%0d e=%0d n=%0d", dec_cases[i].a, dec_cases[i].e, n);
      expect_true({who, ": at least seven copies of every bit"},
                  n != 0 && dec_cases[i].e >= RepCopiesMin * n);
      expect_equal({who, ": code bits that break the repetition"},
                   rep_code_breaks(dec_cases[i], n), 0);
      for (int kind = 0; kind < 2; kind++) begin
        byte llr[EMax];
        int turned;
        rep_turn_llrs(dec_cases[i], n, kind, llr);
        turned = rep_order_count(llr, dec_cases[i].e, n);
        note($sformatf("%s kind %0d: %0d of %0d root llrs depend on the order of the additions",
                       who, kind, turned, n));
        expect_true($sformatf("%s kind %0d: %0d root llrs that depend on the order", who, kind,
                              turned), turned * 16 >= n);
        for (int l = 0; l < ListSizes; l++) begin
          full_job_t entry;
          submit_full($urandom % RingCount, dec_cases[i], l, (l % 2 == 0) ? 0 : AbandonDefault,
                      llr, entry);
          frames++;
          if (dec_expect[entry.index].hit) begin
            hits++;
            if (dec_expect[entry.index].abs_metric != 0) metric_hits++;
          end
        end
      end
    end
    note($sformatf("%0d frames, %0d hits in the model, %0d of them with a metric above 0", frames,
                   hits, metric_hits));
    expect_true("the model finds hits with a metric above 0", metric_hits >= frames / 4);
    engine_finish(2_000_000);
  endtask

  // erased llrs with the abandonment rule on, frames with a run of them, and thresholds at the
  // ends of their range
  localparam int ThresholdLeast = 32'h0001_0001;
  localparam int ThresholdMost = 32'hFFFF_FFFF;

  function automatic region_t region_erased(int cce_count);
    region_t region = region_noise(cce_count);
    for (int i = 0; i < cce_count * CceLlrs; i++) region_put(region_llr_addr(region, 0, i), 0);
    return region;
  endfunction

  // noisy llrs with a run of 10% to 35% of them erased
  function automatic void llr_erase_run(dec_case_t item, output byte llr[EMax]);
    int length = item.e * urange(10, 35) / 100;
    int first = urange(0, item.e - length);
    demap(item.code, item.e, LlrAwgn, 0.5, 10.0, llr);
    for (int k = first; k < first + length; k++) llr[k] = 0;
  endfunction

  task automatic test_corner_zero_rule();
    int least_ended = 0;
    int least_runs = 0;
    int run_hits = 0;
    int run_frames = 0;
    watchdog_raise(4_000_000);
    engine_start(1'b1, 3);
    full_start_lists();
    srch_load("search_dci.txt");
    void'(load_decode_cases("decode_cover.txt"));
    foreach (dec_cases[i]) begin
      byte llr[EMax];
      full_job_t entry;
      demap(dec_cases[i].code, dec_cases[i].e, LlrZero, 0.0, 0.0, llr);
      submit_full($urandom % RingCount, dec_cases[i], (i + 2) % ListSizes, AbandonDefault, llr,
                  entry);
      for (int l = 0; l < ListSizes; l++) begin
        llr_erase_run(dec_cases[i], llr);
        submit_full($urandom % RingCount, dec_cases[i], l, AbandonDefault, llr, entry);
        run_frames++;
        if (dec_expect[entry.index].hit) run_hits++;
      end

      // the least threshold ends a noisy decode at its first node with a metric
      demap(dec_cases[i].code, dec_cases[i].e, LlrAwgn, 0.9, 10.0, llr);
      submit_full($urandom % RingCount, dec_cases[i], i % ListSizes, ThresholdLeast, llr, entry);
      least_runs++;
      if (entry.early_end == 2) least_ended++;

      for (int k = 0; k < dec_cases[i].e; k++) llr[k] = llr_quantize(6.0 * gauss());
      submit_full($urandom % RingCount, dec_cases[i], (i + 1) % ListSizes, ThresholdMost, llr,
                  entry);
    end
    note($sformatf("erased runs: %0d of %0d frames decoded by the model", run_hits, run_frames));
    expect_true("frames with an erased run both pass and fail in the model",
                run_hits > 0 && run_hits < run_frames);
    note($sformatf("least threshold: %0d of %0d noisy decodes abandoned in the model",
                   least_ended, least_runs));
    expect_true("the least threshold abandons most noisy decodes", least_ended * 2 > least_runs);

    // an erased control region under two sizes, a candidate at every level
    for (int round = 0; round < 4; round++) begin
      region_t region = region_erased(32);
      cand_t cands[$];
      srch_param_t param;
      job_t job;
      for (int l = 0; l < 5; l++) cands.push_back(cand_t'{CoverStarts[l], SearchLevels[l]});
      param = srch_param(40, (round % 2 == 0) ? 57 : 0, round, RntiMax, srch_dci[0].rnti);
      param.threshold = (round < 2) ? AbandonDefault : 0;
      submit_search(round % RingCount, region, cands, param, job);
      expect_equal($sformatf("erased region round %0d: status in the reference", round),
                   srch_status[job.case_index], STATUS_OK);
    end
    engine_finish(2_000_000);
  endtask

  // one cce set under two sizes with a single hit, at the list sizes below 8, four rntis and the
  // rule on and off
  task automatic test_corner_two_sizes();
    int pairs[4][2] = '{'{40, 57}, '{57, 40}, '{40, 100}, '{100, 40}};
    int jobs = 0;
    search_start(1'b1);
    srch_load("search_dci.txt");
    foreach (pairs[p]) begin
      for (int level = 1; level <= 16; level *= 2) begin
        for (int l = 0; l < 3; l++) begin
          region_t region = region_noise(32);
          cand_t cands[$];
          srch_param_t param;
          job_t job;
          int dci;
          cand_t cand = cand_t'{16, level};
          string who = $sformatf("sizes %0d and %0d at level %0d, L=%0d", pairs[p][0],
                                 pairs[p][1], level, 1 << l);
          cands.push_back(cand);
          dci = srch_plant(region, cand, 40, 8.0);
          if (dci < 0) continue;
          param = srch_param(pairs[p][0], pairs[p][1], l, RntiMax, srch_dci[dci].rnti);
          param.threshold = (jobs % 2 == 0) ? AbandonDefault : 0;
          submit_search(jobs % RingCount, region, cands, param, job);
          jobs++;
          expect_equal({who, ": reference hits"}, srch_hits[job.case_index].size(), 1);
          if (srch_hits[job.case_index].size() == 1) begin
            expect_equal({who, ": reference hit size"}, srch_hits[job.case_index][0].a_len, 40);
            expect_equal({who, ": reference hit rnti"}, srch_hits[job.case_index][0].rnti,
                         srch_dci_rnti(dci));
          end
        end
      end
    end
    host_drain(2_000_000);
    note($sformatf("%0d searches, %0d model decodes", jobs, srch_decodes));
    expect_idle(5000);
  endtask

  // abort of a two-size search with the rule on, at a random time
  task automatic test_corner_abort_sizes();
    logic [31:0] value;
    int plants[4][2] = '{'{1, 40}, '{6, 57}, '{13, 40}, '{17, 57}};
    search_start(1'b1);
    srch_load("search_dci.txt");
    for (int round = 0; round < 4; round++) begin
      region_t region = region_noise(112);
      cand_t cands[$];
      srch_param_t param;
      job_t job;
      longint unsigned abort_cycle;
      int first_done = cpl_seen.size();
      int late;

      // twelve al4 candidates, then eight al8 ones on blocks of their own
      for (int c = 0; c < 12; c++) cands.push_back(cand_t'{4 * c, 4});
      for (int c = 0; c < 8; c++) cands.push_back(cand_t'{48 + 8 * c, 8});
      foreach (plants[i]) void'(srch_plant(region, cands[plants[i][0]], plants[i][1], 4.0));
      param = srch_param(40, 57, round, RntiMax, srch_dci[0].rnti);
      param.threshold = AbandonDefault;
      submit_search(2, region, cands, param, job);
      job_table[job_key(job.ring, job.slot)].status = STATUS_ABORTED;
      job_table[job_key(job.ring, job.slot)].alt_status = STATUS_OK;
      job_table[job_key(job.ring, job.slot)].hits = ExpectAny;
      wait_cycles(urange(300, 8000));
      note($sformatf("abort of a two-size search at L=%0d, %0d cycles after its submission",
                     1 << round, cycle - job.submit_cycle));
      reg_write(ring_reg(2, OffsetRingCtrl), 32'h3);
      abort_cycle = cycle;
      host_drain(400_000);
      expect_equal($sformatf("round %0d: completions of the aborted search", round),
                   cpl_seen.size(), first_done + 1);
      if (cpl_seen.size() == first_done + 1) begin
        note($sformatf("  status %0d, %0d hits of %0d in the reference",
                       cpl_seen[first_done].status, cpl_seen[first_done].hit_count,
                       srch_hits[job.case_index].size()));
      end
      late = hit_writes_after(job.data_lo, srch_cand_count[job.case_index] * HitBytes,
                              abort_cycle + 16);
      expect_equal($sformatf("round %0d: hit writes issued after the abort", round), late, 0);
      reg_read(ring_reg(2, OffsetRingCtrl), value);
      expect_equal("RING_CTRL(2) after the abort", value, 32'h1);

      // the next searches carry no stale hit
      for (int j = 0; j < 2; j++) begin
        job_t next;
        random_search(j == 0 ? 2 : 0, 12, 1'b0, next);
      end
      host_drain(1_000_000);
      if (cpl_seen.size() > first_done) begin
        expect_equal($sformatf("round %0d: writes to the hit buffer after its completion", round),
                     hit_writes_after(job.data_lo, srch_cand_count[job.case_index] * HitBytes,
                                      cpl_seen_cycle[first_done]), 0);
      end
    end
    expect_idle(5000);
  endtask

  // edges since rst_n last rose, counted at each rising clock edge from the values before it
  int reset_edge = -1;
  int lite_ready_rise[3];
  int lite_accept_edge[2];
  string reset_edge_high;

  function automatic string outputs_high();
    string high = "";
    if (irq) high = {high, " irq"};
    if (m_axi_awvalid) high = {high, " m_axi_awvalid"};
    if (m_axi_wvalid) high = {high, " m_axi_wvalid"};
    if (m_axi_arvalid) high = {high, " m_axi_arvalid"};
    if (m_axi_bready) high = {high, " m_axi_bready"};
    if (m_axi_rready) high = {high, " m_axi_rready"};
    if (s_axil_awready) high = {high, " s_axil_awready"};
    if (s_axil_wready) high = {high, " s_axil_wready"};
    if (s_axil_arready) high = {high, " s_axil_arready"};
    if (s_axil_bvalid) high = {high, " s_axil_bvalid"};
    if (s_axil_rvalid) high = {high, " s_axil_rvalid"};
    return high;
  endfunction

  always @(posedge clk) begin
    if (reset_edge >= 0 && reset_edge < 16) begin
      reset_edge <= reset_edge + 1;

      // the values of the cycle that ends at edge reset_edge + 1
      if (reset_edge < 2 && outputs_high() != "") begin
        reset_edge_high = {reset_edge_high, $sformatf(" edge %0d:%s", reset_edge + 1,
                                                      outputs_high())};
      end
      if (s_axil_awready && lite_ready_rise[0] < 0) lite_ready_rise[0] = reset_edge;
      if (s_axil_wready && lite_ready_rise[1] < 0) lite_ready_rise[1] = reset_edge;
      if (s_axil_arready && lite_ready_rise[2] < 0) lite_ready_rise[2] = reset_edge;
      if (s_axil_arvalid && s_axil_arready && lite_accept_edge[0] < 0) begin
        lite_accept_edge[0] = reset_edge + 1;
      end
      if (s_axil_awvalid && s_axil_awready && lite_accept_edge[1] < 0) begin
        lite_accept_edge[1] = reset_edge + 1;
      end
    end
  end

  // reset asserted between clock edges, for less than a cycle or for several, alone or with jobs
  // running, and a read and a write presented together at each of the first edges after it
  task automatic test_corner_reset_async();
    dec_case_t bench;
    start(1'b1);
    void'(load_decode_cases("decode_bench.txt"));
    bench = dec_cases[0];
    srch_load("search_dci.txt");
    void'(load_encode_cases("encode_two_seg.txt"));
    reset_watch = 1'b1;
    for (int round = 0; round < 8; round++) begin
      bit traffic = round % 2 == 1;
      bit short_pulse = (round / 2) % 2 == 0;
      int access_edge = round / 2;
      logic [31:0] id_value;
      logic [31:0] value;
      logic [1:0] read_resp;
      logic [1:0] write_resp;
      logic [31:0] timer_value = 32'h0000_1357 + 32'(round);
      longint unsigned reset_cycle;
      addr_t old_lo;
      addr_t old_hi;
      string who = $sformatf("round %0d (%0s, %0s pulse, access at edge %0d)", round,
                             traffic ? "jobs running" : "alone",
                             short_pulse ? "sub-cycle" : "multi-cycle", access_edge);

      old_lo = alloc_next;
      note(who);
      host_setup(3, 4, 1'b1);
      start_service(1'b1);
      reg_write(OffsetCoalTimer, 32'h0000_4321);
      if (traffic) begin
        job_t job;
        region_t region;
        cand_t cands[$];
        byte llr[EMax];
        abort_search(job, region, cands);
        demap(bench.code, bench.e, LlrClean, 0.0, 10.0, llr);
        submit_decode_llr(1, bench, 3, llr, llr_buffer(llr, bench.e, 1'b0), STATUS_OK, ExpectAny,
                          job);
        submit_encode(3, enc_cases[round % enc_cases.size()], STATUS_OK, job);
        wait_cycles(urange(200, 1500));
      end
      old_hi = alloc_next;
      service_on = 1'b0;
      while (service_busy) @(negedge clk);

      // assertion in the high phase of the clock, checked before the next edge
      @(posedge clk);
      #(0.1 + 0.1 * real'(round % 4));
      rst_n = 1'b0;
      lite_idle();
      reset_cycle = cycle;
      #0.05;
      expect_equal({who, ": outputs high just after rst_n fell between edges:",
                    outputs_high()}, outputs_high() == "", 1);
      if (short_pulse) begin
        #0.3;
      end else begin
        wait_cycles(urange(1, 4));
        #0.2;
      end

      // release between edges, then the accesses
      reset_edge = 0;
      reset_edge_high = "";
      lite_ready_rise = '{-1, -1, -1};
      lite_accept_edge = '{-1, -1};
      rst_n = 1'b1;
      if (access_edge > 0) begin
        repeat (access_edge) @(posedge clk);
        #0.2;
      end
      lite_busy = 1'b1;
      fork
        lite_read_raw(OffsetId, 0, id_value, read_resp);
        lite_write_raw(OffsetCoalTimer, timer_value, 4'hF, 0, write_resp);
      join
      lite_busy = 1'b0;
      wait (reset_edge >= 16);
      reset_edge = -1;

      expect_equal({who, ": outputs high up to the edge at which the block leaves reset:",
                    reset_edge_high}, reset_edge_high == "", 1);
      expect_equal({who, ": edges to the rise of awready, wready and arready"},
                   {lite_ready_rise[0], lite_ready_rise[1], lite_ready_rise[2]}, {32'd3, 32'd3,
                                                                                  32'd3});
      expect_equal({who, ": edges to the acceptance of the read and the write address"},
                   {lite_accept_edge[0], lite_accept_edge[1]},
                   {32'((access_edge + 1 > 4) ? access_edge + 1 : 4),
                    32'((access_edge + 1 > 4) ? access_edge + 1 : 4)});
      expect_equal({who, ": ID read in the first cycles after reset"}, id_value, IdValue);
      expect_equal({who, ": response of that read"}, read_resp, AXI_RESP_OKAY);
      expect_equal({who, ": response of the COAL_TIMER write"}, write_resp, AXI_RESP_OKAY);
      reg_read(OffsetCoalTimer, value);
      expect_equal({who, ": COAL_TIMER written in the first cycles after reset"}, value,
                   timer_value);
      reg_write(OffsetCoalTimer, 32'h0);
      check_reset_values();
      host_model_clear();

      host_setup(3, 4, 1'b1);
      start_service(1'b1);
      reset_clean_jobs(round);
      service_on = 1'b0;
      while (service_busy) @(negedge clk);
      check_no_access(old_lo, old_hi, reset_cycle, who);
    end
    reset_watch = 1'b0;
    expect_idle(5000);
  endtask
