module gal_enc_tb;
  import gal_pkg::*;

  localparam int unsigned PayloadBits = 2048;
  localparam int unsigned OutputBits = 129 * AxiDataW;
  localparam int unsigned MaskBits = EncNMax;
  localparam longint PayloadBase = 64'h0010_0000;
  localparam longint PayloadSlot = 64'h100;
  localparam longint OutputBase = 64'h0100_0000;
  localparam longint OutputSlot = 64'h1000;
  localparam int unsigned LatencyLimit = 600;
  localparam int unsigned RateMin = 32;
  localparam int unsigned ConsModelLatency = 80;
  localparam longint WatchdogCycles = 400_000;
  localparam logic [7:0] Unwritten = 8'hA5;
  localparam int AbortBeatsMax = 8;

  typedef struct {
    string name;
    int a;
    int e_uci;
    int segs;
    logic [PayloadBits-1:0] pay;
    int n_log2;
    int k;
    int e;
    int mode;
    int pc_count;
    int pc_wm;
    logic [OutputBits-1:0] out;
  } case_t;

  typedef enum int {
    ABORT_NONE,
    ABORT_AT_ACCEPT,
    ABORT_AT_READ,
    ABORT_AT_MASK,
    ABORT_AT_WRITE,
    ABORT_AT_TAIL,
    ABORT_AT_FLUSH,
    ABORT_AT_PAD
  } abort_point_e;

  typedef struct {
    int id;
    int case_index;
    int ring;
    longint src;
    longint dst;
    gal_status_e status_expected;
    bit check_data;
    bit expect_no_write;
    abort_point_e abort_at;
  } job_t;

  typedef struct {
    longint addr;
    int beats;
  } dma_req_t;

  typedef struct {
    int n_log2;
    string key;
  } cons_req_t;

  typedef struct {
    longint due;
    logic   err;
  } rsp_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic host_enc_job_valid;
  logic job_valid_q = 1'b0;
  logic enc_host_job_ready;
  gal_job_t host_enc_job = '0;
  logic enc_host_done_valid;
  logic host_enc_done_ready = 1'b0;
  gal_job_done_t enc_host_done;
  logic [RingCount-1:0] host_enc_abort = '0;
  logic [RingCount-1:0] pad_abort = '0;
  logic enc_dma_rd_req_valid;
  logic dma_enc_rd_req_ready = 1'b0;
  gal_dma_req_t enc_dma_rd_req;
  logic dma_enc_rd_beat_valid = 1'b0;
  logic enc_dma_rd_beat_ready;
  gal_dma_rd_beat_t dma_enc_rd_beat = '0;
  logic enc_dma_wr_req_valid;
  logic dma_enc_wr_req_ready = 1'b0;
  gal_dma_req_t enc_dma_wr_req;
  logic enc_dma_wr_beat_valid;
  logic dma_enc_wr_beat_ready = 1'b0;
  gal_dma_wr_beat_t enc_dma_wr_beat;
  logic dma_enc_wr_rsp_valid = 1'b0;
  logic enc_dma_wr_rsp_ready;
  logic dma_enc_wr_rsp_err = 1'b0;
  logic enc_cons_req_valid;
  logic cons_enc_req_ready;
  gal_enc_cons_req_t enc_cons_req;
  logic cons_enc_mask_valid;
  logic enc_cons_mask_ready;
  gal_enc_mask_beat_t cons_enc_mask;

  // knobs, in percent of cycles
  int job_pct = 100;
  int done_pct = 100;
  int rd_req_pct = 100;
  int rd_beat_pct = 100;
  int wr_req_pct = 100;
  int wr_beat_pct = 100;
  int rsp_delay_max = 0;
  int cons_req_pct = 100;
  int mask_pct = 100;
  int cons_latency_max = 0;
  bit cons_model_latency = 1'b0;
  bit rsp_hold = 1'b0;

  int seed = 1;
  int grid_pct = 70;
  int errors = 0;
  longint cycle = 0;
  string case_file = "build/enc/cases.txt";
  case_t cases[$];
  int cases_skipped = 0;
  int two_seg_cases = 0;
  logic [MaskBits-1:0] mask_frozen[string];
  logic [MaskBits-1:0] mask_pc[string];

  logic [7:0] mem[longint];
  bit rd_err_at[longint];
  bit wr_err_at[longint];
  int job_of_src[longint];
  int job_of_dst[longint];
  bit rd_seen[longint];
  bit wr_seen[longint];
  longint last_rd_cycle[int];
  longint last_wr_cycle[int];
  longint first_wr_cycle[int];
  job_t jobs[int];
  int submit_q[$];
  int open_q[$];
  int presented = -1;
  int tail_beats = 2;
  int rd_abort_calls[RingCount];
  int wr_abort_calls[RingCount];
  int rd_abort_taken[RingCount];
  int wr_abort_taken[RingCount];
  int flush_abort_calls[RingCount];
  int flush_abort_taken[RingCount];
  int mask_abort_calls[RingCount];
  int mask_abort_taken[RingCount];
  int pad_abort_calls[RingCount];
  int pad_abort_taken[RingCount];
  bit pad_abort_hit[int];
  bit wr_strobed[longint];
  int job_count = 0;
  int done_count = 0;
  int evt_peak = 0;

  dma_req_t rd_pending[$];
  int rd_index = 0;
  dma_req_t wr_pending[$];
  int wr_index = 0;
  rsp_t rsp_q[$];
  cons_req_t cons_pending[$];
  int mask_index = 0;
  int mask_wait = 0;

  always #1 clk = !clk;

  // the host's request drops with the reset
  assign host_enc_job_valid = job_valid_q && rst_n;

  gal_enc u_dut (
      .*,
      .host_enc_abort(host_enc_abort | pad_abort)
  );

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic string cons_key(int n_log2, int k, int e, int mode, int pc_count, int pc_wm);
    return $sformatf("%0d %0d %0d %0d %0d %0d", n_log2, k, e, mode, pc_count, pc_wm);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // case file from the python reference
  task automatic load_cases();
    int fd;
    string word;
    case_t item;
    int code;
    fd = $fopen(case_file, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s", case_file);
      $display("TEST enc FAIL");
      $finish;
    end
    forever begin
      code = $fscanf(fd, "%s", word);
      if (code != 1 || word == "end") break;
      if (word == "case") begin
        item = '{default: 0, name: ""};
        code = $fscanf(fd, "%s %d %d %d", item.name, item.a, item.e_uci, item.segs);
      end else if (word == "pay") begin
        code = $fscanf(fd, "%h", item.pay);
      end else if (word == "seg") begin
        logic [MaskBits-1:0] frozen;
        logic [MaskBits-1:0] pc;
        string key;
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %h %h",
            item.n_log2,
            item.k,
            item.e,
            item.mode,
            item.pc_count,
            item.pc_wm,
            frozen,
            pc
        );
        key = cons_key(item.n_log2, item.k, item.e, item.mode, item.pc_count, item.pc_wm);
        mask_frozen[key] = frozen;
        mask_pc[key] = pc;
      end else if (word == "out") begin
        code = $fscanf(fd, "%h", item.out);
        // a code above the build's N is left out and counted
        if (item.n_log2 > int'(EncLogNMax)) cases_skipped++;
        else cases.push_back(item);
      end else begin
        $display("ERROR unparsed word %s in %s", word, case_file);
        errors++;
        break;
      end
    end
    $fclose(fd);
    if (word != "end") begin
      $display("ERROR %s ends early", case_file);
      errors++;
    end
  endtask

  // job creation
  task automatic add_job(int case_index, int ring, gal_status_e status_expected,
                         abort_point_e abort_at, bit rd_err, bit wr_err);
    job_t job;
    int   id;
    id = job_count++;
    job.id = id;
    job.case_index = case_index;
    job.ring = ring;
    job.src = PayloadBase + PayloadSlot * id;
    job.dst = OutputBase + OutputSlot * id;
    job.status_expected = status_expected;
    job.check_data = (status_expected == STATUS_OK);
    job.expect_no_write = rd_err || (abort_at == ABORT_AT_ACCEPT) || (abort_at == ABORT_AT_READ);
    job.abort_at = abort_at;
    for (int i = 0; i < PayloadBits / 8; i++) begin
      mem[job.src+i] = cases[case_index].pay[8*i+:8];
    end
    for (int i = 0; i < OutputBits / 8 + 16; i++) begin
      mem[job.dst+i] = Unwritten;
    end
    if (rd_err) rd_err_at[job.src] = 1'b1;
    if (wr_err) wr_err_at[job.dst] = 1'b1;
    job_of_src[job.src] = id;
    job_of_dst[job.dst] = id;
    jobs[id] = job;
    submit_q.push_back(id);
  endtask

  function automatic gal_job_t job_word(int id);
    gal_job_t word;
    word = '0;
    word.desc.opcode = OP_ENCODE;
    word.desc.tag = 32'(id);
    word.desc.src_addr = 64'(jobs[id].src);
    word.desc.dst_addr = 64'(jobs[id].dst);
    word.desc.a_len = 16'(cases[jobs[id].case_index].a);
    word.desc.e_len = 16'(cases[jobs[id].case_index].e_uci);
    word.ring = RingIdxW'(jobs[id].ring);
    word.slot = SlotW'(id);
    return word;
  endfunction

  // host: job issue, abort levels and done checks
  always @(posedge clk) begin
    if (rst_n) begin
      bit job_valid;
      logic [RingCount-1:0] abort;
      job_valid = job_valid_q;
      abort = host_enc_abort;
      if (host_enc_job_valid && enc_host_job_ready) begin
        open_q.push_back(presented);
        job_valid = 1'b0;
      end
      if (!host_enc_job_valid || enc_host_job_ready) begin
        if (submit_q.size() != 0 && chance(job_pct)) begin
          presented = submit_q.pop_front();
          host_enc_job <= job_word(presented);
          job_valid = 1'b1;
          if (jobs[presented].abort_at == ABORT_AT_ACCEPT) begin
            abort[jobs[presented].ring] = 1'b1;
          end
        end
      end
      job_valid_q <= job_valid;

      host_enc_done_ready <= chance(done_pct);
      if (enc_host_done_valid && host_enc_done_ready) begin
        if (open_q.size() == 0) begin
          $display("ERROR done with no open job");
          errors++;
        end else begin
          check_done(open_q.pop_front(), enc_host_done);
        end
      end

      // the abort level stays until every job of the ring is back
      for (int r = 0; r < RingCount; r++) begin
        bit live;
        live = 1'b0;
        foreach (open_q[i]) if (jobs[open_q[i]].ring == r) live = 1'b1;
        if (job_valid && jobs[presented].ring == r) live = 1'b1;
        if (rd_abort_calls[r] != rd_abort_taken[r] || wr_abort_calls[r] != wr_abort_taken[r]
            || flush_abort_calls[r] != flush_abort_taken[r]
            || mask_abort_calls[r] != mask_abort_taken[r]
            || pad_abort_calls[r] != pad_abort_taken[r]) begin
          rd_abort_taken[r] = rd_abort_calls[r];
          wr_abort_taken[r] = wr_abort_calls[r];
          flush_abort_taken[r] = flush_abort_calls[r];
          mask_abort_taken[r] = mask_abort_calls[r];
          pad_abort_taken[r] = pad_abort_calls[r];
          abort[r] = 1'b1;
        end else if (!live) begin
          abort[r] = 1'b0;
        end
      end
      host_enc_abort <= abort;
    end else begin
      job_valid_q <= 1'b0;
      host_enc_done_ready <= 1'b0;
      host_enc_abort <= '0;
    end
  end

  // byte enables of a codeword beat
  function automatic logic [AxiStrbW-1:0] beat_strobes(int e_uci, int beat);
    int beats;
    int last_bytes;
    beats = (e_uci + 127) / 128;
    last_bytes = (e_uci + 7) / 8 - 16 * (beats - 1);
    if (beat != beats - 1) return '1;
    return AxiStrbW'((17'h1 << last_bytes) - 1);
  endfunction

  task automatic check_done(int id, gal_job_done_t done);
    job_t job;
    case_t item;
    int bytes;
    int beats;
    int wrong;
    job  = jobs[id];
    item = cases[job.case_index];
    done_count++;
    if (int'(done.ring) != job.ring || done.status != job.status_expected || done.hit_count != 0) begin
      $display("ERROR job %0d case %s: done ring %0d status %0d, expected ring %0d status %0d", id,
               item.name, done.ring, done.status, job.ring, job.status_expected);
      errors++;
    end
    if (job.expect_no_write && wr_seen.exists(job.dst)) begin
      $display("ERROR job %0d case %s: codeword written although it should not run", id, item.name);
      errors++;
    end
    if (job.abort_at == ABORT_AT_ACCEPT && rd_seen.exists(job.src)) begin
      $display("ERROR job %0d case %s: payload read for a job aborted at hand-off", id, item.name);
      errors++;
    end
    // an abort after the first beat leaves only the beats already queued to be written
    if (job.abort_at == ABORT_AT_WRITE) begin
      int written;
      written = 0;
      for (int b = 0; b < (item.e_uci + 127) / 128; b++) begin
        bit touched;
        touched = 1'b0;
        for (int i = 0; i < 16; i++) touched |= (mem[job.dst+16*b+i] !== Unwritten);
        written += int'(touched);
      end
      if (written > AbortBeatsMax) begin
        $display("ERROR job %0d case %s: %0d codeword beats written after an abort on the first",
                 id, item.name, written);
        errors++;
      end
    end
    // the beats queued before an abort in the pad state carry their byte enables and match the
    // model, the rest carry no enabled byte
    if (job.abort_at == ABORT_AT_PAD) begin
      bit ended;
      int whole;
      if (!pad_abort_hit.exists(id)) begin
        $display("ERROR job %0d case %s: the abort never met the output stage in its pad state",
                 id, item.name);
        errors++;
      end
      ended = 1'b0;
      whole = 0;
      wrong = 0;
      for (int b = 0; b < (item.e_uci + 127) / 128; b++) begin
        logic [AxiStrbW-1:0] strobes;
        strobes = '0;
        for (int i = 0; i < 16; i++) strobes[i] = wr_strobed.exists(job.dst + 16 * b + i);
        if (strobes == beat_strobes(item.e_uci, b) && !ended) begin
          whole++;
          for (int i = 128 * b; i < 128 * b + 8 * $countones(strobes); i++) begin
            if (mem[job.dst+i/8][i%8] !== ((i < item.e_uci) ? item.out[i] : 1'b0)) wrong++;
          end
        end else if (strobes == 0) begin
          ended = 1'b1;
        end else begin
          wrong++;
        end
      end
      if (wrong != 0) begin
        $display(
            "ERROR job %0d case %s: %0d wrong bits or partly enabled beats in the %0d beats written before an abort in the pad state",
            id, item.name, wrong, whole);
        errors++;
      end
    end
    if (!job.check_data) return;
    bytes = (item.e_uci + 7) / 8;
    beats = (item.e_uci + 127) / 128;
    wrong = 0;
    for (int i = 0; i < item.e_uci; i++) begin
      if (mem[job.dst+i/8][i%8] !== item.out[i]) begin
        if (wrong < 4) begin
          $display(
              "ERROR job %0d case %s (A %0d E %0d N %0d mode %0d): output bit %0d is %b, expected %b",
              id, item.name, item.a, item.e_uci, 1 << item.n_log2, item.mode, i,
              mem[job.dst+i/8][i%8], item.out[i]);
        end
        wrong++;
      end
    end
    for (int i = item.e_uci; i < 8 * bytes; i++) begin
      if (mem[job.dst+i/8][i%8] !== 1'b0) wrong++;
    end
    for (int i = bytes; i < 16 * beats + 16; i++) begin
      if (mem[job.dst+i] !== Unwritten) wrong++;
    end
    if (wrong != 0) begin
      $display("ERROR job %0d case %s: %0d wrong output bits or bytes", id, item.name, wrong);
      errors++;
    end
  endtask

  // white-box trigger: every group of the job is issued and its last beats are not yet queued
  always @(posedge clk) begin
    if (rst_n && u_dut.u_out.state_q.name() == "OUT_FLUSH"
        && u_dut.u_out.beats_pushed_q != u_dut.u_out.beats_total_q
        && job_of_dst.exists(
            longint'(u_dut.u_out.job_q.dst_addr)
        ) && jobs[job_of_dst[longint'(u_dut.u_out.job_q.dst_addr)]].abort_at == ABORT_AT_FLUSH &&
            !host_enc_abort[jobs[job_of_dst[longint'(u_dut.u_out.job_q.dst_addr)]].ring]) begin
      flush_abort_calls[jobs[job_of_dst[longint'(u_dut.u_out.job_q.dst_addr)]].ring]++;
    end
  end

  // White-box trigger: the output stage holds the job's pad bit. The abort is raised in the
  // same cycle, since the pad state can last a single cycle, and the host then keeps it.
  always @(negedge clk) begin
    pad_abort = '0;
    if (rst_n && u_dut.u_out.state_q.name() == "OUT_PAD" && job_of_dst.exists(
            longint'(u_dut.u_out.job_q.dst_addr)
        ) && jobs[job_of_dst[longint'(u_dut.u_out.job_q.dst_addr)]].abort_at == ABORT_AT_PAD) begin
      pad_abort[jobs[job_of_dst[longint'(u_dut.u_out.job_q.dst_addr)]].ring] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && pad_abort != '0) begin
      int id;
      id = job_of_dst[longint'(u_dut.u_out.job_q.dst_addr)];
      pad_abort_hit[id] = 1'b1;
      if (!host_enc_abort[jobs[id].ring]) pad_abort_calls[jobs[id].ring]++;
    end
  end

  // white-box monitor: events waiting between the front end and the output stage
  always @(posedge clk) begin
    if (rst_n && int'(u_dut.unused_evt_count) > evt_peak) evt_peak = int'(u_dut.unused_evt_count);
  end

  // white-box trigger: the first mask beat taken for the job in the front end
  always @(posedge clk) begin
    if (rst_n && cons_enc_mask_valid && enc_cons_mask_ready && job_of_dst.exists(
            longint'(u_dut.dst_addr_q)
        ) && jobs[job_of_dst[longint'(u_dut.dst_addr_q)]].abort_at == ABORT_AT_MASK &&
            !host_enc_abort[jobs[job_of_dst[longint'(u_dut.dst_addr_q)]].ring]) begin
      mask_abort_calls[jobs[job_of_dst[longint'(u_dut.dst_addr_q)]].ring]++;
    end
  end

  // write progress at which a job's abort is raised
  function automatic bit abort_due(longint addr, int index, int beats);
    if (!job_of_dst.exists(addr)) return 1'b0;
    if (jobs[job_of_dst[addr]].abort_at == ABORT_AT_WRITE) return index == 1;
    if (jobs[job_of_dst[addr]].abort_at == ABORT_AT_TAIL) return index == beats - tail_beats;
    return 1'b0;
  endfunction

  // payload reads
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pending.delete();
      rd_index = 0;
      dma_enc_rd_req_ready  <= 1'b0;
      dma_enc_rd_beat_valid <= 1'b0;
    end else begin
      if (enc_dma_rd_req_valid && dma_enc_rd_req_ready) begin
        longint addr;
        addr = longint'(enc_dma_rd_req.addr);
        rd_pending.push_back('{addr, int'(enc_dma_rd_req.beats)});
        rd_seen[addr] = 1'b1;
        if (job_of_src.exists(addr) && jobs[job_of_src[addr]].abort_at == ABORT_AT_READ) begin
          rd_abort_calls[jobs[job_of_src[addr]].ring]++;
        end
      end
      dma_enc_rd_req_ready <= chance(rd_req_pct);

      if (dma_enc_rd_beat_valid && enc_dma_rd_beat_ready) begin
        if (dma_enc_rd_beat.last && job_of_src.exists(rd_pending[0].addr)) begin
          last_rd_cycle[job_of_src[rd_pending[0].addr]] = cycle;
        end
        rd_index++;
        if (rd_index == rd_pending[0].beats) begin
          void'(rd_pending.pop_front());
          rd_index = 0;
        end
      end
      if (!dma_enc_rd_beat_valid || enc_dma_rd_beat_ready) begin
        if (rd_pending.size() != 0 && chance(rd_beat_pct)) begin
          gal_dma_rd_beat_t beat;
          longint base;
          base = rd_pending[0].addr + 16 * rd_index;
          for (int i = 0; i < 16; i++) begin
            beat.data[8*i+:8] = mem.exists(base + i) ? mem[base+i] : 8'($urandom);
          end
          beat.last = (rd_index == rd_pending[0].beats - 1);
          beat.err  = rd_err_at.exists(rd_pending[0].addr) && (rd_index == 0);
          dma_enc_rd_beat <= beat;
          dma_enc_rd_beat_valid <= 1'b1;
        end else begin
          dma_enc_rd_beat_valid <= 1'b0;
        end
      end
    end
  end

  // codeword writes
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_pending.delete();
      rsp_q.delete();
      wr_index = 0;
      dma_enc_wr_req_ready  <= 1'b0;
      dma_enc_wr_beat_ready <= 1'b0;
      dma_enc_wr_rsp_valid  <= 1'b0;
    end else begin
      if (enc_dma_wr_req_valid && dma_enc_wr_req_ready) begin
        longint addr;
        addr = longint'(enc_dma_wr_req.addr);
        wr_pending.push_back('{addr, int'(enc_dma_wr_req.beats)});
        wr_seen[addr] = 1'b1;
        if (!job_of_dst.exists(addr)) begin
          $display("ERROR write request to unknown address %h", addr);
          errors++;
        end
      end
      dma_enc_wr_req_ready <= chance(wr_req_pct);

      if (enc_dma_wr_beat_valid && dma_enc_wr_beat_ready) begin
        longint base;
        base = wr_pending[0].addr + 16 * wr_index;
        for (int i = 0; i < 16; i++) begin
          if (enc_dma_wr_beat.strb[i]) begin
            mem[base+i] = enc_dma_wr_beat.data[8*i+:8];
            wr_strobed[base+i] = 1'b1;
          end
        end
        if (wr_index == 0 && job_of_dst.exists(wr_pending[0].addr)) begin
          first_wr_cycle[job_of_dst[wr_pending[0].addr]] = cycle;
        end
        if (enc_dma_wr_beat.last != (wr_index == wr_pending[0].beats - 1)) begin
          $display("ERROR write beat %0d of %0d has last %b", wr_index, wr_pending[0].beats,
                   enc_dma_wr_beat.last);
          errors++;
        end

        // beats sent after an abort enable no byte, so only the others are checked
        if (job_of_dst.exists(wr_pending[0].addr) && enc_dma_wr_beat.strb != '0) begin
          int e_uci;
          logic [AxiStrbW-1:0] expected;
          e_uci = cases[jobs[job_of_dst[wr_pending[0].addr]].case_index].e_uci;
          expected = beat_strobes(e_uci, wr_index);
          if (enc_dma_wr_beat.strb != expected) begin
            $display("ERROR write beat %0d of %0d (E_UCI %0d) has strobes %h, expected %h",
                     wr_index, wr_pending[0].beats, e_uci, enc_dma_wr_beat.strb, expected);
            errors++;
          end
        end
        wr_index++;
        if (wr_index == wr_pending[0].beats) begin
          if (job_of_dst.exists(wr_pending[0].addr)) begin
            last_wr_cycle[job_of_dst[wr_pending[0].addr]] = cycle;
          end
          rsp_q.push_back('{cycle + longint'($urandom % (rsp_delay_max + 1)),
                          wr_err_at.exists(wr_pending[0].addr)});
          void'(wr_pending.pop_front());
          wr_index = 0;
        end
        if (wr_pending.size() != 0 && abort_due(
                wr_pending[0].addr, wr_index, wr_pending[0].beats
            )) begin
          wr_abort_calls[jobs[job_of_dst[wr_pending[0].addr]].ring]++;
        end
      end
      dma_enc_wr_beat_ready <= (wr_pending.size() != 0) && chance(wr_beat_pct);

      if (dma_enc_wr_rsp_valid && enc_dma_wr_rsp_ready) begin
        void'(rsp_q.pop_front());
        dma_enc_wr_rsp_valid <= 1'b0;
      end else if (!dma_enc_wr_rsp_valid && rsp_q.size() != 0 && rsp_q[0].due <= cycle
                   && !rsp_hold) begin
        dma_enc_wr_rsp_valid <= 1'b1;
        dma_enc_wr_rsp_err   <= rsp_q[0].err;
      end
    end
  end

  // construction service stand-in
`ifndef ENC_TB_REAL_CONS
  logic cons_req_ready_q = 1'b0;
  logic mask_valid_q = 1'b0;
  gal_enc_mask_beat_t mask_q = '0;

  assign cons_enc_req_ready = cons_req_ready_q;
  assign cons_enc_mask_valid = mask_valid_q;
  assign cons_enc_mask = mask_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      cons_pending.delete();
      mask_index = 0;
      cons_req_ready_q <= 1'b0;
      mask_valid_q <= 1'b0;
    end else begin
      if (enc_cons_req_valid && cons_enc_req_ready) begin
        string key;
        key = cons_key(
          int'(enc_cons_req.n_log2),
          int'(enc_cons_req.k),
          int'(enc_cons_req.e),
          int'(enc_cons_req.mode),
          int'(enc_cons_req.pc_count),
          int'(enc_cons_req.pc_wm)
        );
        if (!mask_frozen.exists(key)) begin
          $display("ERROR construction request %s matches no reference segment", key);
          errors++;
          key = "";
        end
        if (cons_pending.size() == 0) begin
          mask_wait = cons_model_latency ? ConsModelLatency : $urandom % (cons_latency_max + 1);
        end
        cons_pending.push_back('{int'(enc_cons_req.n_log2), key});
      end
      cons_req_ready_q <= chance(cons_req_pct);

      if (mask_valid_q && enc_cons_mask_ready) begin
        mask_index++;
        if (mask_q.last) begin
          void'(cons_pending.pop_front());
          mask_index = 0;
          mask_wait  = cons_model_latency ? ConsModelLatency : $urandom % (cons_latency_max + 1);
        end
      end
      if (cons_pending.size() != 0 && mask_index == 0 && mask_wait > 0) begin
        mask_wait--;
      end
      if (!mask_valid_q || enc_cons_mask_ready) begin
        if (cons_pending.size() != 0 && mask_wait == 0 && chance(mask_pct)) begin
          gal_enc_mask_beat_t beat;
          int beats;
          string key;
          key   = cons_pending[0].key;
          beats = (cons_pending[0].n_log2 > 6) ? (1 << (cons_pending[0].n_log2 - 6)) : 1;
          for (int i = 0; i < EncMaskBeat; i++) begin
            beat.frozen[i] = (key == "") ? 1'b1 : mask_frozen[key][EncMaskBeat*mask_index+i];
            beat.pc[i] = (key == "") ? 1'b0 : mask_pc[key][EncMaskBeat*mask_index+i];
            // only bits 0 to 31 carry an N=32 code
            if (cons_pending[0].n_log2 == 5 && i >= 32) begin
              beat.frozen[i] = 1'($urandom);
              beat.pc[i] = 1'($urandom);
            end
          end
          beat.last = (mask_index == beats - 1);
          mask_q <= beat;
          mask_valid_q <= 1'b1;
        end else begin
          mask_valid_q <= 1'b0;
        end
      end
    end
  end
`else
  gal_cons u_cons (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .srch_cons_code_req_valid (1'b0),
      .cons_srch_code_req_ready (),
      .srch_cons_code_req       ('0),
      .cons_srch_code_rsp_valid (),
      .srch_cons_code_rsp_ready (1'b1),
      .cons_srch_code_rsp       (),
      .srch_cons_build_valid    (1'b0),
      .cons_srch_build_ready    (),
      .srch_cons_build          ('0),
      .cons_srch_built_valid    (),
      .srch_cons_built_ready    (1'b1),
      .cons_srch_built          (),
      .tree_cons_sched_rd_en    ('0),
      .tree_cons_sched_rd_buffer('0),
      .tree_cons_sched_rd_addr  ('0),
      .cons_tree_sched_rd_data  (),
      .cons_eng_ctx             (),
      .cons_crc_pi              (),
      .enc_cons_req_valid       (enc_cons_req_valid),
      .cons_enc_req_ready       (cons_enc_req_ready),
      .enc_cons_req             (enc_cons_req),
      .cons_enc_mask_valid      (cons_enc_mask_valid),
      .enc_cons_mask_ready      (enc_cons_mask_ready),
      .cons_enc_mask            (cons_enc_mask)
  );

  // the request must still name a reference segment
  always @(posedge clk) begin
    if (rst_n && enc_cons_req_valid && cons_enc_req_ready) begin
      string key;
      key = cons_key(
        int'(enc_cons_req.n_log2),
        int'(enc_cons_req.k),
        int'(enc_cons_req.e),
        int'(enc_cons_req.mode),
        int'(enc_cons_req.pc_count),
        int'(enc_cons_req.pc_wm)
      );
      if (!mask_frozen.exists(key)) begin
        $display("ERROR construction request %s matches no reference segment", key);
        errors++;
      end
    end
  end
`endif

  task automatic wait_idle(string test);
    longint start;
    start = cycle;
    while (submit_q.size() != 0 || open_q.size() != 0 || host_enc_job_valid) begin
      @(posedge clk);
      if (cycle - start > WatchdogCycles) begin
        $display("ERROR %s: watchdog after %0d cycles, %0d jobs open, %0d waiting", test,
                 cycle - start, open_q.size(), submit_q.size());
        errors++;
        $display("TEST %s FAIL", test);
        $display("TEST enc FAIL");
        $finish;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic report(string test, int errors_at_start, int jobs_run);
    if (errors == errors_at_start && jobs_run > 0) begin
      $display("TEST %s PASS (%0d jobs)", test, jobs_run);
    end else begin
      $display("TEST %s FAIL (%0d errors, %0d jobs)", test, errors - errors_at_start, jobs_run);
    end
  endtask

  task automatic set_knobs(int pct, int latency, int delay);
    job_pct = pct;
    done_pct = pct;
    rd_req_pct = pct;
    rd_beat_pct = pct;
    wr_req_pct = pct;
    wr_beat_pct = pct;
    cons_req_pct = pct;
    mask_pct = pct;
    cons_latency_max = latency;
    rsp_delay_max = delay;
    cons_model_latency = 1'b0;
  endtask

  function automatic bit big_single(int index);
    return cases[index].segs == 1 && cases[index].n_log2 == int'(EncLogNMax);
  endfunction

  function automatic bit big_double(int index);
    return cases[index].segs == 2 && cases[index].n_log2 == int'(EncLogNMax);
  endfunction

  function automatic int write_beats(int index);
    return (cases[index].e_uci + int'(AxiDataW) - 1) / int'(AxiDataW);
  endfunction

  initial begin
    int errors_at_start;
    int count;
    int chosen[$];
    longint worst;
    int worst_id;
    int rate_id;
    int dropped;
    int phase_first;
    int write_aborts_out;

    if ($value$plusargs("seed=%d", seed)) begin
    end
    if ($value$plusargs("cases=%s", case_file)) begin
    end
    if ($value$plusargs("grid_pct=%d", grid_pct)) begin
    end
    void'($urandom(seed));
    #0.5 rst_n = 1'b0;
    load_cases();
    $display("enc: %0d cases from %s, seed %0d, skipped %0d cases above N = %0d", cases.size(),
             case_file, seed, cases_skipped, EncNMax);
    foreach (cases[i]) if (big_double(i)) two_seg_cases++;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // every case once, with random stalls on every stream
    errors_at_start = errors;
    phase_first = job_count;
    set_knobs(grid_pct, 20, 12);
    foreach (cases[i]) add_job(i, i % RingCount, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    wait_idle("enc_grid");
    report("enc_grid", errors_at_start, cases.size());

    // two N=1024 segments per job, back to back at full rate. Two segments take N = 512 at
    // least, so a build below that has none
    errors_at_start = errors;
    phase_first = job_count;
    set_knobs(100, 0, 0);
    count = 0;
    foreach (cases[i]) begin
      if (big_double(i)) begin
        add_job(i, 0, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
        count++;
      end
    end
    wait_idle("enc_two_seg");
    if (EncNMax < 512) begin
      $display("enc_two_seg: left out, no two-segment code fits N = %0d", EncNMax);
      $display("TEST enc_two_seg SKIP");
    end else begin
      if (count < 4) begin
        $display("ERROR enc_two_seg: only %0d two-segment N=%0d cases", count, EncNMax);
        errors++;
      end
      report("enc_two_seg", errors_at_start, count);
    end

    // slow codeword writes and late responses
    errors_at_start = errors;
    phase_first = job_count;
    set_knobs(100, 0, 0);
    wr_beat_pct = 20;
    wr_req_pct = 30;
    rsp_delay_max = 60;
    count = 0;
    foreach (cases[i]) begin
      if (i % 4 == 0) begin
        add_job(i, 1, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
        count++;
      end
    end
    wait_idle("enc_wr_backpressure");
    report("enc_wr_backpressure", errors_at_start, count);

    // aborts at each phase, each followed by a clean job on the same ring
    errors_at_start = errors;
    phase_first = job_count;
    set_knobs(100, 10, 4);
    chosen.delete();
    foreach (cases[i]) if (big_double(i)) chosen.push_back(i);
    foreach (cases[i]) if (big_single(i)) chosen.push_back(i);
    // An abort raised during the write needs a job of more beats than the abort point. Every
    // code of N = 128 or less has an E of at most 144, so a small build leaves these out.
    write_aborts_out = 0;
    if (write_beats(chosen[0]) > 2) begin
      add_job(chosen[0], 1, STATUS_ABORTED, ABORT_AT_WRITE, 1'b0, 1'b0);
      wait_idle("enc_abort");
    end else begin
      write_aborts_out++;
    end
    add_job(chosen[1], 1, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    wait_idle("enc_abort");
    add_job(chosen[2], 2, STATUS_ABORTED, ABORT_AT_READ, 1'b0, 1'b0);
    wait_idle("enc_abort");
    add_job(chosen[3], 3, STATUS_ABORTED, ABORT_AT_ACCEPT, 1'b0, 1'b0);
    wait_idle("enc_abort");
    add_job(chosen[0], 3, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    wait_idle("enc_abort");
    // one ring aborted while another ring's job is being written
    add_job(chosen[0], 0, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    add_job(chosen[1], 2, STATUS_ABORTED, ABORT_AT_READ, 1'b0, 1'b0);
    add_job(chosen[2], 0, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    wait_idle("enc_abort");
    // a two-segment job aborted while its first segment is written
    rd_beat_pct = 100;
    wr_beat_pct = 30;
    if (write_beats(chosen[0]) > 2) begin
      add_job(chosen[0], 2, STATUS_ABORTED, ABORT_AT_WRITE, 1'b0, 1'b0);
    end else begin
      write_aborts_out++;
    end
    add_job(chosen[1], 1, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    wait_idle("enc_abort");
    // aborts near the end of the write, when the last groups wait behind a full beat queue
    wr_beat_pct = 15;
    for (tail_beats = 2; tail_beats <= 8; tail_beats++) begin
      if (write_beats(chosen[2]) > tail_beats) begin
        add_job(chosen[2], 3, STATUS_ABORTED, ABORT_AT_TAIL, 1'b0, 1'b0);
        wait_idle("enc_abort");
      end else begin
        write_aborts_out++;
      end
    end
    if (write_aborts_out != 0) begin
      $display(
          "enc_abort: left out %0d of 9 write aborts, its jobs write %0d and %0d beats at N = %0d",
          write_aborts_out, write_beats(chosen[0]), write_beats(chosen[2]), EncNMax);
    end
    add_job(chosen[2], 3, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    wait_idle("enc_abort");
    foreach (chosen[i]) begin
      if (i < 6) add_job(chosen[i], 2, STATUS_ABORTED, ABORT_AT_FLUSH, 1'b0, 1'b0);
    end
    wait_idle("enc_abort");
    // aborts while the pad bit of a two-segment job with an odd E_UCI waits, with a free and a
    // slow write stream, each followed by a clean job on the same ring
    count = 0;
    foreach (cases[i]) begin
      if (cases[i].segs == 2 && cases[i].e_uci % 2 == 1 && count < 6) begin
        wr_beat_pct = (count % 2 == 0) ? 100 : 15;
        add_job(i, count % RingCount, STATUS_ABORTED, ABORT_AT_PAD, 1'b0, 1'b0);
        wait_idle("enc_abort");
        add_job(i, count % RingCount, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
        wait_idle("enc_abort");
        count++;
      end
    end
    if (count < 4 && EncNMax >= 512) begin
      $display("ERROR enc_abort: only %0d two-segment cases with an odd E_UCI", count);
      errors++;
    end
    // aborts while a segment is assembled, with the output side busy or idle
    set_knobs(100, 10, 4);
    add_job(chosen[0], 1, STATUS_ABORTED, ABORT_AT_MASK, 1'b0, 1'b0);
    wait_idle("enc_abort");
    add_job(chosen[0], 0, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    add_job(chosen[0], 1, STATUS_ABORTED, ABORT_AT_MASK, 1'b0, 1'b0);
    add_job(chosen[1], 2, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    wait_idle("enc_abort");
    report("enc_abort", errors_at_start, job_count - phase_first);

    // The segment-event queue filled to its four events: a job's write response is held while
    // a two-segment job and a failing job queue their events, and a second failing job adds
    // its own while the output stage builds the two-segment job's row table.
    errors_at_start = errors;
    phase_first = job_count;
    set_knobs(100, 0, 0);
    if (EncNMax < 512) begin
      $display("enc_evt_full: left out, no two-segment code fits N = %0d", EncNMax);
      $display("TEST enc_evt_full SKIP");
    end else begin
      int long_case;
      int short_case;
      longint start;
      long_case  = -1;
      short_case = -1;
      foreach (cases[i]) begin
        if (big_double(i) && (long_case < 0 || cases[i].e_uci > cases[long_case].e_uci))
          long_case = i;
        if (cases[i].segs == 1 && (short_case < 0 || cases[i].a < cases[short_case].a))
          short_case = i;
      end
      evt_peak = 0;
      rsp_hold = 1'b1;
      add_job(chosen[1], 0, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
      add_job(long_case, 1, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
      add_job(short_case, 2, STATUS_BUS_ERR, ABORT_NONE, 1'b1, 1'b0);
      add_job(short_case, 3, STATUS_BUS_ERR, ABORT_NONE, 1'b1, 1'b0);
      start = cycle;
      while (u_dut.unused_evt_count != 3'd3 && cycle - start < 20_000) @(posedge clk);
      repeat (20) @(posedge clk);
      rsp_hold = 1'b0;
      wait_idle("enc_evt_full");
      $display("enc event queue: %0d of 4 events waiting at most", evt_peak);
      // gal_cons answers the last job's mask request too late for its event to meet the others
`ifndef ENC_TB_REAL_CONS
      if (evt_peak != 4) begin
        $display("ERROR enc_evt_full: the segment-event queue held at most %0d events, not 4",
                 evt_peak);
        errors++;
      end
`endif
      report("enc_evt_full", errors_at_start, job_count - phase_first);
    end

    // payload read error, then a clean job
    errors_at_start = errors;
    phase_first = job_count;
    set_knobs(90, 5, 3);
    add_job(chosen[1], 0, STATUS_BUS_ERR, ABORT_NONE, 1'b1, 1'b0);
    add_job(chosen[0], 0, STATUS_BUS_ERR, ABORT_NONE, 1'b1, 1'b0);
    add_job(chosen[2], 0, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    wait_idle("enc_read_err");
    report("enc_read_err", errors_at_start, job_count - phase_first);

    // codeword write error, then a clean job
    errors_at_start = errors;
    phase_first = job_count;
    add_job(chosen[1], 2, STATUS_BUS_ERR, ABORT_NONE, 1'b0, 1'b1);
    add_job(chosen[2], 2, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    wait_idle("enc_write_err");
    report("enc_write_err", errors_at_start, job_count - phase_first);

    // last payload beat to last coded bit written, one N=1024 block, no stalls anywhere
    errors_at_start = errors;
    phase_first = job_count;
    set_knobs(100, 0, 0);
    cons_model_latency = 1'b1;
    worst = -1;
    worst_id = -1;
    rate_id = -1;
    count = 0;
    foreach (cases[i]) begin
      if (big_single(i)) begin
        int id;
        id = job_count;
        add_job(i, 0, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
        wait_idle("enc_latency");
        if (!last_rd_cycle.exists(id) || !last_wr_cycle.exists(id)) begin
          $display("ERROR enc_latency: job %0d has no payload or codeword timestamps", id);
          errors++;
        end else if (last_wr_cycle[id] - last_rd_cycle[id] > worst) begin
          worst = last_wr_cycle[id] - last_rd_cycle[id];
          worst_id = id;
        end
        if (rate_id < 0 || cases[i].e_uci > cases[jobs[rate_id].case_index].e_uci) begin
          rate_id = id;
        end
        count++;
      end
    end
`ifdef ENC_TB_REAL_CONS
    $display(
        "enc latency: %0d cycles worst over %0d single N=%0d jobs (job %0d, E %0d), limit %0d, with gal_cons",
        worst, count, EncNMax, worst_id, cases[jobs[worst_id].case_index].e_uci, LatencyLimit);
`else
    $display(
        "enc latency: %0d cycles worst over %0d single N=%0d jobs (job %0d, E %0d), limit %0d, construction stand-in %0d cycles",
        worst, count, EncNMax, worst_id, cases[jobs[worst_id].case_index].e_uci, LatencyLimit,
        ConsModelLatency);
`endif
    if (worst < 0 || worst > LatencyLimit) begin
      $display("ERROR enc_latency: %0d cycles is over the limit of %0d", worst, LatencyLimit);
      errors++;
    end
    report("enc_latency", errors_at_start, count);

    // coded bits into the write stream between the first and the last beat of the longest job
    errors_at_start = errors;
    if (rate_id >= 0 && write_beats(jobs[rate_id].case_index) < 3) begin
      $display("enc_rate: left out, the longest job at N = %0d writes %0d beats", EncNMax,
               write_beats(jobs[rate_id].case_index));
      $display("TEST enc_rate SKIP");
    end else begin
      if (rate_id < 0 || !first_wr_cycle.exists(
              rate_id
          ) || !last_wr_cycle.exists(
              rate_id
          ) || last_wr_cycle[rate_id] <= first_wr_cycle[rate_id]) begin
        $display("ERROR enc_rate: no codeword write to time");
        errors++;
      end else begin
        int bits;
        longint span;
        bits = cases[jobs[rate_id].case_index].e_uci - int'(AxiDataW);
        span = last_wr_cycle[rate_id] - first_wr_cycle[rate_id];
        $display(
            "enc rate: E %0d, %0d bits in %0d cycles after the first beat, %0.2f bits per cycle",
            cases[jobs[rate_id].case_index].e_uci, bits, span, real'(bits) / real'(span));
        if (longint'(bits) < longint'(RateMin) * span) begin
          $display("ERROR enc_rate: below %0d bits per cycle", RateMin);
          errors++;
        end
      end
      report("enc_rate", errors_at_start, 1);
    end

    // reset in mid-traffic, then a job offered in the first cycle after the reset ends
    errors_at_start = errors;
    phase_first = job_count;
    set_knobs(100, 0, 0);
    count   = job_count;
    dropped = done_count;
    add_job(chosen[0], 0, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    add_job(chosen[1], 1, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    add_job(chosen[2], 2, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    while (!wr_seen.exists(jobs[count+1].dst)) @(posedge clk);
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    submit_q.delete();
    open_q.delete();
    dropped = job_count - count - (done_count - dropped);
    add_job(chosen[1], 3, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    rst_n <= 1'b1;
    wait_idle("enc_reset");
    add_job(chosen[0], 1, STATUS_OK, ABORT_NONE, 1'b0, 1'b0);
    wait_idle("enc_reset");
    report("enc_reset", errors_at_start, job_count - phase_first);

    $display("enc: %0d jobs done, %0d dropped by reset, %0d errors", done_count, dropped, errors);
    if (errors == 0 && done_count + dropped == job_count) begin
      $display("TEST enc PASS");
    end else begin
      $display("TEST enc FAIL");
    end
    $finish;
  end

endmodule
