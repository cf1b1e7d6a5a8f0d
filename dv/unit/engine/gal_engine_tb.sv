module gal_engine_tb
  import gal_pkg::*;
#(
    parameter logic [8:0] NodeClassEnable = ConsClassEnable
);

  `include "gal_model_dpi.svh"

  import "DPI-C" function int gal_engine_tb_code(
    input  int a,
    input  int e,
    output int k,
    output int n_log2,
    output int mode,
    output int interleave[164]
  );

  import "DPI-C" function int gal_engine_tb_encode(
    input int a,
    input int e,
    input int rnti,
    input bit [159:0] payload,
    output bit [511:0] coded
  );

  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned ClassMaskBuild = 32'(NodeClassEnable);
  // repetition-mode half of the default abandonment threshold
  localparam int AbandonDefault = 'h5600;
  localparam int unsigned BenchCycleTarget = 1300;
  localparam int ListStepBudget = 6;
  localparam int unsigned SubblockPattern[32] = '{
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
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // engine ports

  logic srch_tree_start_valid;
  logic tree_srch_start_ready;
  gal_engine_start_t srch_tree_start;
  logic srch_eng_abort;
  gal_hyp_ctx_t [PairsPerEngine-1:0] cons_eng_ctx;
  logic [PairsPerEngine-1:0][DciKMax-1:0][DciKW-1:0] cons_crc_pi;
  logic tree_cons_sched_rd_en;
  logic [EnginePairW-1:0] tree_cons_sched_rd_buffer;
  logic [SchedAddrW-1:0] tree_cons_sched_rd_addr;
  gal_sched_rec_t cons_tree_sched_rd_data;
  logic tree_rrec_root_rd_en;
  logic [EnginePairW-1:0] tree_rrec_root_rd_buffer;
  logic [RootRowW-1:0] tree_rrec_root_rd_row_a;
  logic [RootRowW-1:0] tree_rrec_root_rd_row_b;
  logic [FgWidth-1:0][LlrW-1:0] rrec_tree_root_rd_data_a;
  logic [FgWidth-1:0][LlrW-1:0] rrec_tree_root_rd_data_b;
  logic node_sort_cand_valid;
  gal_cand_set_t node_sort_cand;
  logic sort_eng_surv_valid;
  gal_survivors_t sort_eng_surv;
  logic node_crc_bits_valid;
  gal_node_bits_t node_crc_bits;
  logic tree_crc_start_valid;
  gal_engine_start_t tree_crc_start;
  logic tree_crc_end_valid;
  logic tree_crc_end_aborted;
  logic crc_tree_room;
  logic crc_tree_stop;
  logic crc_srch_verdict_valid;
  logic srch_crc_verdict_ready;
  gal_verdict_t crc_srch_verdict;
  logic tree_srch_end_valid;

  gal_engine #(
      .NodeClassEnable(NodeClassEnable)
  ) u_engine (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .srch_tree_start_valid    (srch_tree_start_valid),
      .tree_srch_start_ready    (tree_srch_start_ready),
      .srch_tree_start          (srch_tree_start),
      .srch_eng_abort           (srch_eng_abort),
      .tree_srch_end_valid      (tree_srch_end_valid),
      .crc_srch_verdict_valid   (crc_srch_verdict_valid),
      .srch_crc_verdict_ready   (srch_crc_verdict_ready),
      .crc_srch_verdict         (crc_srch_verdict),
      .tree_rrec_root_rd_en     (tree_rrec_root_rd_en),
      .tree_rrec_root_rd_buffer (tree_rrec_root_rd_buffer),
      .tree_rrec_root_rd_row_a  (tree_rrec_root_rd_row_a),
      .tree_rrec_root_rd_row_b  (tree_rrec_root_rd_row_b),
      .rrec_tree_root_rd_data_a (rrec_tree_root_rd_data_a),
      .rrec_tree_root_rd_data_b (rrec_tree_root_rd_data_b),
      .tree_cons_sched_rd_en    (tree_cons_sched_rd_en),
      .tree_cons_sched_rd_buffer(tree_cons_sched_rd_buffer),
      .tree_cons_sched_rd_addr  (tree_cons_sched_rd_addr),
      .cons_tree_sched_rd_data  (cons_tree_sched_rd_data),
      .cons_tree_sched_first    (cons_tree_sched_first),
      .cons_eng_ctx             (cons_eng_ctx),
      .cons_crc_pi              (cons_crc_pi)
  );

  // engine internals that the checks below read
  assign node_sort_cand_valid = u_engine.node_sort_cand_valid;
  assign node_sort_cand = u_engine.node_sort_cand;
  assign sort_eng_surv_valid = u_engine.sort_eng_surv_valid;
  assign sort_eng_surv = u_engine.sort_eng_surv;
  assign node_crc_bits_valid = u_engine.node_crc_bits_valid;
  assign node_crc_bits = u_engine.node_crc_bits;
  assign tree_crc_start_valid = u_engine.tree_crc_start_valid;
  assign tree_crc_start = u_engine.tree_crc_start;
  assign tree_crc_end_valid = u_engine.tree_crc_end_valid;
  assign tree_crc_end_aborted = u_engine.tree_crc_end_aborted;
  assign crc_tree_room = u_engine.crc_tree_room;
  assign crc_tree_stop = u_engine.crc_tree_stop;

  // gal_cons stand-in: schedule buffers and context

  gal_sched_rec_t sched_mem[PairsPerEngine][SchedDepth];
  gal_sched_rec_t [PairsPerEngine-1:0] cons_tree_sched_first;

  always_comb begin
    for (int b = 0; b < PairsPerEngine; b++) cons_tree_sched_first[b] = sched_mem[b][0];
  end

  always_ff @(posedge clk) begin
    if (tree_cons_sched_rd_en) begin
      cons_tree_sched_rd_data <= sched_mem[tree_cons_sched_rd_buffer][tree_cons_sched_rd_addr];
    end
  end

  // gal_rrec stand-in: root LLR buffers, rows of 64

  logic [LlrW-1:0] root_mem[PairsPerEngine][DecNMax];

  always_ff @(posedge clk) begin
    if (tree_rrec_root_rd_en) begin
      for (int lane = 0; lane < FgWidth; lane++) begin
        rrec_tree_root_rd_data_a[lane] <=
            root_mem[tree_rrec_root_rd_buffer][FgWidth*tree_rrec_root_rd_row_a+lane];
        rrec_tree_root_rd_data_b[lane] <=
            root_mem[tree_rrec_root_rd_buffer][FgWidth*tree_rrec_root_rd_row_b+lane];
      end
    end
  end

  // bookkeeping

  int errors = 0;
  longint cycle = 0;
  string test_name;
  int seed;
  string trace_file;
  int trace_lines_used = 0;
  int cases_run = 0;
  int cases_skipped = 0;
  int ready_percent = 100;
  int event_log = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // expected survivors from the model trace, one entry per list step

  typedef struct {
    int tag;
    int count;
    int acc;
    int pm[ListMax];
    int cand[ListMax];
  } step_t;

  step_t expected_steps[$];

  function automatic void parse_ints(input string line, ref int values[$]);
    int value;
    bit active;
    bit negative;
    values.delete();
    value = 0;
    active = 0;
    negative = 0;
    for (int i = 0; i <= line.len(); i++) begin
      byte ch;
      ch = (i < line.len()) ? line[i] : 8'd32;
      if (ch >= "0" && ch <= "9") begin
        value  = value * 10 + int'(ch - "0");
        active = 1;
      end else begin
        if (active) begin
          values.push_back(negative ? -value : value);
        end
        negative = !active && ch == "-";
        active = 0;
        value = 0;
      end
    end
  endfunction

  // appends the steps of the model call just made, or skips them
  task automatic load_trace(input bit keep, input int tag);
    int fd;
    int line_number;
    string line;
    int values[$];
    fd = $fopen(trace_file, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open model trace %s", trace_file));
      return;
    end
    line_number = 0;
    while ($fgets(
        line, fd
    )) begin
      line_number++;
      if (line_number <= trace_lines_used) continue;
      if (keep && line.len() >= 5 && line.substr(0, 4) == "node ") begin
        step_t step;
        parse_ints(line, values);
        step.tag   = tag;
        step.count = (values.size() - 6) / 4;
        step.acc   = values[5];
        for (int i = 0; i < step.count && i < ListMax; i++) begin
          step.pm[i]   = values[6+4*i+1];
          step.cand[i] = values[6+4*i+2];
        end
        expected_steps.push_back(step);
      end
    end
    trace_lines_used = line_number;
    $fclose(fd);
  endtask

  // per decode: whether its steps are checked, and its step count

  bit check_q[$];
  bit early_q[$];
  int steps_q[$];
  longint end_cycle_q[$];
  longint abort_cycle = 0;
  bit abort_seen_q = 0;
  int aborts_late = 0;

  // first cycle of each abort request, which the testbench holds until the verdict
  always @(posedge clk) begin
    if (srch_eng_abort && !abort_seen_q) abort_cycle = cycle;
    abort_seen_q = srch_eng_abort;
  end

  bit checking_steps = 0;
  bit decode_early = 0;
  int steps_past_stop = 0;
  int steps_past_stop_max = 0;
  int decode_tag = 0;
  int steps_seen = 0;
  int step_errors = 0;
  int acc_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checking_steps = 0;
    end else if (tree_crc_start_valid) begin
      if (check_q.size() == 0) begin
        fail("decode started that the testbench did not start");
      end else begin
        checking_steps = check_q.pop_front();
        decode_early = early_q.pop_front();
      end
      decode_tag = int'(tree_crc_start.tag);
      steps_seen = 0;
      step_errors = 0;
      acc_seen = 0;
      steps_past_stop = 0;
    end
    if (rst_n && sort_eng_surv_valid) begin
      steps_seen++;
      acc_seen = acc_seen + int'(sort_eng_surv.min_metric);
    end
    if (checking_steps && sort_eng_surv_valid) begin
      if (expected_steps.size() == 0 || expected_steps[0].tag != decode_tag) begin
        // the engine runs on while gal_crc tests the stopping node, and that work is dropped
        if (decode_early) begin
          steps_past_stop++;
          if (steps_past_stop > steps_past_stop_max) steps_past_stop_max = steps_past_stop;
        end else if (step_errors++ < 4) begin
          fail($sformatf("list step %0d not in the model trace", steps_seen));
        end
      end else begin
        step_t step;
        step = expected_steps.pop_front();
        if (acc_seen != step.acc && step_errors++ < 4) begin
          fail($sformatf("step %0d accumulator %0d, model %0d", steps_seen, acc_seen, step.acc));
        end
        for (int i = 0; i < ListMax; i++) begin
          if (i < step.count) begin
            if (!sort_eng_surv.valid[i] || int'(sort_eng_surv.metric[i]) != step.pm[i]
                || int'(sort_eng_surv.source[i]) != step.cand[i]) begin
              if (step_errors++ < 4) begin
                fail($sformatf(
                     "step %0d slot %0d: valid %0d metric %0d source %0d, model %0d %0d",
                     steps_seen,
                     i,
                     sort_eng_surv.valid[i],
                     sort_eng_surv.metric[i],
                     sort_eng_surv.source[i],
                     step.pm[i],
                     step.cand[i]
                     ));
              end
            end
          end else if (sort_eng_surv.valid[i] && step_errors++ < 4) begin
            fail($sformatf(
                 "step %0d slot %0d valid, model has %0d survivors", steps_seen, i, step.count));
          end
        end
      end
    end
    if (rst_n && tree_crc_end_valid) begin
      steps_q.push_back(steps_seen);
      end_cycle_q.push_back(cycle);
      while (checking_steps && expected_steps.size() != 0 && expected_steps[0].tag == decode_tag)
      begin
        void'(expected_steps.pop_front());
        if (step_errors++ < 4) fail("decode ended before the model's last list step");
      end
      checking_steps = 0;
    end
  end

  // how gal_crc ended each decode, in verdict order (0 at its last node, 1 on its flags, 2 on
  // the abandonment rule). it is read inside gal_crc, because a stop at the last node sends no
  // crc_tree_stop
  int crc_end_kind_q[$];
  int crc_end_tag_q[$];
  int crc_end_kind = 0;

  function automatic string end_name(input int kind);
    case (kind)
      0: return "after its last node";
      1: return "on its flags";
      2: return "on the abandonment rule";
      default: return "without an end";
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      crc_end_kind = 0;
      crc_end_kind_q.delete();
      crc_end_tag_q.delete();
    end else begin
      if (u_engine.u_crc.u_path.path_stop) begin
        crc_end_kind = u_engine.u_crc.u_path.path_stop_rule ? 2 : 1;
      end
      if (u_engine.u_crc.u_path.op_end && u_engine.u_crc.u_path.path_op_ready) begin
        crc_end_kind_q.push_back(crc_end_kind);
        crc_end_tag_q.push_back(int'(u_engine.u_crc.u_path.ctx_tag_q));
        crc_end_kind = 0;
      end
    end
  end

  // list-step loop latency

  longint last_cand_cycle;
  int loop_min = 1 << 30;
  int loop_max = 0;
  longint step_issue_cycle;
  bit step_open;

  always @(posedge clk) begin
    if (node_sort_cand_valid) begin
      last_cand_cycle <= cycle;
    end
    if (rst_n && sort_eng_surv_valid && cycle - last_cand_cycle != SortLatency) begin
      fail($sformatf("survivors %0d cycles after candidates", cycle - last_cand_cycle));
    end
    if (sort_eng_surv_valid && !sort_eng_surv.node_last) begin
      step_open <= 1'b1;
      step_issue_cycle <= last_cand_cycle;
    end
    if (tree_crc_end_valid || !rst_n) begin
      step_open <= 1'b0;
    end else if (node_sort_cand_valid && step_open) begin
      step_open <= 1'b0;
      if (cycle - step_issue_cycle < loop_min) loop_min = int'(cycle - step_issue_cycle);
      if (cycle - step_issue_cycle > loop_max) loop_max = int'(cycle - step_issue_cycle);
    end
  end

  // crc queue fill, and cycles from a stop to the decode's end and to its verdict
  int queue_peak = 0;
  int stops = 0;
  int stop_end_max = 0;
  int stop_verdict_max = 0;
  longint stop_cycle;
  bit stop_open = 0;
  bit stop_verdict_open = 0;
  int fg_abort_hits = 0;
  bit stop_start_measure = 0;
  bit stop_start_open = 0;
  longint stop_start_sum = 0;
  int stop_start_count = 0;
  int stop_start_max = 0;
  int stop_start_min = 1 << 30;

  always @(posedge clk) begin
    if (rst_n && int'(u_engine.u_crc.event_count) > queue_peak) begin
      queue_peak = int'(u_engine.u_crc.event_count);
    end
    if (!rst_n) begin
      stop_open = 0;
      stop_verdict_open = 0;
    end else begin
      if (crc_tree_stop) begin
        stops++;
        stop_cycle = cycle;
        stop_open = 1;
        stop_verdict_open = 1;
      end
      if (tree_crc_end_valid && stop_open) begin
        stop_open = 0;
        if (int'(cycle - stop_cycle) > stop_end_max) stop_end_max = int'(cycle - stop_cycle);
      end
      if (srch_tree_start_valid && tree_srch_start_ready && stop_start_open) begin
        stop_start_open = 0;
        if (stop_start_measure) begin
          stop_start_sum += cycle - stop_cycle;
          stop_start_count++;
          if (int'(cycle - stop_cycle) > stop_start_max) stop_start_max = int'(cycle - stop_cycle);
          if (int'(cycle - stop_cycle) < stop_start_min) stop_start_min = int'(cycle - stop_cycle);
        end
      end
      if (crc_tree_stop) stop_start_open = 1;
      if (crc_srch_verdict_valid && stop_verdict_open) begin
        stop_verdict_open = 0;
        if (int'(cycle - stop_cycle) > stop_verdict_max) stop_verdict_max = int'(cycle - stop_cycle);
      end
    end
    // an abort that finds two f/g operations in flight
    if (rst_n && srch_eng_abort && u_engine.u_tree.u_fg.s1_valid_q &&
        u_engine.u_tree.u_fg.s2_valid_q)
    begin
      fg_abort_hits++;
    end
  end

  // per class: loop cycles from a node's first candidates to its last survivors, list steps,
  // and nodes reached at sizes 8, 16 and 32 for each list size
  localparam int unsigned Classes = 9;
  localparam int unsigned CellSizes = NodeLogMax - 2;
  localparam int unsigned ListSizes = $clog2(ListMax) + 1;
  function automatic string class_name(input int node_class);
    case (node_class)
      0: return "RATE0";
      1: return "RATE1";
      2: return "REP";
      3: return "SPC";
      4: return "TYPE1";
      5: return "TYPE2";
      6: return "TYPE3";
      7: return "TYPE4";
      default: return "TYPE5";
    endcase
  endfunction

  longint class_cycles[Classes];
  int class_steps[Classes];
  int class_nodes[Classes];
  int cell_count[Classes][CellSizes][ListSizes];
  bit node_in_loop = 0;
  longint node_first_cand;
  int node_step_count;
  longint node_end_cycle;
  bit node_end_seen = 0;
  longint gap_cycles = 0;
  int gap_count = 0;
  int gap_max = 0;

  initial begin
    for (int c = 0; c < Classes; c++) begin
      class_cycles[c] = 0;
      class_steps[c] = 0;
      class_nodes[c] = 0;
      for (int t = 0; t < CellSizes; t++) begin
        for (int l = 0; l < ListSizes; l++) cell_count[c][t][l] = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || tree_crc_end_valid || tree_crc_start_valid) begin
      node_in_loop  = 0;
      node_end_seen = 0;
    end else begin
      if (node_sort_cand_valid && !node_in_loop) begin
        node_in_loop = 1;
        node_first_cand = cycle;
        node_step_count = 0;
        if (node_end_seen) begin
          gap_cycles += cycle - node_end_cycle;
          gap_count++;
          if (int'(cycle - node_end_cycle) > gap_max) gap_max = int'(cycle - node_end_cycle);
        end
      end
      if (sort_eng_surv_valid) begin
        node_step_count++;
        if (sort_eng_surv.node_last) begin
          int c;
          int t;
          c = int'(u_engine.u_node.cmd_q.node_class);
          t = int'(u_engine.u_node.cmd_q.level);
          class_cycles[c] += cycle - node_first_cand + 1;
          class_steps[c] += node_step_count;
          class_nodes[c]++;
          if (t >= 3 && t <= 5) cell_count[c][t-3][int'(u_engine.u_node.cmd_q.list_log2)]++;
          node_in_loop = 0;
          node_end_seen = 1;
          node_end_cycle = cycle;
        end
      end
    end
  end

  task automatic print_class_steps();
    for (int c = 0; c < Classes; c++) begin
      if (class_steps[c] != 0) begin
        $display("ENGINE %s: class %s: %0d nodes, %0d list steps, %0.2f cycles per list step",
                 test_name, class_name(c), class_nodes[c], class_steps[c],
                 real'(class_cycles[c]) / real'(class_steps[c]));
      end
    end
    if (gap_count != 0) begin
      $display("ENGINE %s: between nodes %0.2f cycles mean, %0d max", test_name,
               real'(gap_cycles) / real'(gap_count), gap_max);
    end
  endtask

  // every class at sizes 8, 16 and 32 must be reached at every list size
  task automatic check_cells();
    int missing;
    missing = 0;
    for (int c = 0; c < Classes; c++) begin
      string line;
      line = $sformatf("ENGINE %s: cells %-5s", test_name, class_name(c));
      for (int t = 0; t < CellSizes; t++) begin
        line = {line, $sformatf("  size %2d:", 8 << t)};
        for (int l = 0; l < ListSizes; l++) begin
          line = {line, $sformatf(" %4d", cell_count[c][t][l])};
          if (cell_count[c][t][l] == 0) begin
            missing++;
            fail($sformatf("class %s size %0d never reached at L=%0d", class_name(c), 8 << t, 1 << l));
          end
        end
      end
      $display("%s", line);
    end
    $display("ENGINE %s: %0d of %0d class, size and list-size cells reached", test_name,
             Classes * CellSizes * ListSizes - missing, Classes * CellSizes * ListSizes);
  endtask

  always @(posedge clk) begin
    if (event_log && rst_n) begin
      if (node_sort_cand_valid) $display("%0d cand last %0d", cycle, node_sort_cand.node_last);
      if (sort_eng_surv_valid) begin
        $display("%0d surv valid %b last %0d min %0d", cycle, sort_eng_surv.valid,
                 sort_eng_surv.node_last, sort_eng_surv.min_metric);
      end
      if (node_crc_bits_valid) begin
        $display("%0d bits info %h base %0d size %0d last %0d", cycle, node_crc_bits.info_mask,
                 node_crc_bits.bit_base, node_crc_bits.size, node_crc_bits.decode_last);
      end
      if (crc_tree_stop) $display("%0d stop", cycle);
      if (!crc_tree_room) $display("%0d no room", cycle);
      if (tree_crc_start_valid) $display("%0d start", cycle);
      if (srch_tree_start_valid || tree_srch_start_ready)
        $display(
            "%0d start valid %0d ready %0d tag %0d",
            cycle,
            srch_tree_start_valid,
            tree_srch_start_ready,
            srch_tree_start.tag
        );
      if (tree_crc_end_valid) $display("%0d end aborted %0d", cycle, tree_crc_end_aborted);
      if (crc_srch_verdict_valid && srch_crc_verdict_ready) begin
        $display("%0d verdict hit %0d aborted %0d", cycle, crc_srch_verdict.hit,
                 crc_srch_verdict.aborted);
      end
    end
  end

  // hypothesis set-up

  typedef struct {
    int a;
    int e;
    int k;
    int n_log2;
    int mode;
    int list_size;
    int rnti_count;
    int rnti[RntiMax];
    byte llr[];
    bit clean;
    bit [159:0] sent_payload;
    int sent_rnti_index;
    int abort_delay;
    bit abort_pulse;
    int threshold;
  } job_t;

  typedef struct {
    int status;
    int rnti_index;
    int abs_metric;
    bit [159:0] payload;
    int list_steps;
    bit early;
    int end_kind;
    int buffer;
    int tag;
    job_t job;
    longint start_cycle;
  } result_t;

  result_t result_q[$];
  int abandoned_count = 0;
  int flagged_count = 0;
  bit [PairsPerEngine-1:0] buffer_busy = '0;
  int last_cycles;
  int last_steps;
  longint start_log[$];
  longint last_verdict_cycle;

  function automatic int subblock_index(input int m, input int n);
    return SubblockPattern[(32*m)/n] * (n / 32) + (m % (n / 32));
  endfunction

  function automatic int sat_llr(input int value);
    if (value > LlrMaxVal) return LlrMaxVal;
    if (value < -LlrMaxVal) return -LlrMaxVal;
    return value;
  endfunction

  // rate recovery per the algorithm specification, written here on its own
  task automatic load_buffer(input int buffer, input job_t job);
    int n;
    int records[1536];
    int count;
    int interleave[164];
    int k;
    int n_log2;
    int mode;
    int y[DecNMax];
    gal_hyp_ctx_t ctx;

    void'(gal_engine_tb_code(job.a, job.e, k, n_log2, mode, interleave));
    n = 1 << n_log2;
    for (int m = 0; m < n; m++) y[m] = 0;
    for (int i = 0; i < job.e; i++) begin
      int value;
      value = int'(job.llr[i][5:0]);
      if (value >= 32) value -= 64;
      if (mode == int'(RM_REPETITION)) begin
        y[i%n] = (i < n) ? value : sat_llr(y[i%n] + value);
      end else if (mode == int'(RM_PUNCTURING)) begin
        y[i+n-job.e] = value;
      end else begin
        y[i] = value;
      end
    end
    if (mode == int'(RM_SHORTENING)) begin
      for (int m = job.e; m < n; m++) y[m] = LlrMaxVal;
    end
    for (int m = 0; m < DecNMax; m++) root_mem[buffer][m] = '0;
    for (int m = 0; m < n; m++) root_mem[buffer][subblock_index(m, n)] = LlrW'(y[m]);

    count = gal_model_schedule(job.a, job.e, ClassMaskBuild, records, 512);
    for (int i = 0; i < count; i++) begin
      sched_mem[buffer][i].level = LogNW'(records[3*i]);
      sched_mem[buffer][i].index = DecLogNMax'(records[3*i+1]);
      sched_mem[buffer][i].node_class = gal_node_class_e'(records[3*i+2]);
    end

    ctx = '0;
    ctx.tag = HypTagW'(cases_run - 1);
    ctx.n_log2 = LogNW'(n_log2);
    ctx.mode = gal_rm_mode_e'(mode);
    ctx.k = DciKW'(k);
    ctx.a = DciAW'(job.a);
    ctx.e = EW'(job.e);
    for (int r = 0; r < RntiMax; r++) ctx.rnti[r] = RntiW'(job.rnti[r]);
    ctx.rnti_count = RntiCountW'(job.rnti_count);
    ctx.list_log2 = ListLogW'($clog2(job.list_size));
    ctx.threshold = AbandonW'(job.threshold);
    ctx.node_count = SchedCountW'(count);
    cons_eng_ctx[buffer] = ctx;
    for (int i = 0; i < DciKMax; i++) cons_crc_pi[buffer][i] = DciKW'(interleave[i]);
  endtask

  // starts one decode as gal_srch would: on a free buffer pair, abort held until the verdict
  task automatic start_job(input job_t job);
    result_t want;
    byte model_llr[8192];
    int buffer;
    int nodes_unused;
    int decided_unused;
    int early_end;
    // a code or list size above the build is left out and counted
    if (job.n_log2 > int'(DciLogNMax) || job.list_size > int'(ListMax)) begin
      cases_skipped++;
      return;
    end
    buffer = cases_run % PairsPerEngine;
    cases_run++;

    for (int i = 0; i < 8192; i++) model_llr[i] = (i < job.e) ? job.llr[i] : 8'd0;
    want.status = gal_model_decode(
        job.a,
        job.e,
        job.list_size,
        job.rnti_count,
        job.rnti[0],
        job.rnti[1],
        job.rnti[2],
        job.rnti[3],
        ClassMaskBuild,
        job.threshold,
        model_llr,
        want.rnti_index,
        want.abs_metric,
        want.payload,
        want.list_steps,
        nodes_unused,
        decided_unused,
        early_end
    );
    if (early_end == 1) flagged_count++;
    if (early_end == 2) abandoned_count++;
    want.early = early_end != 0;
    want.end_kind = early_end;
    if (want.status < 0) begin
      load_trace(1'b0, 0);
      fail($sformatf("model rejects a %0d e %0d", job.a, job.e));
      return;
    end

    while (buffer_busy[buffer]) @(posedge clk);
    load_trace(job.abort_delay < 0, (cases_run - 1) % (1 << HypTagW));
    load_buffer(buffer, job);
    buffer_busy[buffer] = 1'b1;
    want.buffer = buffer;
    want.tag = (cases_run - 1) % (1 << HypTagW);
    want.job = job;

    // a fresh cycle, so this valid never meets the previous start's release in one time step
    @(posedge clk);
    srch_tree_start_valid <= 1'b1;
    srch_tree_start.buffer <= EnginePairW'(buffer);
    srch_tree_start.tag <= HypTagW'(want.tag);
    srch_tree_start.list_log2 <= ListLogW'($clog2(job.list_size));
    do @(posedge clk); while (!tree_srch_start_ready);
    check_q.push_back(job.abort_delay < 0);
    early_q.push_back(want.early);
    want.start_cycle = cycle;
    start_log.push_back(cycle);
    result_q.push_back(want);
    srch_tree_start_valid <= 1'b0;

    if (job.abort_delay >= 0 && !job.abort_pulse) begin
      repeat (job.abort_delay) @(posedge clk);
      srch_eng_abort <= 1'b1;
      while (buffer_busy[buffer]) @(posedge clk);
      srch_eng_abort <= 1'b0;
      @(posedge clk);
    end
  endtask

  // verdicts, taken with random backpressure and checked in order
  longint first_valid_cycle;
  bit valid_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      srch_crc_verdict_ready <= ($urandom_range(99) < ready_percent);
    end
    if (rst_n && crc_srch_verdict_valid && !valid_seen) begin
      valid_seen = 1;
      first_valid_cycle = cycle;
    end
    if (rst_n && crc_srch_verdict_valid && srch_crc_verdict_ready) begin
      valid_seen = 0;
      check_verdict(crc_srch_verdict);
    end
  end

  task automatic check_verdict(input gal_verdict_t verdict);
    result_t want;
    int steps;
    longint end_cycle;
    int end_kind;
    int end_tag;
    if (result_q.size() == 0) begin
      fail("verdict without a decode");
      return;
    end
    want = result_q.pop_front();
    steps = (steps_q.size() != 0) ? steps_q.pop_front() : -1;
    end_cycle = (end_cycle_q.size() != 0) ? end_cycle_q.pop_front() : 0;
    end_kind = (crc_end_kind_q.size() != 0) ? crc_end_kind_q.pop_front() : -1;
    end_tag = (crc_end_tag_q.size() != 0) ? crc_end_tag_q.pop_front() : -1;
    buffer_busy[want.buffer] = 1'b0;
    last_cycles = int'(first_valid_cycle - want.start_cycle);
    last_verdict_cycle = first_valid_cycle;
    last_steps = steps;
    if (verdict.buffer != EnginePairW'(want.buffer) || verdict.tag != HypTagW'(want.tag)) begin
      fail("verdict buffer or tag differs from the start");
    end
    // an abort raised after the decode's end, or not yet raised, leaves an ordinary verdict
    if (want.job.abort_delay >= 0 && abort_cycle >= want.start_cycle && abort_cycle <= end_cycle)
    begin
      if (!verdict.aborted) fail("abort requested but the verdict is not aborted");
      if (verdict.hit) fail("aborted verdict reports a hit");
      return;
    end
    if (want.job.abort_delay >= 0) aborts_late++;
    if (verdict.aborted) begin
      fail("verdict aborted without an abort");
      return;
    end
    if (end_tag != int'(verdict.tag)) begin
      fail($sformatf("gal_crc ended tag %0d where the verdict has tag %0d", end_tag, verdict.tag));
    end else if (end_kind != want.end_kind) begin
      fail($sformatf("decode %0d ended %s in gal_crc and %s in the model", verdict.tag,
                     end_name(end_kind), end_name(want.end_kind)));
    end
    if (want.early ? (steps < want.list_steps) : (steps != want.list_steps)) begin
      fail($sformatf("list steps %0d, model %0d", steps, want.list_steps));
    end
    if (int'(verdict.hit) != want.status) begin
      fail($sformatf(
           "hit %0d, model %0d (a %0d e %0d L %0d)",
           verdict.hit,
           want.status,
           want.job.a,
           want.job.e,
           want.job.list_size
           ));
    end else if (want.status == 1) begin
      if (int'(verdict.rnti_index) != want.rnti_index) begin
        fail($sformatf("rnti index %0d, model %0d", verdict.rnti_index, want.rnti_index));
      end
      if (int'(verdict.abs_metric) != want.abs_metric) begin
        fail($sformatf("absolute metric %0d, model %0d", verdict.abs_metric, want.abs_metric));
      end
      if (verdict.payload != want.payload) begin
        fail("payload differs from the model");
      end
    end
    // a clean codeword must come back as sent, whatever the model says
    if (want.job.clean) begin
      if (!verdict.hit) begin
        fail(
            $sformatf(
            "clean codeword a %0d e %0d L %0d not found", want.job.a, want.job.e, want.job.list_size
            ));
      end else if (verdict.payload != want.job.sent_payload
                   || int'(verdict.rnti_index) != want.job.sent_rnti_index) begin
        fail("clean codeword returned a different payload or RNTI");
      end
    end
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((result_q.size() != 0 || srch_tree_start_valid) && guard < WatchdogCycles) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= WatchdogCycles) fail($sformatf("watchdog: %0d verdicts missing", result_q.size()));
  endtask

  // stimulus

  function automatic int pick_a(input int n_log2, input int e);
    int a;
    int k;
    int code_n;
    int mode;
    int interleave[164];
    for (int tries = 0; tries < 200; tries++) begin
      a = 1 + int'($urandom_range(DciAMax - 1));
      if (a + 24 > e) continue;
      if (gal_engine_tb_code(a, e, k, code_n, mode, interleave) != 0) continue;
      if (code_n == n_log2) return a;
    end
    return -1;
  endfunction

  function automatic int gauss(input int sigma_x100);
    int sum;
    sum = 0;
    for (int i = 0; i < 12; i++) sum += int'($urandom_range(1000));
    return ((sum - 6000) * sigma_x100) / 100000;
  endfunction

  function automatic byte channel_byte(input int value);
    if (value > 31) value = 31;
    if (value < -32) value = -32;
    return byte'(value) & 8'h3f;
  endfunction

  typedef enum {
    LLR_RANDOM,
    LLR_NOISY,
    LLR_CLEAN,
    LLR_ZERO,
    LLR_TIES,
    LLR_NOISE
  } llr_kind_e;

  function automatic job_t make_job(input int a, input int e, input int list_size,
                                    input llr_kind_e kind);
    job_t job;
    bit [511:0] coded;
    int k;
    int n_log2;
    int mode;
    int interleave[164];
    int sent;

    job.a = a;
    job.e = e;
    job.list_size = list_size;
    job.abort_delay = -1;
    job.abort_pulse = 0;
    job.threshold = 0;
    job.clean = kind == LLR_CLEAN;
    job.rnti_count = 1 + int'($urandom_range(RntiMax - 1));
    for (int r = 0; r < RntiMax; r++) begin
      job.rnti[r] = (r < job.rnti_count) ? int'($urandom_range(16'hffff)) : 0;
    end
    // a repeated RNTI value now and then, which reports its lowest index
    if (job.rnti_count > 1 && $urandom_range(3) == 0) job.rnti[job.rnti_count-1] = job.rnti[0];
    void'(gal_engine_tb_code(a, e, k, n_log2, mode, interleave));
    job.k = k;
    job.n_log2 = n_log2;
    job.mode = mode;
    job.llr = new[e];
    job.sent_payload = '0;
    for (int i = 0; i < a; i++) job.sent_payload[i] = 1'($urandom_range(1));
    sent = int'($urandom_range(job.rnti_count - 1));
    job.sent_rnti_index = sent;
    for (int r = sent - 1; r >= 0; r--) begin
      if (job.rnti[r] == job.rnti[sent]) job.sent_rnti_index = r;
    end
    void'(gal_engine_tb_encode(a, e, job.rnti[sent], job.sent_payload, coded));
    for (int i = 0; i < e; i++) begin
      int sign;
      // repetition sends bit i mod N again
      sign = coded[i%(1<<n_log2)] ? -1 : 1;
      case (kind)
        LLR_RANDOM: job.llr[i] = byte'($urandom_range(63));
        LLR_NOISY: job.llr[i] = channel_byte(sign * 8 + gauss(900));
        LLR_CLEAN: job.llr[i] = channel_byte(sign * (4 + int'($urandom_range(27))));
        // one magnitude, one sign in five flipped, so that many candidates tie on metric
        LLR_TIES: job.llr[i] = channel_byte((($urandom_range(4) == 0) ? -sign : sign) * 6);
        // no codeword at all, 6 LSBs per noise sigma as in the error-rate runs
        LLR_NOISE: job.llr[i] = channel_byte(gauss(600));
        default: job.llr[i] = 8'd0;
      endcase
    end
    return job;
  endfunction

  task automatic run_random(input int count, input llr_kind_e kind, input bit repetition_only);
    for (int c = 0; c < count; c++) begin
      job_t job;
      int   n_log2;
      int   e;
      int   a;
      int   list_size;
      n_log2 = DecLogNMin + int'($urandom_range(DciLogNMax - DecLogNMin));
      e = 1 << n_log2;
      if (!repetition_only) begin
        e = (e / 2) + int'($urandom_range(e));
      end
      a = pick_a(n_log2, e);
      if (a < 0) continue;
      list_size = 1 << $urandom_range(ListSizes - 1);
      job = make_job(a, e, list_size, kind);
      start_job(job);
    end
    drain();
  endtask

  // root classes of A = 5 to 8 at E = 32: TYPE4, TYPE3, SPC and RATE1
  localparam int RootClass[4] = '{7, 6, 3, 1};

  // a code whose schedule holds the class at the level, or a below zero when none was found
  task automatic find_code(input int node_class, input int level, output int a, output int e);
    int records[1536];
    int count;
    int k;
    int code_n;
    int mode;
    int interleave[164];
    for (int tries = 0; tries < 20000; tries++) begin
      a = 1 + int'($urandom_range(DciAMax - 1));
      e = a + 24 + int'($urandom_range(2 * DciNMax - a - 24));
      if (gal_engine_tb_code(a, e, k, code_n, mode, interleave) != 0) continue;
      if (code_n > int'(DciLogNMax)) continue;
      count = gal_model_schedule(a, e, ClassMaskBuild, records, 512);
      for (int i = 0; i < count; i++) begin
        if (records[3*i] == level && records[3*i+2] == node_class) return;
      end
    end
    a = -1;
    e = -1;
  endtask

  initial begin
    job_t job;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TRACE=%s", trace_file)) trace_file = "";
    if (!$value$plusargs("EVENTLOG=%d", event_log)) event_log = 0;
    void'($urandom(seed));

    srch_tree_start_valid = 1'b0;
    srch_tree_start = '0;
    srch_eng_abort = 1'b0;
    cons_eng_ctx = '0;
    cons_crc_pi = '0;
    if (!$value$plusargs("READY=%d", ready_percent)) ready_percent = 60;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // the benchmark and noise codes are N = 512 at L = 8, and the root codes are one node of 32
    if (((test_name == "bench" || test_name == "noise") && (DciNMax < 512 || ListMax < 8))
        || (test_name == "roots" && NodeMax < 32)) begin
      $display("ENGINE %s: left out, as this build holds N = %0d, L = %0d and node size %0d",
               test_name, DciNMax, ListMax, NodeMax);
      $display("TEST engine_%s SKIP", test_name);
      $finish;
    end

    case (test_name)
      "directed": begin
        // smallest and largest codes, a root that is one node, every list size
        for (int list_log2 = 0; list_log2 < ListSizes; list_log2++) begin
          start_job(make_job(8, 32, 1 << list_log2, LLR_CLEAN));
          start_job(make_job(40, 512, 1 << list_log2, LLR_NOISY));
          start_job(make_job(20, 64, 1 << list_log2, LLR_ZERO));
          start_job(make_job(1, 32, 1 << list_log2, LLR_CLEAN));
          start_job(make_job(140, 512, 1 << list_log2, LLR_CLEAN));
        end
        drain();
      end
      "random": run_random(60, LLR_RANDOM, 1'b1);
      "noisy":  run_random(60, LLR_NOISY, 1'b0);
      "clean":  run_random(40, LLR_CLEAN, 1'b0);
      "zero":   run_random(20, LLR_ZERO, 1'b0);
      "ties":   run_random(30, LLR_TIES, 1'b0);
      "cover": begin
        for (int list_log2 = 0; list_log2 < ListSizes; list_log2++) begin
          for (int c = 0; c < 8; c++) begin
            int n_log2;
            int e;
            int a;
            n_log2 = DecLogNMin + int'($urandom_range(DciLogNMax - DecLogNMin));
            e = (1 << (n_log2 - 1)) + int'($urandom_range(1 << n_log2));
            a = pick_a(n_log2, e);
            if (a > 0) start_job(make_job(a, e, 1 << list_log2, LLR_NOISY));
          end
          drain();
        end
        // codes drawn for the cells still missing, sent clean so that no early end cuts them short
        for (int c = 0; c < Classes; c++) begin
          for (int t = 0; t < CellSizes; t++) begin
            for (int l = 0; l < ListSizes; l++) begin
              for (int tries = 0; tries < 3 && cell_count[c][t][l] == 0; tries++) begin
                int a;
                int e;
                find_code(c, t + 3, a, e);
                if (a > 0) begin
                  start_job(make_job(a, e, 1 << l, LLR_CLEAN));
                  drain();
                end
              end
            end
          end
        end
        check_cells();
      end
      "roots": begin
        // the only codes whose schedule is one node: N = 32 with K of 29 to 32
        for (int a = 5; a <= 8; a++) begin
          int records[1536];
          int count;
          count = gal_model_schedule(a, 32, ClassMaskBuild, records, 512);
          if (count != 1 || records[0] != 5 || records[2] != RootClass[a-5]) begin
            fail($sformatf("a %0d e 32: %0d nodes, first class %0d level %0d", a, count,
                           records[2], records[0]));
          end
          for (int list_log2 = 0; list_log2 < ListSizes; list_log2++) begin
            start_job(make_job(a, 32, 1 << list_log2, LLR_CLEAN));
            start_job(make_job(a, 32, 1 << list_log2, LLR_NOISY));
            start_job(make_job(a, 32, 1 << list_log2, LLR_ZERO));
            start_job(make_job(a, 32, 1 << list_log2, LLR_TIES));
          end
        end
        drain();
      end
      "abort": begin
        for (int c = 0; c < 12; c++) begin
          job = make_job(40, DciNMax, ListMax, LLR_NOISY);
          job.abort_delay = int'($urandom_range(350));
          start_job(job);
          start_job(make_job(30, DciNMax / 2, 1 << $urandom_range(ListSizes - 1), LLR_NOISY));
        end
        drain();
      end
      "abort_fg": begin
        // an abort while a descent has two f/g operations in flight, with the next decode
        // waiting at the start handshake
        for (int c = 0; c < 16; c++) begin
          int wait_ops;
          job = make_job(40, DciNMax, ListMax, LLR_NOISY);
          job.abort_delay = 0;
          job.abort_pulse = 1;
          start_job(job);
          wait_ops = 1 + int'($urandom_range(5));
          do begin
            @(posedge clk);
            if (u_engine.u_tree.u_fg.s1_valid_q && u_engine.u_tree.u_fg.s2_valid_q &&
                u_engine.u_tree.exec_fg_op_valid) begin
              wait_ops--;
            end
          end while (wait_ops > 0 && !tree_srch_start_ready);
          srch_eng_abort <= 1'b1;
          @(posedge clk);
          srch_eng_abort <= 1'b0;
          start_job(make_job(30, DciNMax / 2, 1 << $urandom_range(ListSizes - 1), LLR_NOISY));
          drain();
        end
        $display("ENGINE abort_fg: %0d of 16 aborts found two f/g operations in flight",
                 fg_abort_hits);
        if (fg_abort_hits < 8) fail("too few aborts met f/g operations in flight");
      end
      "reset": begin
        // reset in mid-decode, then decodes from a clean start
        for (int c = 0; c < 4; c++) begin
          job = make_job(40, DciNMax, ListMax, LLR_NOISY);
          start_job(job);
          repeat (20 + $urandom_range(600)) @(posedge clk);
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          result_q.delete();
          check_q.delete();
          early_q.delete();
          steps_q.delete();
          end_cycle_q.delete();
          expected_steps.delete();
          buffer_busy = '0;
          checking_steps = 0;
          rst_n <= 1'b1;
          @(posedge clk);
          start_job(make_job(30, 128, 1 << $urandom_range(ListSizes - 1), LLR_CLEAN));
          drain();
        end
      end
      "abandon": begin
        // benchmark codes at aggregation levels 4, 8 and 16, noise and noisy codewords, with the
        // default threshold and with random ones; RTL and model must end on the same list step
        for (int c = 0; c < 30; c++) begin
          int e;
          int a;
          int list_size;
          if (DciNMax >= 512) begin
            a = 40;
            e = (c % 3 == 0) ? 432 : (c % 3 == 1) ? 864 : 1728;
          end else begin
            // the build's largest N at E of 27/32, 1 and 9/8 of it
            e = int'(DciNMax) * ((c % 3 == 0) ? 27 : (c % 3 == 1) ? 32 : 36) / 32;
            a = pick_a(DciLogNMax, e);
          end
          list_size = (c % 5 == 4 && ListSizes > 1) ? 1 << $urandom_range(ListSizes - 2) : ListMax;
          job = make_job(a, e, list_size, (c % 4 == 3) ? LLR_NOISY : LLR_NOISE);
          if (c % 3 == 2) begin
            job.threshold = int'($urandom_range(1, 16'hffff));
          end else if (DciNMax >= 512) begin
            job.threshold = AbandonDefault;
          end else begin
            // below N = 512 the default ends almost no noise decode before its flags, so the
            // build takes its half or its quarter
            job.threshold = AbandonDefault >> $urandom_range(1, 2);
          end
          start_job(job);
        end
        for (int c = 0; c < 20; c++) begin
          int n_log2;
          int e;
          int a;
          // below N = 512 a draw without a code is drawn again, to run no fewer decodes
          do begin
            n_log2 = DecLogNMin + int'($urandom_range(DciLogNMax - DecLogNMin));
            e = (1 << n_log2) / 2 + int'($urandom_range(1 << n_log2));
            a = pick_a(n_log2, e);
          end while (a < 0 && DciNMax < 512);
          if (a < 0) continue;
          job = make_job(a, e, 1 << $urandom_range(ListSizes - 1),
                         (c % 2 == 0) ? LLR_NOISE : LLR_NOISY);
          job.threshold = int'($urandom_range(1, 16'hffff));
          start_job(job);
        end
        drain();
        $display("ENGINE abandon: %0d of %0d decodes abandoned in the model, %0d ended on flags",
                 abandoned_count, cases_run, flagged_count);
        if (abandoned_count < 5 || cases_run - abandoned_count < 5) begin
          fail("abandonment test needs both abandoned and finished decodes");
        end
      end
      "noise": begin
        // noise-only decodes at the default threshold against a full decode of the same code,
        // start to verdict one at a time, and as the engine period of a search: start to the
        // next start with the starts back to back, the last one to its verdict
        int e_list[3] = '{432, 864, 1728};
        ready_percent = 100;
        foreach (e_list[k]) begin
          real noise_sum;
          real period_sum;
          int full_cycles;
          noise_sum = 0.0;
          start_job(make_job(40, e_list[k], 8, LLR_CLEAN));
          drain();
          full_cycles = last_cycles;
          for (int c = 0; c < 40; c++) begin
            job = make_job(40, e_list[k], 8, LLR_NOISE);
            job.threshold = AbandonDefault;
            start_job(job);
            drain();
            noise_sum += real'(last_cycles);
          end
          $display("ENGINE noise N=512 K=64 E=%0d L=8: %0.1f%% of a full decode (%0.1f / %0d cycles, start to verdict, 40 frames)",
                   e_list[k], 100.0 * noise_sum / 40.0 / real'(full_cycles), noise_sum / 40.0,
                   full_cycles);
          start_log.delete();
          stop_start_measure = 1;
          for (int c = 0; c < 40; c++) begin
            job = make_job(40, e_list[k], 8, LLR_NOISE);
            job.threshold = AbandonDefault;
            start_job(job);
          end
          drain();
          stop_start_measure = 0;
          period_sum = real'(last_verdict_cycle - start_log[0]);
          $display("ENGINE noise period N=512 K=64 E=%0d L=8: %0.1f%% of a full decode (%0.1f / %0d cycles, start to next start, 40 frames back to back)",
                   e_list[k], 100.0 * period_sum / 40.0 / real'(full_cycles), period_sum / 40.0,
                   full_cycles);
        end
      end
      "bench": begin
        int worst;
        worst = 0;
        ready_percent = 100;
        for (int c = 0; c < 8; c++) begin
          start_job(make_job(40, 432, 8, (c < 4) ? LLR_CLEAN : LLR_NOISY));
          drain();
          $display(
              "ENGINE bench classes %03h N=512 K=64 E=432 L=8 case %0d: %0d cycles, %0d list steps",
              ClassMaskBuild, c, last_cycles, last_steps);
          if (last_cycles > worst) worst = last_cycles;
        end
        $display("ENGINE bench worst %0d cycles to the verdict, target %0d", worst,
                 BenchCycleTarget);
        if (worst > BenchCycleTarget) fail("benchmark decode over the cycle target");
        if (queue_peak >= int'(u_engine.u_crc.EventDepth)) fail("crc queue filled on the benchmark code");
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(posedge clk);
    $display("ENGINE %s: list-step loop %0d..%0d cycles, crc queue peak %0d of %0d", test_name,
             loop_min, loop_max, queue_peak, u_engine.u_crc.EventDepth);
    if (loop_max > ListStepBudget) begin
      fail($sformatf("list-step loop of %0d cycles, budget %0d", loop_max, ListStepBudget));
    end
    $display("ENGINE %s: %0d stops, end at most %0d and verdict at most %0d cycles after a stop, %0d list steps past a stop at most",
             test_name, stops, stop_end_max, stop_verdict_max, steps_past_stop_max);
    if (stop_start_count != 0) begin
      $display("ENGINE %s: stop pulse to the next start accepted %0d to %0d cycles, mean %0.1f over %0d back-to-back stops",
               test_name, stop_start_min, stop_start_max,
               real'(stop_start_sum) / real'(stop_start_count), stop_start_count);
    end
    if (aborts_late != 0) $display("ENGINE %s: %0d aborts came after the decode's end", test_name,
                                   aborts_late);
    print_class_steps();
    $display("ENGINE %s: skipped %0d cases above N = %0d or L = %0d", test_name, cases_skipped,
             DciNMax, ListMax);
    if (cases_run == 0) fail("no case ran");
    if (errors == 0) $display("TEST engine_%s PASS (%0d decodes)", test_name, cases_run);
    else $display("TEST engine_%s FAIL (%0d errors)", test_name, errors);
    $finish;
  end

  // a decode with no verdict for this long has hung
  int unsigned verdict_wait_q;

  always @(posedge clk) begin
    if (!rst_n || result_q.size() == 0 || crc_srch_verdict_valid) begin
      verdict_wait_q <= 0;
    end else begin
      verdict_wait_q <= verdict_wait_q + 1;
    end
    if (verdict_wait_q == WatchdogCycles) begin
      $display("ERROR: no verdict for %0d cycles", WatchdogCycles);
      $display("TEST engine_%s FAIL (watchdog)", test_name);
      $finish;
    end
  end

  initial begin
    #(2 * 4000000);
    $display("ERROR: simulation watchdog");
    $display("TEST engine_%s FAIL (watchdog)", test_name);
    $finish;
  end

endmodule
