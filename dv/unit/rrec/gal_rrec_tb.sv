module gal_rrec_tb;
  import gal_pkg::*;

  localparam int unsigned Rows = DecNMax / FgWidth;
  localparam int unsigned WatchdogCycles = 2_000_000;

  // TS 38.212 Table 5.4.1.1-1
  localparam int SubBlock[32] = '{
      0,
      1,
      2,
      4,
      3,
      5,
      6,
      7,
      8,
      16,
      9,
      17,
      10,
      18,
      11,
      19,
      12,
      20,
      13,
      21,
      14,
      22,
      15,
      23,
      24,
      25,
      26,
      28,
      27,
      29,
      30,
      31
  };

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic fill_valid = 1'b0;
  logic fill_ready;
  gal_fill_req_t fill_req = '0;
  logic filled_valid;
  logic filled_ready = 1'b0;
  gal_fill_done_t filled;
  logic llr_valid = 1'b0;
  logic llr_ready;
  gal_llr_beat_t llr_beat = '0;
  logic [EngineCount-1:0] rd_en = '0;
  logic [EngineCount-1:0][EnginePairW-1:0] rd_buffer = '0;
  logic [EngineCount-1:0][RootRowW-1:0] rd_row_a = '0;
  logic [EngineCount-1:0][RootRowW-1:0] rd_row_b = '0;
  logic [EngineCount-1:0][FgWidth-1:0][LlrW-1:0] rd_data_a;
  logic [EngineCount-1:0][FgWidth-1:0][LlrW-1:0] rd_data_b;

  int seed = 1;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  int gap_percent = 30;
  int mode_seen[3];
  int saturated_seen = 0;
  int err_seen = 0;
  int other_reads = 0;
  int last_fill_cycles = 0;
  int directed_fills = 0;
  int far_codes[3] = '{DecLogNMin, DecLogNMin + 1, DecLogNMax};
  int pair_fills[PairCount];
  int pair_reads[PairCount];
  int shared_read_cycles = 0;
  int burst_reads = 0;
  int fill_order[$];
  bit fill_done;

  // smallest K of a DECODE job, one payload bit and the CRC
  localparam int MinK = 25;

  // expected root vectors and whether each pair holds a checked fill
  int expected[PairCount][DecNMax];
  bit expected_valid[PairCount];

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (EngineCount > 1 && &rd_en) shared_read_cycles <= shared_read_cycles + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR watchdog after %0d cycles", cycle);
      $display("TEST rrec FAIL");
      $finish;
    end
  end

  gal_rrec dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .srch_rrec_fill_valid    (fill_valid),
      .rrec_srch_fill_ready    (fill_ready),
      .srch_rrec_fill          (fill_req),
      .rrec_srch_filled_valid  (filled_valid),
      .srch_rrec_filled_ready  (filled_ready),
      .rrec_srch_filled        (filled),
      .dma_rrec_llr_valid      (llr_valid),
      .rrec_dma_llr_ready      (llr_ready),
      .dma_rrec_llr            (llr_beat),
      .tree_rrec_root_rd_en    (rd_en),
      .tree_rrec_root_rd_buffer(rd_buffer),
      .tree_rrec_root_rd_row_a (rd_row_a),
      .tree_rrec_root_rd_row_b (rd_row_b),
      .rrec_tree_root_rd_data_a(rd_data_a),
      .rrec_tree_root_rd_data_b(rd_data_b)
  );

  function automatic int sat(int value);
    if (value > LlrMaxVal) return LlrMaxVal;
    if (value < -LlrMaxVal) return -LlrMaxVal;
    return value;
  endfunction

  function automatic int subblock_index(int m, int size);
    int block = size / 32;
    return SubBlock[m/block] * block + m % block;
  endfunction

  // rate recovery written from the algorithm chapter
  task automatic reference(input int n_log2, input gal_rm_mode_e mode, input int e, input int llr[],
                           output int root[DecNMax], output bit saturated);
    int size = 1 << n_log2;
    int y[] = new[size];
    saturated = 1'b0;
    for (int m = 0; m < size; m++) begin
      y[m] = (mode == RM_SHORTENING) ? LlrMaxVal : 0;
    end
    for (int k = 0; k < e; k++) begin
      case (mode)
        RM_REPETITION: begin
          if (k < size) begin
            y[k] = llr[k];
          end else begin
            int sum = y[k%size] + llr[k];
            if (sat(sum) != sum) saturated = 1'b1;
            y[k%size] = sat(sum);
          end
        end
        RM_PUNCTURING: y[k+size-e] = llr[k];
        default: y[k] = llr[k];
      endcase
    end
    for (int p = 0; p < DecNMax; p++) begin
      root[p] = 0;
    end
    for (int m = 0; m < size; m++) begin
      root[subblock_index(m, size)] = y[m];
    end
  endtask

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR %s", message);
  endtask

  // Drive one engine's read port on the falling edge with blocking writes. Nonblocking writes
  // to one engine's bits of the shared port vectors from two processes in the same time step
  // were dropped by Verilator, so they are not used here.
  task automatic drive_read(input int engine, input bit enable, input bit [EnginePairW-1:0] buffer,
                            input int row_a, input int row_b);
    @(negedge clk);
    rd_en[engine] = enable;
    rd_buffer[engine] = buffer;
    rd_row_a[engine] = RootRowW'(row_a);
    rd_row_b[engine] = RootRowW'(row_b);
  endtask

  // root read port of one engine, data one cycle after the enable
  task automatic read_rows(input int pair, input int row_a, input int row_b,
                           output logic [FgWidth-1:0][LlrW-1:0] data_a,
                           output logic [FgWidth-1:0][LlrW-1:0] data_b);
    int engine = pair / PairsPerEngine;
    bit [EnginePairW-1:0] buffer = EnginePairW'(pair % PairsPerEngine);
    drive_read(engine, 1'b1, buffer, row_a, row_b);
    @(posedge clk);
    drive_read(engine, 1'b0, EnginePairW'((pair + 1) % PairsPerEngine), $urandom(), $urandom());
    @(posedge clk);
    data_a = rd_data_a[engine];
    data_b = rd_data_b[engine];
    pair_reads[pair]++;
  endtask

  task automatic check_row(input int pair, input int row, input logic [FgWidth-1:0][LlrW-1:0] data,
                           input string where);
    for (int l = 0; l < FgWidth; l++) begin
      int got = int'(signed'(data[l]));
      checks++;
      if (got != expected[pair][FgWidth*row+l]) begin
        fail($sformatf(
             "%s pair %0d position %0d: got %0d, expected %0d",
             where,
             pair,
             FgWidth * row + l,
             got,
             expected[pair][FgWidth*row+l]
             ));
      end
    end
  endtask

  task automatic check_pair(input int pair, input string where);
    logic [FgWidth-1:0][LlrW-1:0] data_a;
    logic [FgWidth-1:0][LlrW-1:0] data_b;
    for (int r = 0; r < Rows; r += 2) begin
      read_rows(pair, r + 1, r, data_a, data_b);
      check_row(pair, r + 1, data_a, where);
      check_row(pair, r, data_b, where);
    end
  endtask

  // a checked pair of the engine other than the excluded one, at random when there are two
  function automatic int checked_pair(int engine, int exclude);
    int candidates[$];
    for (int b = 0; b < PairsPerEngine; b++) begin
      int pair = PairsPerEngine * engine + b;
      if (pair != exclude && expected_valid[pair]) candidates.push_back(pair);
    end
    if (candidates.size() == 0) return -1;
    if (candidates.size() == 1) return candidates[0];
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Read back a pair through its engine's port. Every other engine reads one of its own
  // checked pairs whole in the same cycles.
  task automatic check_buffer(input int pair, input string where);
    for (int e = 0; e < EngineCount; e++) begin
      if (e != pair / PairsPerEngine) begin
        automatic int target = checked_pair(e, -1);
        if (target >= 0) begin
          fork
            check_pair(target, "other engine");
          join_none
        end
      end
    end
    check_pair(pair, where);
    wait fork;
  endtask

  // reads of an engine's checked pairs, except the one being filled, until the fill is done
  task automatic read_other_pairs(input int engine, input int filling, input bit check_other);
    while (check_other && !fill_done) begin
      logic [FgWidth-1:0][LlrW-1:0] data_a;
      logic [FgWidth-1:0][LlrW-1:0] data_b;
      int row_a;
      int row_b;
      int pair = checked_pair(engine, filling);
      if (pair < 0) break;
      row_a = $urandom_range(Rows - 1);
      row_b = $urandom_range(Rows - 1);
      read_rows(pair, row_a, row_b, data_a, data_b);
      check_row(pair, row_a, data_a, "other pair");
      check_row(pair, row_b, data_b, "other pair");
      other_reads++;
    end
  endtask

  // the pair for the next fill: the 1.0 alternation at one engine, a shuffled order otherwise
  function automatic int pair_of(int hint);
    if (EngineCount == 1) return hint & 1;
    if (fill_order.size() == 0) begin
      for (int p = 0; p < PairCount; p++) fill_order.push_back(p);
      fill_order.shuffle();
    end
    return fill_order.pop_front();
  endfunction

  // one fill: request, gather stream, filled response, full read-back
  task automatic run_fill(input int buffer, input int n_log2, input gal_rm_mode_e mode, input int e,
                          input int llr[], input bit inject_err, input bit check_other,
                          output int stream_cycles);
    int root[DecNMax];
    bit saturated;
    bit err_sent = 1'b0;
    gal_fill_req_t req;
    longint first_cycle;
    longint accept_cycle;

    fill_done = 1'b0;
    reference(n_log2, mode, e, llr, root, saturated);
    if (saturated) saturated_seen++;
    mode_seen[mode]++;
    req.buffer = PairIdxW'(buffer);
    req.tag = HypTagW'($urandom());
    req.n_log2 = LogNW'(n_log2);
    req.mode = mode;
    req.e = EW'(e);

    fill_valid <= 1'b1;
    fill_req   <= req;
    do @(posedge clk); while (!fill_ready);
    fill_valid <= 1'b0;
    fill_req   <= gal_fill_req_t'($urandom());
    accept_cycle = cycle;

    fork
      begin
        int beats = (e + GatherLanes - 1) / GatherLanes;
        for (int b = 0; b < beats; b++) begin
          gal_llr_beat_t beat;
          int count = (b == beats - 1) ? e - b * GatherLanes : GatherLanes;
          if ($urandom_range(99) < gap_percent) begin
            llr_valid <= 1'b0;
            repeat ($urandom_range(3, 1)) @(posedge clk);
          end
          beat = '0;
          for (int l = 0; l < GatherLanes; l++) begin
            beat.llr[l] = (l < count) ? ChLlrW'(llr[b*GatherLanes+l]) : ChLlrW'($urandom());
          end
          beat.count = GatherLaneIdxW'(count);
          beat.last  = (b == beats - 1);
          beat.err   = inject_err && ($urandom_range(3) == 0 || (b == beats - 1 && !err_sent));
          err_sent |= beat.err;
          llr_valid <= 1'b1;
          llr_beat  <= beat;
          do @(posedge clk); while (!llr_ready);
          if (b == 0) first_cycle = cycle - 1;
          if (b == beats - 1) stream_cycles = int'(cycle - first_cycle);
        end
        llr_valid <= 1'b0;
        llr_beat  <= gal_llr_beat_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      end
      begin
        while ($urandom_range(99) < gap_percent) @(posedge clk);
        filled_ready <= 1'b1;
        do @(posedge clk); while (!filled_valid);
        last_fill_cycles = int'(cycle - accept_cycle);
        filled_ready <= 1'b0;
        checks++;
        if (filled.buffer != req.buffer || filled.tag != req.tag || filled.err != inject_err) begin
          fail($sformatf(
               "filled response buffer %0d tag %0h err %0d, expected %0d %0h %0d",
               filled.buffer,
               filled.tag,
               filled.err,
               buffer,
               req.tag,
               inject_err
               ));
        end
        fill_done = 1'b1;
      end
      begin
        // every engine reads its checked pairs other than this one while it fills
        for (int e = 0; e < EngineCount; e++) begin
          automatic int engine = e;
          if (engine != buffer / PairsPerEngine) begin
            fork
              read_other_pairs(engine, buffer, check_other);
            join_none
          end
        end
        read_other_pairs(buffer / PairsPerEngine, buffer, check_other);
        wait fork;
      end
    join
    if (inject_err) err_seen++;

    expected[buffer] = root;
    expected_valid[buffer] = 1'b1;
    pair_fills[buffer]++;
    check_buffer(buffer, $sformatf("fill n=%0d mode=%0d e=%0d", n_log2, mode, e));
  endtask

  // Back-to-back reads of one engine's checked pairs, the pair and rows changing every cycle.
  // Requests are driven and data sampled on the falling edge, half a cycle after the rising
  // edge that registers them.
  task automatic read_burst(input int engine, input int count);
    int pair = -1;
    int row_a;
    int row_b;
    @(negedge clk);
    for (int k = 0; k <= count; k++) begin
      if (pair >= 0) begin
        check_row(pair, row_a, rd_data_a[engine], "burst");
        check_row(pair, row_b, rd_data_b[engine], "burst");
        pair_reads[pair]++;
        burst_reads++;
      end
      pair = (k < count) ? checked_pair(engine, -1) : -1;
      if (pair >= 0) begin
        row_a = $urandom_range(Rows - 1);
        row_b = $urandom_range(Rows - 1);
        rd_en[engine] = 1'b1;
        rd_buffer[engine] = EnginePairW'(pair % PairsPerEngine);
        rd_row_a[engine] = RootRowW'(row_a);
        rd_row_b[engine] = RootRowW'(row_b);
      end else begin
        rd_en[engine] = 1'b0;
      end
      @(negedge clk);
    end
  endtask

  function automatic int random_llr(int extreme_percent);
    if ($urandom_range(99) < extreme_percent) begin
      return ($urandom_range(1) != 0) ? 31 : -32;
    end
    return $urandom_range(63) - 32;
  endfunction

  task automatic random_fill(input int buffer, input bit check_other);
    int n_log2 = $urandom_range(DecLogNMax, DecLogNMin);
    int size = 1 << n_log2;
    int e;
    int extreme = $urandom_range(80);
    int stream_cycles;
    gal_rm_mode_e mode = gal_rm_mode_e'($urandom_range(2));
    int llr[];
    if (mode == RM_REPETITION) begin
      case ($urandom_range(
          2
      ))
        0: e = size;
        1: e = $urandom_range(4 * size, size);
        default: e = $urandom_range(EMax, size);
      endcase
    end else begin
      e = $urandom_range(size - 1, 1);
    end
    llr = new[e];
    foreach (llr[k]) llr[k] = random_llr(extreme);
    run_fill(buffer, n_log2, mode, e, llr, $urandom_range(9) == 0, check_other, stream_cycles);
  endtask

  initial begin
    int stream_cycles;
    int llr[];
    string per_pair = "";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("rrec seed %0d", seed);
    #1 rst_n = 1'b0;
    expected_valid = '{default: 1'b0};
    mode_seen = '{default: 0};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // repetition combining saturates in e order
    llr = new[8 * 32];
    foreach (llr[k]) llr[k] = (k < 5 * 32) ? 31 : -32;
    run_fill(pair_of(0), 5, RM_REPETITION, 8 * 32, llr, 1'b0, 1'b0, stream_cycles);
    foreach (llr[k]) llr[k] = (k < 5 * 32) ? -32 : 31;
    run_fill(pair_of(1), 5, RM_REPETITION, 8 * 32, llr, 1'b0, 1'b0, stream_cycles);

    // every puncturing offset at N = 64, on every pair
    for (int e = 49; e < 64; e++) begin
      llr = new[e];
      foreach (llr[k]) llr[k] = random_llr(10);
      run_fill(pair_of(e), 6, RM_PUNCTURING, e, llr, 1'b0, 1'b1, stream_cycles);
    end

    // sustained rate: a gapless aggregation-level-16 candidate
    gap_percent = 0;
    llr = new[1728];
    foreach (llr[k]) llr[k] = random_llr(10);
    run_fill(pair_of(0), DecLogNMax, RM_REPETITION, 1728, llr, 1'b0, 1'b1, stream_cycles);
    $display("rrec stream of 108 beats took %0d cycles, fill request to filled %0d cycles",
             stream_cycles, last_fill_cycles);
    checks++;
    if (stream_cycles != 108) fail($sformatf("108 gapless beats took %0d cycles", stream_cycles));

    // reset in the middle of a fill, then a fill in the first cycle after reset
    gap_percent = 20;
    fork
      random_fill(pair_of(0), 1'b0);
      repeat ($urandom_range(60, 10)) @(posedge clk);
    join_any
    disable fork;
    fill_valid <= 1'b0;
    llr_valid <= 1'b0;
    filled_ready <= 1'b0;
    rd_en <= '0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    expected_valid = '{default: 1'b0};
    random_fill(pair_of(1), 1'b0);

    // back-to-back random fills of every pair, with and without gaps
    for (int i = 0; i < 300; i++) begin
      gap_percent = (i % 3 == 0) ? 0 : 40;
      random_fill(pair_of(i), 1'b1);
    end

    // same-row beats back to back, held at saturation and pulled off it again
    gap_percent = 0;
    for (int n_log2 = DecLogNMin; n_log2 <= DecLogNMin + 1; n_log2++) begin
      automatic int size = 1 << n_log2;
      llr = new[40 * size];
      foreach (llr[k]) llr[k] = (((k / size) + (k % 3)) % 7 < 5) ? 31 : -32;
      run_fill(pair_of(n_log2), n_log2, RM_REPETITION, 40 * size, llr, 1'b0, 1'b1, stream_cycles);
      directed_fills++;
    end

    // every code length in every mode, gapless and with gaps
    for (int n_log2 = DecLogNMin; n_log2 <= DecLogNMax; n_log2++) begin
      automatic int size = 1 << n_log2;
      automatic int lengths[3][3];
      lengths[RM_REPETITION] = '{size, size + 17, 3 * size + 5};
      lengths[RM_PUNCTURING] = '{size - 1, size - 23, size / 2 + 3};
      lengths[RM_SHORTENING] = '{size - 1, size - 23, size / 2 + 3};
      for (int m = 0; m < 3; m++) begin
        for (int i = 0; i < 3; i++) begin
          gap_percent = (i == 1) ? 40 : 0;
          llr = new[lengths[m][i]];
          foreach (llr[k]) llr[k] = random_llr(20);
          run_fill(pair_of(i + m), n_log2, gal_rm_mode_e'(m), lengths[m][i], llr, 1'b0, 1'b1,
                   stream_cycles);
          directed_fills++;
        end
      end
    end

    // beats that straddle a row boundary at the start or end of the stream
    gap_percent = 20;
    for (int n_log2 = DecLogNMin + 2; n_log2 <= DecLogNMax; n_log2++) begin
      automatic int size = 1 << n_log2;
      automatic int offsets[4] = '{1, 5, 8, 15};
      foreach (offsets[i]) begin
        automatic int e_punct = size - FgWidth - offsets[i];
        automatic int e_short = FgWidth + offsets[i];
        llr = new[e_punct];
        foreach (llr[k]) llr[k] = random_llr(10);
        run_fill(pair_of(i), n_log2, RM_PUNCTURING, e_punct, llr, 1'b0, 1'b1, stream_cycles);
        llr = new[e_short];
        foreach (llr[k]) llr[k] = random_llr(10);
        run_fill(pair_of(i + 1), n_log2, RM_SHORTENING, e_short, llr, 1'b0, 1'b1, stream_cycles);
        directed_fills += 2;
      end
    end

    // E far above N
    gap_percent = 10;
    foreach (far_codes[i]) begin
      llr = new[EMax];
      foreach (llr[k]) llr[k] = random_llr(30);
      run_fill(pair_of(i), far_codes[i], RM_REPETITION, EMax, llr, 1'b0, 1'b1, stream_cycles);
      directed_fills++;
    end

    // E just above the smallest K, so nearly every position is punctured or shortened
    for (int n_log2 = DecLogNMin; n_log2 <= DecLogNMax; n_log2++) begin
      for (int m = RM_PUNCTURING; m <= RM_SHORTENING; m++) begin
        llr = new[MinK + 1];
        foreach (llr[k]) llr[k] = random_llr(10);
        run_fill(pair_of(n_log2 + m), n_log2, gal_rm_mode_e'(m), MinK + 1, llr, 1'b0, 1'b1,
                 stream_cycles);
        directed_fills++;
      end
    end
    $display("rrec directed fills %0d", directed_fills);

    // every engine reads back to back in the same cycles
    for (int e = 0; e < EngineCount; e++) begin
      automatic int engine = e;
      fork
        read_burst(engine, 400);
      join_none
    end
    wait fork;

    for (int m = 0; m < 3; m++) begin
      checks++;
      if (mode_seen[m] == 0) fail($sformatf("no fill in mode %0d", m));
    end
    checks++;
    if (saturated_seen == 0 || err_seen == 0 || other_reads == 0) begin
      fail("saturation, error or other-pair reads never exercised");
    end
    for (int p = 0; p < PairCount; p++) begin
      checks++;
      if (pair_fills[p] == 0 || pair_reads[p] == 0) begin
        fail($sformatf(
             "pair %0d filled %0d times and read %0d times", p, pair_fills[p], pair_reads[p]));
      end
    end
    checks++;
    if (burst_reads == 0 || (EngineCount > 1 && shared_read_cycles == 0)) begin
      fail("back-to-back reads or reads of both engines in one cycle never exercised");
    end
    $display("rrec fills per mode %0d %0d %0d, saturating %0d, with err %0d, other reads %0d",
             mode_seen[0], mode_seen[1], mode_seen[2], saturated_seen, err_seen, other_reads);
    for (int p = 0; p < PairCount; p++) begin
      per_pair = {per_pair, $sformatf(" %0d/%0d", pair_fills[p], pair_reads[p])};
    end
    $display("rrec fills/reads per pair%s, burst reads %0d, cycles with every engine reading %0d",
             per_pair, burst_reads, shared_read_cycles);
    $display("rrec %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST rrec PASS");
    else $display("TEST rrec FAIL");
    $finish;
  end

endmodule
