  // front end of one hypothesis on an idle engine, from its first llr read to the decode's
  // start request, at every level of the benchmark with ideal and with random memory
  localparam int unsigned FrontEndCycles = 600;

  task automatic test_front_end_time();
    longint unsigned worst = 0;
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
        if (|u_dut.srch_tree_start_valid) start_cycle = cycle;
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
    expect_idle(5000);
  endtask
