module gal_cons_tb;
  import gal_pkg::*;

  `include "gal_model_dpi.svh"

  parameter logic [8:0] ClassEnable = ConsClassEnable;

  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned FrontEndCycles = 600;
  localparam int unsigned ReuseCycles = 4;
  localparam int unsigned BuildCyclesMax = 40;
  localparam int unsigned TakeIntervalMax = 24;
  localparam int unsigned BuildLogNLimit = 9;
  localparam int unsigned EncBeatsMax = EncNMax / EncMaskBeat;
  localparam int DirectedA[4] = '{40, 130, 135, 1};
  localparam int DirectedE[4] = '{432, 351, 321, 25};

  // a repetition, a punctured and a shortened code at the N of a build below the full size
  localparam int BuildModeA[3] = '{1, 1, DciNMax / 2 - DciCrcW};
  localparam int BuildModeE[3] = '{DciNMax, DciNMax - 4, DciNMax - 1};

  typedef struct {
    int n_log2;
    int k;
    int e;
    int mode;
    int pc_count;
    int pc_wm;
    int beats;
    logic [EncBeatsMax-1:0][EncMaskBeat-1:0] frozen;
    logic [EncBeatsMax-1:0][EncMaskBeat-1:0] pc;
  } enc_case_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic code_req_valid = 1'b0;
  logic code_req_ready;
  gal_code_req_t code_req = '0;
  logic code_rsp_valid;
  logic code_rsp_ready = 1'b0;
  gal_code_rsp_t code_rsp;
  logic build_valid = 1'b0;
  logic build_ready;
  gal_build_req_t build_req = '0;
  logic built_valid;
  logic built_ready = 1'b0;
  gal_buf_done_t built;
  logic [EngineCount-1:0] rd_en = '0;
  logic [EngineCount-1:0][EnginePairW-1:0] rd_buffer = '0;
  logic [EngineCount-1:0][SchedAddrW-1:0] rd_addr = '0;
  gal_sched_rec_t [EngineCount-1:0] rd_data;
  gal_sched_rec_t [EngineCount-1:0][PairsPerEngine-1:0] sched_first;
  gal_hyp_ctx_t [EngineCount-1:0][PairsPerEngine-1:0] eng_ctx;
  logic [EngineCount-1:0][PairsPerEngine-1:0][DciKMax-1:0][DciKW-1:0] crc_pi;
  logic enc_req_valid = 1'b0;
  logic enc_req_ready;
  gal_enc_cons_req_t enc_req = '0;
  logic mask_valid;
  logic mask_ready = 1'b0;
  gal_enc_mask_beat_t mask;

  int seed = 1;
  int errors = 0;
  int checks = 0;
  // codes above the build's N, left out and counted
  int enc_skipped = 0;
  int params_skipped = 0;
  int builds_skipped = 0;
  longint cycle = 0;
  string cases_dir = "dv/tests/cases";
  int pi_table[DciKMax+1][$];
  enc_case_t enc_cases[$];
  int build_mode_seen[3];
  int build_cycles_max = 0;
  int bench_cycles = -1;
  int longest_cycles = -1;
  int enc_cycles_max = 0;
  int other_reads = 0;
  longint both_read_cycles = 0;
  int enc_during_builds = 0;
  int pair_builds[PairCount];
  int pair_order[$];
  bit build_open = 1'b0;
  bit reads_stop = 1'b0;
  // a reset ends the reads of a build cut short
  int reads_epoch = 0;

  // schedule expected in each pair, as level, index, class triples, and the rest of what the
  // pair holds once built
  int sched_expected[PairCount][$];
  bit sched_valid[PairCount];
  gal_hyp_ctx_t ctx_expected[PairCount];
  int pi_k[PairCount];

  // build cycles of builds on a quiet unit, by N and rate-matching mode
  bit quiet_builds = 1'b0;
  int size_builds[16][3];
  int size_cycles_max[16][3];
  int take_interval_min = -1;
  int take_interval_max = -1;
  int stream_cycles_max = 0;

  // one build request and the model's schedule, frozen set and node count for it
  class build_job;
    gal_build_req_t req;
    int pair;
    int a;
    int e;
    int n_log2;
    int mode;
    int count;
    int records[1536];
    byte unsigned frozen[512];
  endclass

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR watchdog after %0d cycles", cycle);
      $display("TEST cons FAIL");
      $finish;
    end
  end

  // both engines reading in one cycle, and encoder requests taken while a build is open
  always @(posedge clk) begin
    if (rst_n && EngineCount > 1 && rd_en == '1) both_read_cycles <= both_read_cycles + 1;
    if (rst_n && build_open && enc_req_valid && enc_req_ready) begin
      enc_during_builds <= enc_during_builds + 1;
    end
  end

  gal_cons #(
      .ClassEnable(ClassEnable)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .srch_cons_code_req_valid (code_req_valid),
      .cons_srch_code_req_ready (code_req_ready),
      .srch_cons_code_req       (code_req),
      .cons_srch_code_rsp_valid (code_rsp_valid),
      .srch_cons_code_rsp_ready (code_rsp_ready),
      .cons_srch_code_rsp       (code_rsp),
      .srch_cons_build_valid    (build_valid),
      .cons_srch_build_ready    (build_ready),
      .srch_cons_build          (build_req),
      .cons_srch_built_valid    (built_valid),
      .srch_cons_built_ready    (built_ready),
      .cons_srch_built          (built),
      .tree_cons_sched_rd_en    (rd_en),
      .tree_cons_sched_rd_buffer(rd_buffer),
      .tree_cons_sched_rd_addr  (rd_addr),
      .cons_tree_sched_rd_data  (rd_data),
      .cons_tree_sched_first    (sched_first),
      .cons_eng_ctx             (eng_ctx),
      .cons_crc_pi              (crc_pi),
      .enc_cons_req_valid       (enc_req_valid),
      .cons_enc_req_ready       (enc_req_ready),
      .enc_cons_req             (enc_req),
      .cons_enc_mask_valid      (mask_valid),
      .enc_cons_mask_ready      (mask_ready),
      .cons_enc_mask            (mask)
  );

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $display("ERROR %s", message);
  endtask

  // vector files, lines starting with # are comments
  task automatic load_cases();
    int fd;
    string line;
    fd = $fopen({cases_dir, "/cons_pi.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", cases_dir, "/cons_pi.txt"});
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      int k;
      int pos = 0;
      if (line.len() == 0 || line[0] == "#") continue;
      k = line.atoi();
      // split on spaces
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == " ") begin
          pi_table[k].push_back(line.substr(i + 1, line.len() - 1).atoi());
          pos++;
        end
      end
      if (pos != k) fail($sformatf("cons_pi.txt line for K=%0d has %0d entries", k, pos));
    end
    $fclose(fd);

    fd = $fopen({cases_dir, "/cons_enc.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", cases_dir, "/cons_enc.txt"});
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      enc_case_t c;
      int fields;
      int offset;
      if (line.len() == 0 || line[0] == "#") continue;
      fields = $sscanf(line, "%d %d %d %d %d %d", c.n_log2, c.k, c.e, c.mode, c.pc_count, c.pc_wm);
      if (fields != 6) begin
        fail({"unparsed line in cons_enc.txt: ", line});
        continue;
      end
      if (c.n_log2 > int'(EncLogNMax)) begin
        enc_skipped++;
        continue;
      end
      c.beats = (c.n_log2 > 6) ? (1 << (c.n_log2 - 6)) : 1;
      // the masks follow the sixth field
      offset  = 0;
      for (int f = 0; f < 6; f++) begin
        while (line[offset] != " ") offset++;
        offset++;
      end
      c.frozen = '0;
      c.pc = '0;
      for (int b = 0; b < c.beats; b++) begin
        logic [63:0] frozen_word;
        logic [63:0] pc_word;
        if ($sscanf(
                line.substr(offset + b * 34, offset + b * 34 + 32), "%h %h", frozen_word, pc_word
            ) != 2) begin
          fail({"unparsed mask in cons_enc.txt: ", line});
        end
        c.frozen[b] = frozen_word;
        c.pc[b] = pc_word;
      end
      enc_cases.push_back(c);
    end
    $fclose(fd);
    $display("cons loaded interleaver tables and %0d encoder cases", enc_cases.size());
    if (enc_cases.size() == 0) fail("no encoder cases");
  endtask

  // code parameter requests, several in flight, against the model
  // rate boundaries of every A: 16K = 9E, 16K = 7E, E = N and the 9/8 rule
  function automatic void boundary_codes(ref int req_a[$], ref int req_e[$]);
    for (int a = 1; a <= DciAMax; a++) begin
      int k = a + DciCrcW;
      int e_list[$];
      e_list = '{k, k + 1, (16 * k) / 9, (16 * k) / 9 + 1, (16 * k + 6) / 7, (16 * k) / 7 + 1};
      for (int n = 5; n <= 13; n++) begin
        e_list.push_back((1 << n) - 1);
        e_list.push_back(1 << n);
        e_list.push_back((1 << n) + 1);
        e_list.push_back((9 << n) / 8);
        e_list.push_back((9 << n) / 8 + 1);
      end
      foreach (e_list[i]) begin
        for (int d = -1; d <= 1; d++) begin
          if (e_list[i] + d >= 1 && e_list[i] + d <= EMax) begin
            req_a.push_back(a);
            req_e.push_back(e_list[i] + d);
          end
        end
      end
    end
  endfunction

  task automatic test_params(input int random_count, input bit boundaries);
    int req_a[$];
    int req_e[$];
    int count;
    int answered = 0;
    if (boundaries) boundary_codes(req_a, req_e);
    for (int i = 0; i < random_count; i++) begin
      req_a.push_back(0);
      req_e.push_back(0);
    end
    count = req_a.size();
    for (int i = count - random_count; i < count; i++) begin
      int k;
      req_a[i] = $urandom_range(DciAMax, 1);
      k = req_a[i] + DciCrcW;
      case ($urandom_range(
          3
      ))
        0: req_e[i] = $urandom_range(k + 40, (k > 40) ? k - 40 : 1);
        1: req_e[i] = $urandom_range(1024, k);
        2: req_e[i] = $urandom_range(EMax, k);
        default: req_e[i] = (1 << $urandom_range(13, 5)) + $urandom_range(2) - 1;
      endcase
      if (req_e[i] > EMax) req_e[i] = EMax;
    end
    fork
      begin
        for (int i = 0; i < count; i++) begin
          code_req_valid <= 1'b1;
          code_req <= '{a: DciAW'(req_a[i]), e: EW'(req_e[i])};
          do @(posedge clk); while (!code_req_ready);
          if ($urandom_range(1) == 0) begin
            code_req_valid <= 1'b0;
            code_req <= gal_code_req_t'($urandom());
            repeat ($urandom_range(3, 1)) @(posedge clk);
          end
        end
        code_req_valid <= 1'b0;
      end
      while (answered < count) begin
        code_rsp_ready <= ($urandom_range(3) != 0);
        @(posedge clk);
        if (code_rsp_valid && code_rsp_ready) begin
          int a = req_a[answered];
          int e = req_e[answered];
          int n_log2;
          int mode;
          int status = gal_model_code_params(a, e, n_log2, mode);
          checks++;
          if (status >= 0 && n_log2 > int'(DciLogNMax)) begin
            checks--;
            params_skipped++;
          end else if (status < 0) begin
            if (code_rsp.valid_code) fail($sformatf("A=%0d E=%0d: valid_code for K > E", a, e));
          end else if (!code_rsp.valid_code || int'(code_rsp.n_log2) != n_log2
                       || int'(code_rsp.mode) != mode) begin
            fail($sformatf(
                 "A=%0d E=%0d: got valid %0d n %0d mode %0d, model n %0d mode %0d",
                 a,
                 e,
                 code_rsp.valid_code,
                 code_rsp.n_log2,
                 code_rsp.mode,
                 n_log2,
                 mode
                 ));
          end
          answered++;
        end
      end
    join
    code_rsp_ready <= 1'b0;
    code_req_valid <= 1'b0;
  endtask

  // pair p is read by engine p / PairsPerEngine as its buffer p % PairsPerEngine
  function automatic int pair_engine(input int pair);
    return pair / PairsPerEngine;
  endfunction

  function automatic int pair_buffer(input int pair);
    return pair % PairsPerEngine;
  endfunction

  task automatic read_record(input int pair, input int addr, output gal_sched_rec_t rec);
    int engine = pair_engine(pair);
    rd_en[engine] <= 1'b1;
    rd_buffer[engine] <= EnginePairW'(pair_buffer(pair));
    rd_addr[engine] <= SchedAddrW'(addr);
    @(posedge clk);
    rd_en[engine]   <= 1'b0;
    rd_addr[engine] <= SchedAddrW'($urandom());
    @(posedge clk);
    rec = rd_data[engine];
  endtask

  function automatic bit record_matches(gal_sched_rec_t rec, int level, int index, int node_class);
    return int'(rec.level) == level && int'(rec.index) == index
        && int'(rec.node_class) == node_class;
  endfunction

  // information pattern of a node class, local index 0 first
  function automatic bit class_info(int node_class, int size, int local_index);
    case (node_class)
      NODE_RATE0: return 1'b0;
      NODE_RATE1: return 1'b1;
      NODE_REP: return local_index == size - 1;
      NODE_SPC: return local_index != 0;
      NODE_TYPE1: return local_index >= size - 2;
      NODE_TYPE2: return local_index >= size - 3;
      NODE_TYPE3: return local_index >= 2;
      NODE_TYPE4: return local_index >= 3;
      NODE_TYPE5: return local_index == size - 5 || local_index >= size - 3;
      default: return 1'b0;
    endcase
  endfunction

  // random records of the built pairs of one engine other than skip_pair, until reads_stop
  task automatic background_reads(input int engine, input int skip_pair);
    int epoch = reads_epoch;
    while (!reads_stop && reads_epoch == epoch) begin
      int pairs[$];
      int pair;
      int addr;
      gal_sched_rec_t rec;
      for (int b = 0; b < PairsPerEngine; b++) begin
        int p = PairsPerEngine * engine + b;
        if (p != skip_pair && sched_valid[p]) pairs.push_back(p);
      end
      if (pairs.size() == 0) begin
        @(posedge clk);
        continue;
      end
      pair = pairs[$urandom_range(pairs.size()-1)];
      addr = $urandom_range(sched_expected[pair].size() / 3 - 1);
      read_record(pair, addr, rec);
      checks++;
      other_reads++;
      if (!record_matches(
              rec,
              sched_expected[pair][3*addr],
              sched_expected[pair][3*addr+1],
              sched_expected[pair][3*addr+2]
          )) begin
        fail($sformatf(
             "pair %0d record %0d changed while pair %0d was built or read", pair, addr, skip_pair
             ));
      end
    end
  endtask

  // context, interleaver table and first record of every built pair but skip_pair
  task automatic check_held_pairs(input int skip_pair);
    for (int p = 0; p < PairCount; p++) begin
      int engine = pair_engine(p);
      int buffer = pair_buffer(p);
      if (p == skip_pair || !sched_valid[p]) continue;
      checks++;
      if (eng_ctx[engine][buffer] != ctx_expected[p]) begin
        fail($sformatf("pair %0d context changed during a build of pair %0d", p, skip_pair));
      end
      checks++;
      for (int i = 0; i < pi_k[p]; i++) begin
        if (int'(crc_pi[engine][buffer][i]) != pi_table[pi_k[p]][i]) begin
          fail($sformatf("pair %0d Pi(%0d) changed during a build of pair %0d", p, i, skip_pair));
          break;
        end
      end
      checks++;
      if (!record_matches(
              sched_first[engine][buffer],
              sched_expected[p][0],
              sched_expected[p][1],
              sched_expected[p][2]
          )) begin
        fail($sformatf("pair %0d first record changed during a build of pair %0d", p, skip_pair));
      end
    end
  endtask

  // request and model results of one build, or null for a code above the build's N
  task automatic prepare_build(input int pair, input int a, input int e, output build_job job);
    int n_log2;
    int mode;
    int k = a + DciCrcW;
    job = null;
    if (gal_model_code_params(a, e, n_log2, mode) < 0) begin
      fail($sformatf("test drew an invalid code A=%0d E=%0d", a, e));
      return;
    end
    if (n_log2 > int'(DciLogNMax)) begin
      builds_skipped++;
      return;
    end
    job = new();
    job.pair = pair;
    job.a = a;
    job.e = e;
    job.n_log2 = n_log2;
    job.mode = mode;
    job.count = gal_model_schedule(a, e, int'(ClassEnable), job.records, 512);
    void'(gal_model_frozen(a, e, job.frozen));
    build_mode_seen[mode]++;

    job.req = '0;
    job.req.buffer = PairIdxW'(pair);
    job.req.ctx.tag = HypTagW'($urandom());
    job.req.ctx.n_log2 = LogNW'(n_log2);
    job.req.ctx.mode = gal_rm_mode_e'(mode);
    job.req.ctx.k = DciKW'(k);
    job.req.ctx.a = DciAW'(a);
    job.req.ctx.e = EW'(e);
    for (int r = 0; r < RntiMax; r++) job.req.ctx.rnti[r] = RntiW'($urandom());
    job.req.ctx.rnti_count = RntiCountW'($urandom_range(RntiMax, 1));
    job.req.ctx.list_log2  = ListLogW'($urandom());
    job.req.ctx.node_count = SchedCountW'($urandom());
  endtask

  // build cycles by N and mode, and the limit for a full build at N = 512
  task automatic note_build_cycles(input build_job job, input int build_cycles);
    if (!quiet_builds) return;
    size_builds[job.n_log2][job.mode]++;
    if (build_cycles > size_cycles_max[job.n_log2][job.mode]) begin
      size_cycles_max[job.n_log2][job.mode] = build_cycles;
    end
    checks++;
    if (job.n_log2 == int'(BuildLogNLimit) && build_cycles > int'(BuildCyclesMax)) begin
      fail($sformatf("A=%0d E=%0d N=512: build took %0d cycles", job.a, job.e, build_cycles));
    end
  endtask

  // one build against the model, reading the other pairs meanwhile
  task automatic run_build(input int pair, input int a, input int e, output int build_cycles);
    build_job job;
    longint   start_cycle;

    build_cycles = 0;
    prepare_build(pair, a, e, job);
    if (job == null) return;

    build_valid <= 1'b1;
    build_req   <= job.req;
    do @(posedge clk); while (!build_ready);
    start_cycle = cycle;
    build_open  = 1'b1;
    build_valid <= 1'b0;
    build_req   <= gal_build_req_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    pair_builds[pair]++;
    // the pair's old schedule is gone once the build is taken
    sched_valid[pair] = 1'b0;

    // every other built pair must hold its schedule while this one is built
    reads_stop = 1'b0;
    fork
      begin
        built_ready <= 1'b0;
        do @(posedge clk); while (!built_valid);
        build_cycles = int'(cycle - start_cycle);
        repeat ($urandom_range(3)) @(posedge clk);
        built_ready <= 1'b1;
        @(posedge clk);
        built_ready <= 1'b0;
        build_open = 1'b0;
        reads_stop = 1'b1;
      end
      background_reads(0, pair);
      if (EngineCount > 1) background_reads(1, pair);
    join

    checks++;
    if (int'(built.buffer) != pair || built.tag != job.req.ctx.tag) begin
      fail($sformatf(
           "built response pair %0d tag %0h, expected %0d %0h",
           built.buffer,
           built.tag,
           pair,
           job.req.ctx.tag
           ));
    end
    note_build_cycles(job, build_cycles);
    check_held_pairs(pair);
    verify_build(job);
  endtask

  // context, interleaver table, first record and schedule of a built pair against the model
  task automatic verify_build(input build_job job);
    int pair = job.pair;
    int engine = pair_engine(pair);
    int buffer = pair_buffer(pair);
    int k = job.a + DciCrcW;

    // context
    checks++;
    begin
      gal_hyp_ctx_t expected_ctx = job.req.ctx;
      expected_ctx.node_count = SchedCountW'(job.count);
      if (eng_ctx[engine][buffer] != expected_ctx) begin
        fail($sformatf(
             "A=%0d E=%0d pair %0d: context %p, expected %p",
             job.a,
             job.e,
             pair,
             eng_ctx[engine][buffer],
             expected_ctx
             ));
      end
      ctx_expected[pair] = expected_ctx;
      pi_k[pair] = k;
    end

    // interleaver table
    for (int i = 0; i < k; i++) begin
      checks++;
      if (pi_table[k].size() != k || int'(crc_pi[engine][buffer][i]) != pi_table[k][i]) begin
        fail($sformatf(
             "pair %0d K=%0d Pi(%0d) = %0d, expected %0d",
             pair,
             k,
             i,
             crc_pi[engine][buffer][i],
             (pi_table[k].size() == k) ? pi_table[k][i] : -1
             ));
        break;
      end
    end

    // first record, also kept apart for the start of a decode
    checks++;
    if (!record_matches(
            sched_first[engine][buffer], job.records[0], job.records[1], job.records[2]
        )) begin
      fail($sformatf(
           "A=%0d E=%0d pair %0d: first record level %0d index %0d class %0d, model %0d %0d %0d",
           job.a,
           job.e,
           pair,
           sched_first[engine][buffer].level,
           sched_first[engine][buffer].index,
           sched_first[engine][buffer].node_class,
           job.records[0],
           job.records[1],
           job.records[2]
           ));
    end

    // schedule records, and the frozen set they imply, while the other engine reads its own pairs
    sched_expected[pair].delete();
    reads_stop = 1'b0;
    fork
      if (EngineCount > 1) background_reads(1 - engine, pair);
      begin
        read_schedule(pair, job.a, job.e, job.n_log2, job.count, job.records, job.frozen);
        reads_stop = 1'b1;
      end
    join
    sched_valid[pair] = 1'b1;
  endtask

  // codes offered back to back, a batch of distinct pairs at a time, while the pairs outside the
  // batch are read. answers must come in take order and each batch is checked in full after it
  task automatic test_stream(input int code_a[$], input int code_e[$], input bit held_reads);
    int batch = (PairCount > 2) ? PairCount - 1 : PairCount;
    int first_pair = 0;
    int next = 0;
    while (next < code_a.size()) begin
      build_job jobs[$];
      longint take_cycle[$];
      for (int j = 0; j < batch && next < code_a.size(); j++) begin
        build_job job;
        prepare_build((first_pair + j) % PairCount, code_a[next], code_e[next], job);
        next++;
        if (job != null) jobs.push_back(job);
      end
      first_pair = (first_pair + 1) % PairCount;
      if (jobs.size() == 0) continue;

      reads_stop = 1'b0;
      build_open = 1'b1;
      fork
        begin
          foreach (jobs[j]) begin
            build_valid <= 1'b1;
            build_req   <= jobs[j].req;
            do @(posedge clk); while (!build_ready);
            take_cycle.push_back(cycle);
            pair_builds[jobs[j].pair]++;
            sched_valid[jobs[j].pair] = 1'b0;
          end
          build_valid <= 1'b0;
          build_req   <= gal_build_req_t'({$urandom(), $urandom(), $urandom(), $urandom()});
        end
        begin
          built_ready <= 1'b1;
          foreach (jobs[j]) begin
            int build_cycles;
            do @(posedge clk); while (!built_valid);
            build_cycles = int'(cycle - take_cycle[j]);
            checks++;
            if (int'(built.buffer) != jobs[j].pair || built.tag != jobs[j].req.ctx.tag) begin
              fail($sformatf(
                   "answer %0d of a batch: pair %0d tag %0h, expected %0d %0h",
                   j,
                   built.buffer,
                   built.tag,
                   jobs[j].pair,
                   jobs[j].req.ctx.tag
                   ));
            end
            note_build_cycles(jobs[j], build_cycles);
            if (quiet_builds && build_cycles > stream_cycles_max) stream_cycles_max = build_cycles;
            if (quiet_builds && j > 0) begin
              int interval = int'(take_cycle[j] - take_cycle[j-1]);
              if (take_interval_min < 0 || interval < take_interval_min) begin
                take_interval_min = interval;
              end
              if (interval > take_interval_max) take_interval_max = interval;
              checks++;
              if (interval > int'(TakeIntervalMax)) begin
                fail($sformatf(
                     "A=%0d E=%0d taken %0d cycles after the build before it",
                     jobs[j].a,
                     jobs[j].e,
                     interval
                     ));
              end
            end
          end
          built_ready <= 1'b0;
          reads_stop = 1'b1;
        end
        if (held_reads) background_reads(0, -1);
        if (held_reads && EngineCount > 1) background_reads(1, -1);
      join
      build_open = 1'b0;
      check_held_pairs(-1);
      foreach (jobs[j]) verify_build(jobs[j]);
    end
  endtask

  // the first code of each N and rate-matching mode, scanning K from the top and from the bottom
  task automatic size_codes(ref int code_a[$], ref int code_e[$]);
    for (int direction = 0; direction < 2; direction++) begin
      bit found[16][3];
      found = '{default: '{default: 1'b0}};
      for (int i = 0; i < CrcAMax; i++) begin
        int a = (direction == 0) ? CrcAMax - i : i + 1;
        int k = a + DciCrcW;
        for (int e = k; e <= 2 * DciNMax && e <= EMax; e++) begin
          int n_log2;
          int mode;
          if (gal_model_code_params(a, e, n_log2, mode) < 0 || n_log2 > int'(DciLogNMax)) continue;
          if (!found[n_log2][mode]) begin
            found[n_log2][mode] = 1'b1;
            code_a.push_back(a);
            code_e.push_back(e);
          end
        end
      end
    end
  endtask

  // every code of the build's largest N with its own frozen set: each E below N, and one E at N
  // for the repetition codes, whose frozen set does not depend on E
  task automatic full_size_codes(ref int code_a[$], ref int code_e[$]);
    for (int a = 1; a <= int'(CrcAMax); a++) begin
      int k = a + DciCrcW;
      for (int e = k; e <= int'(DciNMax); e++) begin
        int n_log2;
        int mode;
        if (gal_model_code_params(a, e, n_log2, mode) < 0 || n_log2 != int'(DciLogNMax)) continue;
        code_a.push_back(a);
        code_e.push_back(e);
      end
    end
  endtask

  // all records of a pair against the model, and the frozen set they imply
  task automatic read_schedule(input int pair, input int a, input int e, input int n_log2,
                               input int count, input int records[1536],
                               input byte unsigned frozen[512]);
    begin
      bit info_seen[512];
      int covered = 0;
      for (int i = 0; i < 512; i++) info_seen[i] = 1'b0;
      for (int i = 0; i < count; i++) begin
        gal_sched_rec_t rec;
        int size;
        read_record(pair, i, rec);
        sched_expected[pair].push_back(records[3*i]);
        sched_expected[pair].push_back(records[3*i+1]);
        sched_expected[pair].push_back(records[3*i+2]);
        checks++;
        if (!record_matches(rec, records[3*i], records[3*i+1], records[3*i+2])) begin
          fail($sformatf(
               "A=%0d E=%0d pair %0d record %0d: level %0d index %0d class %0d, model %0d %0d %0d",
               a,
               e,
               pair,
               i,
               rec.level,
               rec.index,
               rec.node_class,
               records[3*i],
               records[3*i+1],
               records[3*i+2]
               ));
        end
        size = 1 << int'(rec.level);
        for (int j = 0; j < size && int'(rec.index) * size + j < 512; j++) begin
          info_seen[int'(rec.index)*size+j] = class_info(int'(rec.node_class), size, j);
        end
        covered += size;
      end
      checks++;
      if (covered != (1 << n_log2))
        fail($sformatf("A=%0d E=%0d: schedule covers %0d positions", a, e, covered));
      for (int p = 0; p < (1 << n_log2); p++) begin
        checks++;
        if (info_seen[p] == frozen[p][0]) begin
          fail($sformatf("A=%0d E=%0d: position %0d frozen %0d in the model", a, e, p, frozen[p]));
          break;
        end
      end
    end
  endtask

  // pairs in a new random order every PairCount builds, alternating at one engine as a search does
  function automatic int next_pair(input int i);
    if (PairCount == 2) return i % 2;
    if (pair_order.size() == 0) begin
      for (int p = 0; p < PairCount; p++) pair_order.push_back(p);
      pair_order.shuffle();
    end
    return pair_order.pop_front();
  endfunction

  function automatic void draw_code(output int a, output int e);
    int k;
    a = $urandom_range(CrcAMax, 1);
    k = a + DciCrcW;
    case ($urandom_range(
        4
    ))
      0: e = $urandom_range(k + 64, k);
      1: e = $urandom_range(600, k);
      2: e = $urandom_range(1200, k);
      3: e = $urandom_range(EMax, k);
      default: e = $urandom_range(2 * k, k);
    endcase
    if (e > EMax) e = EMax;
    if (e < k) e = k;
  endfunction

  // hypotheses of a search spread over the pairs, where a pair that holds the code already keeps
  // its schedule and table; each build is checked in full against the model
  task automatic test_search_builds(output int reused, output int reuse_cycles_max,
                                    output int fresh);
    int held_a[PairCount];
    int held_e[PairCount];
    // runs of three hypotheses per pair of one code, as a search of one aggregation level gives.
    // a build below N = 512 takes codes of its largest N, as the others would be skipped
    int codes_a[4] = '{40, 40, 40, 57};
    int codes_e[4] = '{432, 864, 1728, 432};
    int small_a = DciNMax / 2 - DciCrcW;
    int run_length = 3 * PairCount;
    int build_cycles;
    reused = 0;
    fresh = 0;
    reuse_cycles_max = 0;
    held_a = '{default: -1};
    held_e = '{default: -1};
    pair_order.delete();
    if (DciNMax < 512) begin
      codes_a = '{small_a, small_a, small_a, small_a + 4};
      codes_e = '{DciNMax, DciNMax - 8, DciNMax + DciNMax / 8, DciNMax};
    end
    for (int i = 0; i < 4 * run_length; i++) begin
      int pair = next_pair(i);
      int a = codes_a[i/run_length];
      int e = codes_e[i/run_length];
      bit same = (held_a[pair] == a) && (held_e[pair] == e);
      int skipped_before = builds_skipped;
      run_build(pair, a, e, build_cycles);
      if (builds_skipped != skipped_before) continue;
      held_a[pair] = a;
      held_e[pair] = e;
      if (same) begin
        reused++;
        if (build_cycles > reuse_cycles_max) reuse_cycles_max = build_cycles;
        checks++;
        if (build_cycles > ReuseCycles) begin
          fail($sformatf("A=%0d E=%0d: build of the held code took %0d cycles", a, e, build_cycles
               ));
        end
      end else begin
        fresh++;
      end
    end
  endtask

  task automatic test_builds(input int count);
    int build_cycles;
    for (int i = 0; i < count; i++) begin
      int a;
      int e;
      draw_code(a, e);
      // benchmark code, the longest schedules of each class set, the shortest code, then the
      // aggregation-level sizes of a search
      if (i < 4) begin
        a = DirectedA[i];
        e = DirectedE[i];
      end else if (i < 9) begin
        e = 108 << (i - 4);
        if (a + DciCrcW > e) a = e - DciCrcW;
      end else if (i < 12 && DciNMax < 512) begin
        // random codes seldom fall in every mode at a small N
        a = BuildModeA[i-9];
        e = BuildModeE[i-9];
      end
      run_build(next_pair(i), a, e, build_cycles);
      if (i == 0) bench_cycles = build_cycles;
      if (i == 1) longest_cycles = build_cycles;
      if (build_cycles > build_cycles_max) build_cycles_max = build_cycles;
      checks++;
      if (build_cycles > FrontEndCycles) begin
        fail($sformatf("A=%0d E=%0d: build took %0d cycles", a, e, build_cycles));
      end
    end
  endtask

  // encoder mask requests from the vector file, with backpressure
  task automatic test_enc(input int rounds);
    int sent_index[$];
    longint sent_cycle[$];
    int received = 0;
    int total = rounds * enc_cases.size();
    fork
      for (int r = 0; r < rounds; r++) begin
        foreach (enc_cases[i]) begin
          gal_enc_cons_req_t req;
          req.n_log2 = LogNW'(enc_cases[i].n_log2);
          req.k = UciAW'(enc_cases[i].k);
          req.e = EW'(enc_cases[i].e);
          req.mode = gal_rm_mode_e'(enc_cases[i].mode);
          req.pc_count = 2'(enc_cases[i].pc_count);
          req.pc_wm = enc_cases[i].pc_wm[0];
          enc_req_valid <= 1'b1;
          enc_req <= req;
          do @(posedge clk); while (!enc_req_ready);
          sent_index.push_back(i);
          sent_cycle.push_back(cycle);
          if ($urandom_range(1) == 0) begin
            enc_req_valid <= 1'b0;
            enc_req <= gal_enc_cons_req_t'($urandom());
            repeat ($urandom_range(8, 1)) @(posedge clk);
          end
        end
        enc_req_valid <= 1'b0;
      end
      while (received < total) begin
        int i;
        int beat;
        bit last;
        beat = 0;
        last = 1'b0;
        while (!last) begin
          mask_ready <= ($urandom_range(3) != 0);
          @(posedge clk);
          if (mask_valid && mask_ready) begin
            if (beat == 0) begin
              if (sent_index.size() == 0) begin
                fail("mask beat before any encoder request");
                break;
              end
              i = sent_index[0];
            end
            checks++;
            if (mask.frozen != enc_cases[i].frozen[beat] || mask.pc != enc_cases[i].pc[beat]
                || mask.last != (beat == enc_cases[i].beats - 1)) begin
              fail($sformatf(
                   {
                     "enc n=%0d K=%0d E=%0d mode %0d pc %0d/%0d beat %0d: ",
                     "frozen %h pc %h last %0d, expected %h %h"
                   },
                   enc_cases[i].n_log2,
                   enc_cases[i].k,
                   enc_cases[i].e,
                   enc_cases[i].mode,
                   enc_cases[i].pc_count,
                   enc_cases[i].pc_wm,
                   beat,
                   mask.frozen,
                   mask.pc,
                   mask.last,
                   enc_cases[i].frozen[beat],
                   enc_cases[i].pc[beat]
                   ));
            end
            last = mask.last || beat == enc_cases[i].beats - 1;
            beat++;
          end
        end
        void'(sent_index.pop_front());
        begin
          int latency = int'(cycle - sent_cycle.pop_front());
          if (latency > enc_cycles_max) enc_cycles_max = latency;
        end
        received++;
      end
    join
    mask_ready <= 1'b0;
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    rd_en <= '0;
    build_open = 1'b0;
    reads_stop = 1'b1;
    reads_epoch++;
    code_req_valid <= 1'b0;
    build_valid <= 1'b0;
    enc_req_valid <= 1'b0;
    built_ready <= 1'b0;
    code_rsp_ready <= 1'b0;
    mask_ready <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    sched_valid = '{default: 1'b0};
    pair_order.delete();
    @(posedge clk);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cases=%s", cases_dir));
    void'($urandom(seed));
    $display("cons seed %0d class enable %03h", seed, ClassEnable);
    build_mode_seen = '{default: 0};
    size_builds = '{default: '{default: 0}};
    size_cycles_max = '{default: '{default: 0}};
    pair_builds = '{default: 0};
    sched_valid = '{default: 1'b0};
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    load_cases();

    test_params(3000, 1'b1);
    $display("TEST cons_params %s", (errors == 0) ? "PASS" : "FAIL");

    begin
      int errors_before;
      errors_before = errors;
      quiet_builds  = 1'b1;
      test_builds(400);

      // every N and mode one at a time, then back to back: benchmark codes, the same N and mode
      // codes, and every code of the largest N
      begin
        int code_a[$];
        int code_e[$];
        int build_cycles;
        size_codes(code_a, code_e);
        foreach (code_a[i]) run_build(next_pair(i), code_a[i], code_e[i], build_cycles);
        test_stream(code_a, code_e, 1'b1);
        code_a.delete();
        code_e.delete();
        for (int i = 0; i < 12; i++) begin
          code_a.push_back((DciNMax < 512) ? DciNMax / 2 - DciCrcW : 40);
          code_e.push_back((DciNMax < 512) ? BuildModeE[i%3] : DirectedE[0] << (i % 3));
        end
        test_stream(code_a, code_e, 1'b1);
        $display("cons build back to back, benchmark and per-size codes: takes %0d to %0d %s",
                 take_interval_min, take_interval_max, "cycles apart");
        code_a.delete();
        code_e.delete();
        // the codes do not depend on the seed, so the first seed alone builds them
        if (seed == 1) begin
          take_interval_min = -1;
          take_interval_max = -1;
          full_size_codes(code_a, code_e);
          test_stream(code_a, code_e, 1'b0);
          $display("cons build back to back, %0d codes of N=%0d: %s %0d to %0d, longest build %0d",
                   code_a.size(), DciNMax, "takes cycles apart", take_interval_min,
                   take_interval_max, stream_cycles_max);
        end else begin
          $display("cons build back to back, every code of N=%0d: run at seed 1 only", DciNMax);
        end
      end
      quiet_builds = 1'b0;
      for (int n = int'(DecLogNMin); n <= int'(DciLogNMax); n++) begin
        for (int m = 0; m < 3; m++) begin
          if (size_builds[n][m] == 0) continue;
          $display("cons build cycles N=%0d mode %0d: %0d builds, longest %0d", 1 << n, m,
                   size_builds[n][m], size_cycles_max[n][m]);
        end
      end
      for (int m = 0; m < 3; m++) begin
        checks++;
        if (build_mode_seen[m] == 0) fail($sformatf("no build in mode %0d", m));
      end
      $display("cons builds per mode %0d %0d %0d, other-pair reads %0d", build_mode_seen[0],
               build_mode_seen[1], build_mode_seen[2], other_reads);
      $display("cons build cycles: benchmark N=512 K=64 E=432 %0d, A=130 E=351 %0d, worst %0d",
               bench_cycles, longest_cycles, build_cycles_max);
      begin
        int reused;
        int reuse_cycles_max;
        int fresh;
        test_search_builds(reused, reuse_cycles_max, fresh);
        checks++;
        if (reused == 0) fail("no build kept the held schedule");
        $display("cons build of a held code in a search: %0d kept, at most %0d cycles, %0d built",
                 reused, reuse_cycles_max, fresh);
        // after a reset no buffer holds a code
        do_reset();
        test_search_builds(reused, reuse_cycles_max, fresh);
      end
      $display("TEST cons_build %s", (errors == errors_before) ? "PASS" : "FAIL");
    end

    // encoder service latency on an idle unit without backpressure, largest code first
    begin
      int latency = -1;
      foreach (enc_cases[i]) begin
        if (latency < 0 && enc_cases[i].n_log2 == EncLogNMax) begin
          longint start_cycle;
          enc_req_valid <= 1'b1;
          enc_req <= '{
              n_log2: LogNW'(enc_cases[i].n_log2),
              k: UciAW'(enc_cases[i].k),
              e: EW'(enc_cases[i].e),
              mode: gal_rm_mode_e'(enc_cases[i].mode),
              pc_count: 2'(enc_cases[i].pc_count),
              pc_wm: enc_cases[i].pc_wm[0]
          };
          mask_ready <= 1'b1;
          do @(posedge clk); while (!enc_req_ready);
          start_cycle = cycle;
          enc_req_valid <= 1'b0;
          do @(posedge clk); while (!(mask_valid && mask.last));
          latency = int'(cycle - start_cycle);
          mask_ready <= 1'b0;
          $display("cons encoder request N=%0d K=%0d E=%0d to last mask beat: %0d cycles", EncNMax,
                   enc_cases[i].k, enc_cases[i].e, latency);
        end
      end
      checks++;
      if (latency < 0) fail($sformatf("no N=%0d encoder case", EncNMax));
    end

    begin
      int errors_before;
      errors_before = errors;
      test_enc(1);
      $display("cons encoder requests %0d, longest request to last beat %0d cycles",
               enc_cases.size(), enc_cycles_max);
      $display("TEST cons_enc %s", (errors == errors_before) ? "PASS" : "FAIL");
    end

    // encoder requests while builds run, then a reset in mid-build
    begin
      int errors_before;
      errors_before  = errors;
      enc_cycles_max = 0;
      fork
        test_enc(1);
        test_builds(60);
      join
      // back-to-back builds beside encoder requests, which keep their priority
      fork
        test_enc(1);
        begin
          int code_a[$];
          int code_e[$];
          for (int i = 0; i < 60; i++) begin
            int a;
            int e;
            draw_code(a, e);
            code_a.push_back(a);
            code_e.push_back(e);
          end
          test_stream(code_a, code_e, 1'b1);
        end
      join
      $display("cons encoder beside builds: longest request to last beat %0d cycles, %0d %s",
               enc_cycles_max, enc_during_builds, "requests taken while a build was open");
      checks++;
      if (enc_during_builds == 0) fail("no encoder request was taken while a build was open");
      fork
        begin
          int build_cycles;
          run_build(PairCount - 1, 40, 432, build_cycles);
        end
        begin
          repeat ($urandom_range(60, 5)) @(posedge clk);
        end
      join_any
      disable fork;
      do_reset();
      test_builds(20);
      test_params(100, 1'b0);
      $display("TEST cons_mixed %s", (errors == errors_before) ? "PASS" : "FAIL");
    end

    $display("cons skipped %0d encoder cases above N = %0d", enc_skipped, EncNMax);
    $display("cons skipped %0d code checks and %0d builds above N = %0d", params_skipped,
             builds_skipped, DciNMax);
    for (int p = 0; p < PairCount; p++) begin
      checks++;
      if (pair_builds[p] == 0) fail($sformatf("no build into pair %0d", p));
    end
    begin
      string counts = "";
      foreach (pair_builds[p]) counts = {counts, $sformatf(" %0d", pair_builds[p])};
      $display("cons builds per pair%s", counts);
    end
    if (EngineCount > 1) begin
      $display("cons cycles with both engines reading %0d", both_read_cycles);
      checks++;
      if (both_read_cycles == 0) fail("the two engines never read in the same cycle");
    end
    $display("cons %0d checks, %0d errors", checks, errors);
    $display("TEST cons %s", (errors == 0 && checks > 0) ? "PASS" : "FAIL");
    $finish;
  end

endmodule
