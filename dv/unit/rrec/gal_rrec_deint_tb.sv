module gal_rrec_deint_tb;
  import gal_pkg::*;

  localparam int unsigned Lanes = GatherLanes;
  localparam int unsigned LlrW = ChLlrW;
  localparam int unsigned SegEMax = 8192;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned CountW = $clog2(Lanes + 1);
  localparam int unsigned SegEW = $clog2(SegEMax + 1);
  localparam int unsigned WatchdogCycles = 20_000_000;
  localparam int unsigned CaseCycles = 100_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic seg_valid = 1'b0;
  logic seg_ready;
  logic [SegEW-1:0] seg_e = '0;
  logic [LaneW-1:0] seg_first = '0;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [Lanes-1:0][LlrW-1:0] in_llr = '0;
  logic [CountW-1:0] in_count = '0;
  logic in_last = 1'b0;
  logic in_err = 1'b0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [Lanes-1:0][LlrW-1:0] out_llr;
  logic [CountW-1:0] out_count;
  logic out_last;
  logic out_err;

  int seed = 1;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  int in_gap_percent = 0;
  int out_stall_percent = 0;
  longint first_take_cycle = -1;
  longint last_take_cycle = 0;
  int wr_cycles = 0;
  int rd_cycles = 0;
  int timed_cases = 0;
  int budget_misses = 0;
  int resets_done = 0;
  int mid_beat_cases = 0;
  int worst_margin = 1 << 30;
  int worst_margin_e = 0;
  bit rate_watch = 1'b0;
  bit write_walking;
  bit in_stalled;
  longint first_in_cycle;
  longint last_in_cycle;
  longint first_out_cycle;
  longint last_out_cycle;
  int out_beats;
  int write_stalls;
  int ready_cycles;
  int ready_span;
  int rate_cases = 0;
  int rate_misses = 0;
  int rate_lane_cases = 0;
  int rate_ready_cases = 0;
  int rate_held_cases = 0;
  bit beat_held;
  int least_read_slack = 1 << 30;
  int least_write_slack = 1 << 30;
  string least_read_case;
  string least_write_case;
  bit ready_paced = 1'b0;
  bit ready_started;
  int ready_low;
  int ready_run;
  int unsigned ready_state;
  int ready_left;
  bit ready_high;
  string cases_path = "cases.txt";

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR watchdog after %0d cycles", cycle);
      $display("TEST rrec_deint FAIL");
      $finish;
    end
  end

  // Inputs change at the falling edge and are sampled a step later, so that the testbench never
  // races the rising edge.
  always @(negedge clk) begin
    #1;
    if (rst_n && dut.wr_count != '0) wr_cycles++;
    if (rst_n && dut.rd_count != '0) rd_cycles++;
  end

  // port handshakes of a rate case, sampled after the testbench has driven its inputs. The
  // read-out is counted in ready cycles, the cycles from the first beat taken to the last in
  // which out_ready is high, because only those offer a beat the chance to be taken. A ready
  // cycle without a beat is a read stall
  always @(negedge clk) begin
    #2;
    if (rate_watch && rst_n) begin
      if (in_valid && in_ready) begin
        if (first_in_cycle < 0) first_in_cycle = cycle;
        last_in_cycle = cycle;
        if (in_stalled) write_walking = 1'b1;
      end
      if (in_valid && !in_ready && first_in_cycle >= 0) begin
        in_stalled = 1'b1;
        if (write_walking) write_stalls++;
      end
      if (out_valid && !out_ready) beat_held = 1'b1;
      if (out_valid && out_ready && first_out_cycle < 0) first_out_cycle = cycle;
      if (out_ready && first_out_cycle >= 0) ready_cycles++;
      if (out_valid && out_ready) begin
        last_out_cycle = cycle;
        ready_span = ready_cycles;
        out_beats++;
      end
    end
  end

  gal_rrec_deint #(
      .Lanes(Lanes),
      .LlrW (LlrW),
      .EMax (SegEMax)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .seg_valid(seg_valid),
      .seg_ready(seg_ready),
      .seg_e    (seg_e),
      .seg_first(seg_first),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_llr   (in_llr),
      .in_count (in_count),
      .in_last  (in_last),
      .in_err   (in_err),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_llr  (out_llr),
      .out_count(out_count),
      .out_last (out_last),
      .out_err  (out_err)
  );

  function automatic int side_of(int e);
    int side = 0;
    while (side * (side + 1) / 2 < e) side++;
    return side;
  endfunction

  // out_ready of a rate case, in runs of 1 to ready_run cycles from a xorshift generator of
  // the case's own seed. The pattern starts in the first cycle in which out_valid is high, so
  // that a long run does not end before the read-out starts
  function automatic int unsigned ready_next();
    ready_state ^= ready_state << 13;
    ready_state ^= ready_state >> 17;
    ready_state ^= ready_state << 5;
    return ready_state;
  endfunction

  function automatic bit ready_draw();
    if (ready_left == 0) begin
      ready_left = 1 + int'(ready_next() % ready_run);
      ready_high = int'(ready_next() % 100) >= ready_low;
    end
    ready_left--;
    return ready_high;
  endfunction

  task automatic error(string text);
    errors++;
    if (errors <= 20) $display("ERROR %s", text);
  endtask

  // received order, lanes first to 15 of the first beat, then whole beats
  task automatic drive(input int e, input int first, input int received[], input bit err_beat);
    int sent = 0;
    int beat = 0;
    bit taken;
    seg_e = SegEW'(e);
    seg_first = LaneW'(first);
    seg_valid = 1'b1;
    do begin
      #1 taken = seg_ready;
      @(negedge clk);
    end while (!taken);
    seg_valid = 1'b0;
    while (sent < e) begin
      int lane0 = (beat == 0) ? first : 0;
      int take = Lanes - lane0;
      if (take > e - sent) take = e - sent;
      while ($urandom_range(
          99
      ) < in_gap_percent) begin
        in_valid = 1'b0;
        @(negedge clk);
      end
      for (int l = 0; l < Lanes; l++) begin
        in_llr[l] = LlrW'($urandom);
      end
      for (int l = 0; l < take; l++) begin
        in_llr[lane0+l] = LlrW'(received[sent+l]);
      end
      in_count = CountW'(lane0 + take);
      in_last  = (sent + take == e);
      in_err   = err_beat && beat == 1;
      in_valid = 1'b1;
      do begin
        #1 taken = in_ready;
        if (taken && first_take_cycle < 0) first_take_cycle = cycle;
        @(negedge clk);
      end while (!taken);
      sent += take;
      beat++;
    end
    in_valid = 1'b0;
    in_last  = 1'b0;
  endtask

  task automatic collect(input int e, input int expected[], input bit err_beat);
    int got = 0;
    bit done = 0;
    while (!done) begin
      if (ready_paced) begin
        if (out_valid) ready_started = 1'b1;
        out_ready = ready_started ? ready_draw() : 1'b1;
      end else begin
        out_ready = ($urandom_range(99) >= out_stall_percent);
      end
      #1;
      if (out_valid && out_ready) begin
        for (int l = 0; l < int'(out_count); l++) begin
          checks++;
          if (got + l >= e) begin
            error($sformatf("E=%0d: LLR %0d past the segment", e, got + l));
          end else if (int'(out_llr[l]) != expected[got+l]) begin
            error($sformatf(
                  "E=%0d: LLR %0d is %0d, expected %0d", e, got + l, out_llr[l], expected[got+l]));
          end
        end
        checks++;
        if (out_err != err_beat) error($sformatf("E=%0d: error flag %0d", e, out_err));
        got += int'(out_count);
        done = out_last;
        if (out_last) last_take_cycle = cycle;
      end
      @(negedge clk);
    end
    out_ready = 1'b0;
    checks++;
    if (got != e) error($sformatf("E=%0d: %0d LLRs returned", e, got));
  endtask

  task automatic run_case(input int e, input int first, input int received[], input int expected[],
                          input bit err_beat);
    longint start = cycle;
    fork
      begin
        fork
          drive(e, first, received, err_beat);
          collect(e, expected, err_beat);
        join
      end
      begin
        while (cycle - start < CaseCycles) @(negedge clk);
        error($sformatf("E=%0d first %0d: no last beat within %0d cycles", e, first, CaseCycles));
        $display("TEST rrec_deint FAIL");
        $finish;
      end
    join_any
    disable fork;
  endtask

  task automatic reset_now();
    rst_n = 1'b0;
    seg_valid = 1'b0;
    in_valid = 1'b0;
    in_last = 1'b0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // reset while a segment streams, then the same segment again from a clean state
  task automatic reset_case(input int e, input int first, input int received[],
                            input int expected[], input int reset_at);
    longint start = cycle;
    fork
      drive(e, first, received, 1'b0);
      collect(e, expected, 1'b0);
      while (cycle - start < reset_at) @(negedge clk);
    join_any
    disable fork;
    reset_now();
    resets_done++;
    checks++;
    if (seg_ready !== 1'b1 || out_valid !== 1'b0 || in_ready !== 1'b0) begin
      error($sformatf("E=%0d: not idle after reset", e));
    end
    run_case(e, first, received, expected, 1'b0);
  endtask

  // front end without backpressure against 2 x beats + 2T + 40
  task automatic timed_case(input int e, input int first, input int received[],
                            input int expected[]);
    int beats = (first + e + Lanes - 1) / Lanes;
    int side = side_of(e);
    int budget = 2 * beats + 2 * side + 40;
    int took;
    int stalls;
    in_gap_percent = 0;
    out_stall_percent = 0;
    first_take_cycle = -1;
    wr_cycles = 0;
    rd_cycles = 0;
    run_case(e, first, received, expected, 1'b0);
    took   = int'(last_take_cycle - first_take_cycle) + 1;
    stalls = wr_cycles + rd_cycles - 2 * ((e + Lanes - 1) / Lanes);
    timed_cases++;
    checks++;
    if (took > budget) begin
      budget_misses++;
      error($sformatf("E=%0d first %0d: front end %0d cycles, budget %0d", e, first, took, budget));
    end
    checks++;
    if (stalls > 2 * side) begin
      error($sformatf("E=%0d: %0d boundary stalls for side %0d", e, stalls, side));
    end
    if (budget - took < worst_margin) begin
      worst_margin   = budget - took;
      worst_margin_e = e;
    end
    if (e == 1024 || e == 4096 || e == SegEMax || e == 1) begin
      $write("rrec_deint timing E=%0d T=%0d first %0d: beats %0d, ", e, side, first, beats);
      $display("front end %0d cycles, budget %0d, boundary stalls %0d", took, budget, stalls);
    end
  endtask

  // a rate miss fails the rate verdict alone
  function automatic void rate_miss(string text);
    rate_misses++;
    $display("ERROR rate %s", text);
  endfunction

  // row starts inside an aligned read group of 16, and column starts inside a received beat,
  // whose lanes place received LLR r at lane (first + r) mod 16
  function automatic int row_crossings(int e);
    int side = side_of(e);
    int count = 0;
    for (int i = 1; i < side; i++) begin
      int start = i * side - i * (i - 1) / 2;
      if (start < e && start % Lanes != 0) count++;
    end
    return count;
  endfunction

  function automatic int column_crossings(int e, int first);
    int side = side_of(e);
    int start = 0;
    int count = 0;
    for (int j = 0; j < side - 1; j++) begin
      for (int i = 0; i < side - j; i++) begin
        if (i * side - i * (i - 1) / 2 + j < e) start++;
      end
      if (start < e && (first + start) % Lanes != 0) count++;
    end
    return count;
  endfunction

  // a received beat in every cycle, out_ready from the case's pattern. The input stalls up to
  // the first take after a stall wait for the two searches, so they are left out of the write
  // stalls
  task automatic rate_case(input int e, input int first, input int low, input int run,
                           input int unsigned pattern_seed, input int received[],
                           input int expected[]);
    int beats = (e + Lanes - 1) / Lanes;
    int side = side_of(e);
    int rows = row_crossings(e);
    int columns = column_crossings(e, first);
    int read_bound = beats + side;
    int read_cycles;
    int read_stalls;
    int write_cycles;
    int front_end;
    string name;
    name = $sformatf("E=%0d first %0d ready %0d%%/%0d seed %0d", e, first, low, run, pattern_seed);
    in_gap_percent = 0;
    out_stall_percent = 0;
    ready_low = low;
    ready_run = run;
    ready_state = pattern_seed;
    ready_left = 0;
    ready_started = 1'b0;
    ready_paced = 1'b1;
    first_in_cycle = -1;
    first_out_cycle = -1;
    out_beats = 0;
    ready_cycles = 0;
    ready_span = 0;
    beat_held = 1'b0;
    write_stalls = 0;
    write_walking = 1'b0;
    in_stalled = 1'b0;
    rate_watch = 1'b1;
    run_case(e, first, received, expected, 1'b0);
    rate_watch = 1'b0;
    ready_paced = 1'b0;
    read_cycles = int'(last_out_cycle - first_out_cycle) + 1;
    read_stalls = ready_span - out_beats;
    write_cycles = int'(last_in_cycle - first_in_cycle) + 1;
    front_end = int'(last_out_cycle - first_in_cycle) + 1;
    rate_cases++;
    if (first != 0) rate_lane_cases++;
    if (low != 0) rate_ready_cases++;
    if (beat_held) rate_held_cases++;
    if (first == 0 && low == 0) begin
      $write("rrec_deint rate E=%0d T=%0d beats %0d: read-out %0d cycles, bound %0d, ", e, side,
             beats, read_cycles, read_bound);
      $write("%0d stalls for %0d row boundaries; write %0d cycles, %0d stalls for %0d ",
             read_stalls, rows, write_cycles, write_stalls, columns);
      $display("column boundaries; front end %0d cycles", front_end);
    end else begin
      $write("rrec_deint rate case %s T=%0d beats %0d: read-out %0d cycles, %0d ready, ", name,
             side, beats, read_cycles, ready_span);
      $display("%0d stalls for %0d row boundaries; write %0d cycles, %0d stalls for %0d columns",
               read_stalls, rows, write_cycles, write_stalls, columns);
    end
    if (rows - read_stalls < least_read_slack) begin
      least_read_slack = rows - read_stalls;
      least_read_case  = name;
    end
    if (columns - write_stalls < least_write_slack) begin
      least_write_slack = columns - write_stalls;
      least_write_case  = name;
    end
    checks += 4;
    if (out_beats != beats) begin
      rate_miss($sformatf("%s: %0d output beats, expected %0d", name, out_beats, beats));
    end
    if (read_stalls > rows) begin
      rate_miss($sformatf("%s: %0d read stalls for %0d row boundaries", name, read_stalls, rows));
    end
    if (ready_span > read_bound) begin
      rate_miss($sformatf("%s: read-out %0d ready cycles, max %0d", name, ready_span, read_bound));
    end
    if (write_stalls > columns) begin
      rate_miss($sformatf("%s: %0d write stalls for %0d columns", name, write_stalls, columns));
    end
  endtask

  initial begin
    int fd;
    string word;
    int e;
    int first;
    int reset_at;
    int low;
    int run;
    int unsigned pattern_seed;
    int count = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cases=%s", cases_path));
    void'($urandom(seed));
    fd = $fopen(cases_path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s", cases_path);
      $display("TEST rrec_deint FAIL");
      $finish;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    forever begin
      int received[];
      int expected[];
      if ($fscanf(fd, "%s %d %d", word, e, first) != 3) begin
        error("unparsed case line");
        break;
      end
      if (word == "rate") begin
        if ($fscanf(fd, "%d %d %d\n", low, run, pattern_seed) != 3 || run < 1) begin
          error("unparsed rate case line");
          break;
        end
      end else if ($fscanf(fd, "%d\n", reset_at) != 1) begin
        error("unparsed case line");
        break;
      end
      if (word == "end") break;
      received = new[e];
      expected = new[e];
      for (int k = 0; k < e; k++) void'($fscanf(fd, "%h\n", received[k]));
      for (int k = 0; k < e; k++) void'($fscanf(fd, "%h\n", expected[k]));
      if (word == "rate") begin
        rate_case(e, first, low, run, pattern_seed, received, expected);
        continue;
      end
      if (first != 0) mid_beat_cases++;
      timed_case(e, first, received, expected);
      in_gap_percent = $urandom_range(50);
      out_stall_percent = $urandom_range(60);
      if (reset_at != 0) begin
        reset_case(e, first, received, expected, reset_at);
      end else begin
        run_case(e, first, received, expected, count % 7 == 3 && first + e > Lanes);
      end
      count++;
    end
    $fclose(fd);
    $write("rrec_deint cases %0d (%0d mid-beat), timed %0d, budget misses %0d, ", count,
           mid_beat_cases, timed_cases, budget_misses);
    $display("least margin %0d cycles at E=%0d, resets %0d, checks %0d", worst_margin,
             worst_margin_e, resets_done, checks);
    $write("rrec_deint rate cases %0d (%0d from lanes 1 to 15, %0d with out_ready low, ",
           rate_cases, rate_lane_cases, rate_ready_cases);
    $display("%0d of them with a beat held), misses %0d", rate_held_cases, rate_misses);
    $display("rrec_deint rate least slack %0d read stalls at %s, %0d write stalls at %s",
             least_read_slack, least_read_case, least_write_slack, least_write_case);
    if (errors == 0 && count > 0 && resets_done > 0) $display("TEST rrec_deint PASS");
    else $display("TEST rrec_deint FAIL (%0d errors)", errors);
    if (errors == 0 && rate_cases > 0 && rate_misses == 0) $display("TEST rrec_deint_rate PASS");
    else $display("TEST rrec_deint_rate FAIL (%0d misses)", rate_misses);
    $finish;
  end

endmodule
