module gal_crc_tb;
  import gal_pkg::*;

  localparam longint CycleLimit = 4000000;

  logic clk;
  logic rst_n;
  logic tree_crc_start_valid;
  gal_engine_start_t tree_crc_start;
  logic tree_crc_end_valid;
  logic tree_crc_end_aborted;
  logic sort_eng_surv_valid;
  gal_survivors_t sort_eng_surv;
  logic node_crc_bits_valid;
  gal_node_bits_t node_crc_bits;
  logic node_crc_rel_valid;
  gal_node_rel_t node_crc_rel;
  gal_hyp_ctx_t [PairsPerEngine-1:0] cons_eng_ctx;
  logic [PairsPerEngine-1:0][DciKMax-1:0][DciKW-1:0] cons_crc_pi;
  logic srch_eng_abort;
  logic crc_tree_room;
  logic crc_tree_stop;
  logic crc_srch_verdict_valid;
  logic srch_crc_verdict_ready;
  gal_verdict_t crc_srch_verdict;

  gal_crc u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tree_crc_start_valid  (tree_crc_start_valid),
      .tree_crc_start        (tree_crc_start),
      .tree_crc_end_valid    (tree_crc_end_valid),
      .tree_crc_end_aborted  (tree_crc_end_aborted),
      .sort_eng_surv_valid   (sort_eng_surv_valid),
      .sort_eng_surv         (sort_eng_surv),
      .node_crc_bits_valid   (node_crc_bits_valid),
      .node_crc_bits         (node_crc_bits),
      .node_crc_rel_valid    (node_crc_rel_valid),
      .node_crc_rel          (node_crc_rel),
      .cons_eng_ctx          (cons_eng_ctx),
      .cons_crc_pi           (cons_crc_pi),
      .srch_eng_abort        (srch_eng_abort),
      .crc_tree_room         (crc_tree_room),
      .crc_tree_stop         (crc_tree_stop),
      .crc_srch_verdict_valid(crc_srch_verdict_valid),
      .srch_crc_verdict_ready(srch_crc_verdict_ready),
      .crc_srch_verdict      (crc_srch_verdict)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint cycle;
  int errors;
  int verdicts_checked;
  int flags_checked;
  int stops_seen;
  int ready_percent;
  bit dense;
  bit long_stalls;
  bit reset_runs;
  int resets;
  bit close_ends;
  bit hold_ready;
  int pairs;
  int pairs_overlapped;
  bit overlap_seen;

  // stop pulses of the decode in progress
  int stop_pulses;

  always @(posedge clk) begin
    if (tree_crc_start_valid) begin
      stop_pulses <= 0;
    end else if (rst_n && crc_tree_stop) begin
      stop_pulses <= stop_pulses + 1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("ERROR watchdog: %0d cycles", cycle);
      $display("TEST crc_watchdog FAIL");
      $finish;
    end
  end

  // verdict side, with random backpressure

  gal_verdict_t expect_q[$];
  logic [PairsPerEngine-1:0] buffer_busy;

  // clean runs also hold ready low for long stretches, so that two verdicts wait
  always @(negedge clk) begin
    srch_crc_verdict_ready = ($urandom_range(99) < ready_percent) &&
        !(long_stalls && (cycle % 600 < 400)) && !hold_ready;
  end

  int waiting_max;

  always @(posedge clk) begin
    if (rst_n && expect_q.size() > waiting_max) waiting_max = expect_q.size();
    if (rst_n && crc_srch_verdict_valid && srch_crc_verdict_ready) begin
      if (expect_q.size() == 0) begin
        $display("ERROR cycle %0d: unexpected verdict %p", cycle, crc_srch_verdict);
        errors++;
      end else begin
        if (crc_srch_verdict !== expect_q[0]) begin
          $display("ERROR cycle %0d: verdict differs\n  got  %p\n  want %p", cycle,
                   crc_srch_verdict, expect_q[0]);
          errors++;
        end
        verdicts_checked++;
        buffer_busy[expect_q[0].buffer] <= 1'b0;
        void'(expect_q.pop_front());
      end
    end
  end

  // a winner that waits in the path stage while the output stage is busy (state 0 is idle)
  always @(posedge clk) begin
    if (rst_n && u_dut.u_path.path_out_valid && (u_dut.u_out.state_q != '0)) begin
      overlap_seen <= 1'b1;
    end
  end

  // engine side, played from the case file

  task automatic step_gap(input int low, input int high);
    if (close_ends) return;
    repeat ($urandom_range(low, high)) @(negedge clk);
  endtask

  // close runs: a pair of decodes is played back to back with the verdict output held, then
  // both verdicts must leave once each, in order
  task automatic release_pair();
    int waited;
    int left;

    repeat (300) @(negedge clk);
    pairs++;
    if (overlap_seen) pairs_overlapped++;
    if (expect_q.size() != 2) begin
      $display("ERROR pair %0d: %0d verdicts pending at release, want 2", pairs, expect_q.size());
      errors++;
    end
    hold_ready = 1'b0;
    waited = 0;
    while (expect_q.size() != 0 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end

    // lost verdicts are written off, so that the wait for their buffers cannot hang the run
    left = expect_q.size();
    if (left != 0) begin
      for (int i = 0; i < left; i++) begin
        $display("ERROR cycle %0d: pair %0d, verdict of buffer %0d tag %0d never came", cycle,
                 pairs, expect_q[i].buffer, expect_q[i].tag);
        errors++;
        buffer_busy[expect_q[i].buffer] = 1'b0;
      end
      expect_q.delete();
    end

    // any further verdict of the pair shows up as unexpected in this window
    repeat (100) @(negedge clk);
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    tree_crc_start_valid = 1'b0;
    tree_crc_end_valid = 1'b0;
    sort_eng_surv_valid = 1'b0;
    node_crc_bits_valid = 1'b0;
    node_crc_rel_valid = 1'b0;
    sort_eng_surv = gal_survivors_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
  endtask

  task automatic play(input string path, output int decodes);
    int fd;
    int code;
    string word;
    int a, k, list_log2, rnti_count, buffer, tag, threshold, n_log2;
    int rnti[RntiMax];
    int position;
    string next_word;
    int value;
    int valid;
    int fail;
    int all_flagged;
    int mask[ListMax];
    logic [PayloadW-1:0] payload;
    gal_verdict_t want;
    gal_survivors_t surv;
    gal_node_bits_t bits;
    gal_node_rel_t rel;
    int cur_buffer;
    bit skipping;
    int cases_read;

    decodes = 0;
    cur_buffer = 0;
    skipping = 1'b0;
    cases_read = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s", path);
      errors++;
      return;
    end
    forever begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) begin
        $display("ERROR case file ended without done");
        errors++;
        break;
      end
      if (word == "done") break;

      // reset runs: part-way through every third decode the block is reset, and the rest of
      // that decode is skipped; its verdict is never expected
      if (skipping && word != "case") continue;
      skipping = 1'b0;
      if (reset_runs && word == "map" && (cases_read % 3 == 1) && ($urandom_range(9) == 0)) begin
        reset_dut();
        decodes -= 1 + expect_q.size();
        expect_q.delete();
        buffer_busy = '0;
        srch_eng_abort = 1'b0;
        resets++;
        skipping = 1'b1;
        continue;
      end

      case (word)
        "skipped": begin
          code = $fscanf(fd, "%d", value);
          $display("crc skipped %0d decodes above L = %0d, N = %0d or node size %0d", value,
                   ListMax, DecNMax, NodeMax);
        end
        "case": begin
          cases_read++;
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d",
              a,
              k,
              list_log2,
              rnti_count,
              rnti[0],
              rnti[1],
              rnti[2],
              rnti[3],
              buffer,
              tag,
              threshold,
              n_log2
          );
          while (buffer_busy[buffer]) @(negedge clk);
          buffer_busy[buffer] = 1'b1;
          cur_buffer = buffer;
          cons_eng_ctx[buffer] = gal_hyp_ctx_t'({$urandom, $urandom, $urandom, $urandom});
          cons_eng_ctx[buffer].tag = HypTagW'(tag);
          cons_eng_ctx[buffer].a = DciAW'(a);
          cons_eng_ctx[buffer].k = DciKW'(k);
          cons_eng_ctx[buffer].rnti_count = RntiCountW'(rnti_count);
          cons_eng_ctx[buffer].list_log2 = ListLogW'(list_log2);
          cons_eng_ctx[buffer].threshold = AbandonW'(threshold);
          cons_eng_ctx[buffer].n_log2 = LogNW'(n_log2);
          for (int r = 0; r < RntiMax; r++) begin
            cons_eng_ctx[buffer].rnti[r] = RntiW'(rnti[r]);
          end
        end
        "pi": begin
          for (int i = 0; i < DciKMax; i++) begin
            if (i < k) begin
              code = $fscanf(fd, "%d", value);
              cons_crc_pi[cur_buffer][i] = DciKW'(value);
            end else begin
              cons_crc_pi[cur_buffer][i] = DciKW'($urandom);
            end
          end
        end
        "start": begin
          @(negedge clk);
          tree_crc_start_valid = 1'b1;
          tree_crc_start.buffer = EnginePairW'(cur_buffer);
          tree_crc_start.tag = HypTagW'(cons_eng_ctx[cur_buffer].tag);
          tree_crc_start.list_log2 = cons_eng_ctx[cur_buffer].list_log2;
          pulse_clear();
          step_gap(0, 3);
          decodes++;
        end
        "map": begin
          surv = '0;
          code = $fscanf(fd, "%x", valid);
          surv.valid = ListMax'(valid);
          for (int i = 0; i < ListMax; i++) begin
            code = $fscanf(fd, "%d", value);
            surv.source[i] = CandIdxW'(value);
          end
          for (int i = 0; i < ListMax; i++) begin
            code = $fscanf(fd, "%d", value);
            surv.metric[i] = PmW'(value);
          end
          code = $fscanf(fd, "%d", value);
          surv.min_metric = PmW'(value);
          // the last map of a node is the one that no other map follows
          position = $ftell(fd);
          code = $fscanf(fd, "%s", next_word);
          code = $fseek(fd, position, 0);
          surv.node_last = next_word != "map";
          @(negedge clk);
          sort_eng_surv_valid = 1'b1;
          sort_eng_surv = surv;
          pulse_clear();
          if (dense) step_gap(1, 1);
          else if (close_ends) @(negedge clk);
          else step_gap(0, 4);
        end
        "bits": begin
          bits = gal_node_bits_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
          code = $fscanf(fd, "%d", value);
          bits.size = (NodeLogMax + 1)'(value);
          code = $fscanf(fd, "%x", value);
          bits.info_mask = NodeMax'(value);
          for (int s = 0; s < ListMax; s++) begin
            code = $fscanf(fd, "%x", value);
            bits.u[s] = NodeMax'(value);
          end
          @(negedge clk);
          node_crc_bits_valid = 1'b1;
          node_crc_bits = bits;
          pulse_clear();

          // flags and stop are looked at once the node's stop test is done; in dense and
          // close runs the next event follows at once and only the verdicts are checked
          if (dense || close_ends) begin
            code = $fscanf(fd, "%s %x %x", word, valid, fail);
            for (int s = 0; s < ListMax; s++) begin
              code = $fscanf(fd, "%x", mask[s]);
            end
            code = $fscanf(fd, "%d", all_flagged);
            continue;
          end
          while (u_dut.event_count != 0 || u_dut.seq_valid_q || u_dut.u_path.node_done_q) begin
            @(negedge clk);
          end
          @(negedge clk);
          code = $fscanf(fd, "%s %x %x", word, valid, fail);
          for (int s = 0; s < ListMax; s++) begin
            code = $fscanf(fd, "%x", mask[s]);
          end
          code = $fscanf(fd, "%d", all_flagged);
          if (word != "flags") begin
            $display("ERROR case file: flags expected after bits");
            errors++;
          end
          if (u_dut.u_path.slot_valid_q != ListMax'(valid)) begin
            $display("ERROR cycle %0d: slot valid %b, want %b", cycle, u_dut.u_path.slot_valid_q,
                     ListMax'(valid));
            errors++;
          end
          for (int s = 0; s < ListMax; s++) begin
            if (valid[s] && (u_dut.u_path.slot_q[s].fail != fail[s] ||
                             u_dut.u_path.slot_q[s].rnti_mask != RntiMax'(mask[s]))) begin
              $display("ERROR cycle %0d: slot %0d fail %b mask %b, want fail %b mask %b", cycle, s,
                       u_dut.u_path.slot_q[s].fail, u_dut.u_path.slot_q[s].rnti_mask, fail[s],
                       RntiMax'(mask[s]));
              errors++;
            end
          end
          if (u_dut.u_path.stopped_q != 1'(all_flagged) || stop_pulses != all_flagged) begin
            $display("ERROR cycle %0d: stopped %b after %0d stop pulses, want %0d", cycle,
                     u_dut.u_path.stopped_q, stop_pulses, all_flagged);
            errors++;
          end
          flags_checked++;
          stops_seen += all_flagged;
        end
        "rel": begin
          rel = gal_node_rel_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
          code = $fscanf(fd, "%d", value);
          rel.decided = DecidedW'(value);
          for (int s = 0; s < ListMax; s++) begin
            code = $fscanf(fd, "%d", value);
            rel.rel[s] = RelW'(value);
          end
          @(negedge clk);
          node_crc_rel_valid = 1'b1;
          node_crc_rel = rel;
          pulse_clear();
          if (!dense && !close_ends) step_gap(0, 2);
        end
        "hold": begin
          hold_ready = 1'b1;
          overlap_seen = 1'b0;
        end
        "release": release_pair();
        "abort": begin
          @(negedge clk);
          srch_eng_abort = 1'b1;
          step_gap(0, 3);
        end
        "end": begin
          code = $fscanf(fd, "%d", value);
          @(negedge clk);
          tree_crc_end_valid   = 1'b1;
          tree_crc_end_aborted = 1'(value);
          pulse_clear();
          srch_eng_abort = 1'b0;
          step_gap(0, 2);
        end
        "verdict": begin
          want = '0;
          code = $fscanf(fd, "%d %d %d %d %d %d", buffer, tag, value, valid, fail, all_flagged);
          want.buffer = EnginePairW'(buffer);
          want.tag = HypTagW'(tag);
          want.hit = 1'(value);
          want.aborted = 1'(valid);
          want.rnti_index = RntiIdxW'(fail);
          want.abs_metric = AbsPmW'(all_flagged);
          code = $fscanf(fd, "%x", payload);
          want.payload = payload;
          expect_q.push_back(want);
        end
        default: begin
          $display("ERROR case file: unknown word %s", word);
          errors++;
          break;
        end
      endcase
    end
    $fclose(fd);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  string test_name;
  string case_file;
  int seed;
  int decodes;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("CASES=%s", case_file)) case_file = "cases.txt";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    dense = (test_name == "dense");
    long_stalls = (test_name == "clean");
    reset_runs = (test_name == "reset");
    close_ends = (test_name == "close");
    hold_ready = 1'b0;
    pairs = 0;
    pairs_overlapped = 0;
    overlap_seen = 1'b0;
    resets = 0;
    void'($urandom(seed));
    cycle = 0;
    stop_pulses = 0;
    errors = 0;
    verdicts_checked = 0;
    waiting_max = 0;
    flags_checked = 0;
    stops_seen = 0;
    ready_percent = 70;
    buffer_busy = '0;
    rst_n = 1'b0;
    tree_crc_start_valid = 1'b0;
    tree_crc_start = '0;
    tree_crc_end_valid = 1'b0;
    tree_crc_end_aborted = 1'b0;
    sort_eng_surv_valid = 1'b0;
    sort_eng_surv = '0;
    node_crc_bits_valid = 1'b0;
    node_crc_bits = '0;
    node_crc_rel_valid = 1'b0;
    node_crc_rel = '0;
    srch_eng_abort = 1'b0;
    cons_eng_ctx = '0;
    cons_crc_pi = '0;
    reset_dut();

    // a close pair overlaps only while the first verdict is deinterleaved, one chunk a cycle,
    // and below 16 chunks most second decodes end after that
    if (close_ends && CrcChunks < 16) begin
      $display("crc_close: left out, as a K of at most %0d is deinterleaved in %0d cycles",
               CrcKMax, CrcChunks);
      $display("TEST crc_close SKIP");
      $finish;
    end

    if (test_name == "accsat") ready_percent = 100;
    if (test_name == "flips") ready_percent = 20;
    play(case_file, decodes);

    repeat (2000) begin
      if (expect_q.size() == 0) break;
      @(negedge clk);
    end
    if (expect_q.size() != 0) begin
      $display("ERROR %0d verdicts never came", expect_q.size());
      errors++;
    end
    if (verdicts_checked == 0 || verdicts_checked != decodes) begin
      $display("ERROR %0d decodes, %0d verdicts checked", decodes, verdicts_checked);
      errors++;
    end
    if (long_stalls && waiting_max < 2) begin
      $display("ERROR two verdicts never waited together");
      errors++;
    end
    if (reset_runs && resets == 0) begin
      $display("ERROR no reset was applied");
      errors++;
    end
    if (close_ends && (pairs == 0 || pairs_overlapped != pairs)) begin
      $display("ERROR %0d of %0d pairs ended while the first verdict was still in the output stage",
               pairs_overlapped, pairs);
      errors++;
    end
    if (close_ends) $display("crc_close: %0d pairs, %0d overlapped", pairs, pairs_overlapped);
    $display(
        "crc_%s: %0d decodes, %0d verdicts, %0d node checks, %0d stops, %0d resets, %0d errors",
        test_name, decodes, verdicts_checked, flags_checked, stops_seen, resets, errors);
    $display("TEST crc_%s %s", test_name, (errors == 0) ? "PASS" : "FAIL");
    $finish;
  end

endmodule
