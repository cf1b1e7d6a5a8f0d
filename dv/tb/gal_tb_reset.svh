  // quiet outputs in reset
  // the block leaves reset on the second rising edge after rst_n rises, so the values sampled at
  // that edge and the one before it must still be low
  bit reset_watch;
  int reset_release_edges = 3;
  int unsigned reset_quiet_samples;

  always @(posedge clk) begin
    if (reset_watch && (!rst_n || reset_release_edges < 2)) begin
      string high;
      high = "";
      reset_quiet_samples++;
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
      if (high != "") begin
        fail($sformatf("high %s (rst_n %0b, edge %0d after release):%s",
                       rst_n ? "before the block left reset" : "in reset", rst_n,
                       reset_release_edges + 1, high));
      end
    end
    if (!rst_n) begin
      reset_release_edges <= 0;
    end else if (reset_release_edges < 3) begin
      reset_release_edges <= reset_release_edges + 1;
    end
  end

  task automatic reset_pulse(input int unsigned hold, output longint unsigned reset_cycle);
    service_on = 1'b0;
    while (service_busy) @(negedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    lite_idle();
    reset_cycle = cycle;
    wait_cycles(hold);
    rst_n = 1'b1;
  endtask

  // no access to the buffers, rings and completion ring of the jobs from before a reset
  function automatic void check_no_access(addr_t lo, addr_t hi, longint unsigned after,
                                          string who);
    int reads = 0;
    int writes = 0;
    foreach (read_log[i]) begin
      if (read_log[i].cycle > after && read_log[i].lo < hi && read_log[i].hi >= lo) reads++;
    end
    foreach (write_log[i]) begin
      if (write_log[i].aw_cycle > after && write_log[i].lo < hi && write_log[i].hi >= lo) writes++;
    end
    expect_equal($sformatf("reads of %s after the reset", who), reads, 0);
    expect_equal($sformatf("writes of %s after the reset", who), writes, 0);
  endfunction

  // jobs of every kind that must all complete exactly after a reset
  task automatic reset_clean_jobs(int round);
    job_t job;
    byte llr[EMax];
    dec_case_t item = srch_dci[(7 * round) % srch_dci.size()];
    demap(item.code, item.e, LlrClean, 0.0, 10.0, llr);
    submit_decode_llr(1, item, 3, llr, llr_buffer(llr, item.e, 1'b0), STATUS_OK, ExpectAny, job);
    submit_encode_at(0, enc_cases[(round + 1) % enc_cases.size()], 1'b0, job);
    random_search(2, 6, 1'b0, job);
    host_drain(400_000);
    expect_equal("jobs completed after the reset", jobs_completed, 3);

    // host_setup moves the rings, which is refused while they are enabled
    for (int r = 0; r < RingCount; r++) begin
      reg_write(ring_reg(r, OffsetRingCtrl), 32'h0);
    end
  endtask

  // a reset with the encoder, the decoder and a search busy and completions left uncollected
  task automatic test_reset_quiet();
    dec_case_t bench;
    start(1'b1);
    void'(load_decode_cases("decode_bench.txt"));
    bench = dec_cases[0];
    srch_load("search_dci.txt");
    void'(load_encode_cases("encode_two_seg.txt"));
    reset_watch = 1'b1;
    for (int round = 0; round < 4; round++) begin
      job_t job;
      region_t region;
      cand_t cands[$];
      byte llr[EMax];
      logic [31:0] value;
      logic [1:0] resp;
      longint unsigned reset_cycle;
      longint unsigned wait_start;
      int unsigned samples = reset_quiet_samples;
      addr_t old_lo = alloc_next;
      addr_t old_hi;
      host_setup(3, 4, 1'b1);
      for (int i = 0; i < 2; i++) begin
        host_submit(0, desc_bad(i), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0, 1'b1, job);
      end
      abort_search(job, region, cands);
      demap(bench.code, bench.e, LlrClean, 0.0, 10.0, llr);
      submit_decode_llr(1, bench, 3, llr, llr_buffer(llr, bench.e, 1'b0), STATUS_OK, ExpectAny,
                        job);
      submit_encode(3, enc_cases[round % enc_cases.size()], STATUS_OK, job);
      old_hi = alloc_next;
      wait_start = cycle;
      while (!irq && cycle - wait_start < 3000) @(negedge clk);
      wait_cycles(urange(100, 1000));
      expect_true($sformatf("round %0d: irq high before the reset", round), irq);

      reset_pulse(round + 1, reset_cycle);
      lite_busy = 1'b1;
      lite_read_raw(OffsetIrqStatus, 0, value, resp);
      lite_busy = 1'b0;
      expect_equal("IRQ_STATUS read in the first cycle after reset", value, 0);
      expect_equal("response of that read", resp, AXI_RESP_OKAY);
      expect_true($sformatf("round %0d: irq low after the reset", round), !irq);
      expect_true($sformatf("round %0d: %0d samples in reset and up to its release",
                            round, reset_quiet_samples - samples),
                  reset_quiet_samples - samples >= round + 3);
      check_reset_values();
      host_model_clear();

      host_setup(3, 4, 1'b1);
      start_service(1'b1);
      reset_clean_jobs(round);
      service_on = 1'b0;
      while (service_busy) @(negedge clk);
      check_no_access(old_lo, old_hi, reset_cycle, $sformatf("the jobs of round %0d", round));
    end
    reset_watch = 1'b0;
    expect_idle(5000);
  endtask

  // a reset in each phase of a two-segment ENCODE, with the decoder busy beside it
  task automatic test_reset_encode();
    string phase_name[4] = '{"payload read", "construction", "first codeword write",
                             "last codeword write"};
    dec_case_t bench;
    start(1'b1);
    void'(load_decode_cases("decode_bench.txt"));
    bench = dec_cases[0];
    srch_load("search_dci.txt");
    void'(load_encode_cases("encode_two_seg.txt"));
    reset_watch = 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      job_t job;
      job_t encode;
      region_t region;
      cand_t cands[$];
      byte llr[EMax];
      logic [31:0] value;
      logic [1:0] resp;
      longint unsigned reset_cycle;
      enc_case_t item = enc_cases[(phase == 3) ? 1 : phase];
      int payload_bytes = (item.a + 7) / 8;
      int out_bytes = (item.e + 7) / 8;
      addr_t old_lo = alloc_next;
      addr_t old_hi;
      bus_random();
      if (phase == 0) begin
        bus_cfg.read_latency_min = 200;
        bus_cfg.read_latency_max = 300;
      end else if (phase >= 2) begin
        bus_cfg.write_latency_min = 300;
        bus_cfg.write_latency_max = 400;
      end
      host_setup(3, 4, 1'b1);
      start_service(1'b1);
      abort_search(job, region, cands);
      demap(bench.code, bench.e, LlrClean, 0.0, 10.0, llr);
      submit_decode_llr(1, bench, 3, llr, llr_buffer(llr, bench.e, 1'b0), STATUS_OK, ExpectAny,
                        job);
      submit_encode(0, item, STATUS_OK, encode);
      old_hi = alloc_next;
      case (phase)
        0: wait_for("payload read issued", 0, encode.src_lo, encode.src_lo + 15, 20000);
        1: begin
          wait_for("payload read", 1, encode.src_lo + addr_t'((payload_bytes - 1) & ~15),
                   encode.src_lo + addr_t'(payload_bytes - 1), 20000);
          wait_cycles(urange(2, 40));
        end
        2: wait_for("codeword write issued", 2, encode.data_lo, encode.data_lo + 15, 60000);
        default: wait_for("last codeword write issued", 2,
                          encode.data_lo + addr_t'((out_bytes - 1) & ~15),
                          encode.data_lo + addr_t'(out_bytes - 1), 80000);
      endcase
      note($sformatf("reset in the %s phase of a=%0d e=%0d", phase_name[phase], item.a, item.e));

      reset_pulse(urange(1, 5), reset_cycle);
      lite_busy = 1'b1;
      lite_read_raw(OffsetStatus, 0, value, resp);
      lite_busy = 1'b0;
      expect_equal($sformatf("STATUS read in the first cycle after the reset in the %s phase",
                             phase_name[phase]), value, 32'h8);
      check_reset_values();
      host_model_clear();
      bus_random();

      host_setup(3, 4, 1'b1);
      start_service(1'b1);
      reset_clean_jobs(phase);
      check_no_access(old_lo, old_hi, reset_cycle,
                      $sformatf("the jobs of the %s phase", phase_name[phase]));
    end
    reset_watch = 1'b0;
    expect_idle(5000);
  endtask
