  int unsigned checks;

  function automatic void expect_equal(string what, logic [255:0] seen, logic [255:0] expected);
    checks++;
    if (seen != expected) begin
      fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
    end
  endfunction

  function automatic void expect_true(string what, bit condition);
    checks++;
    if (!condition) begin
      fail(what);
    end
  endfunction

  // register port driver
  int unsigned lite_jitter = 3;
  int unsigned lite_ready_pct = 70;
  bit lite_busy;
  logic lite_aw_fire;
  logic lite_w_fire;
  logic lite_b_fire;
  logic lite_ar_fire;
  logic lite_r_fire;
  logic [1:0] lite_bresp_q;
  logic [1:0] lite_rresp_q;
  logic [31:0] lite_rdata_q;
  logic lite_b_wait_q;
  logic lite_r_wait_q;
  logic [1:0] lite_b_hold_q;
  logic [33:0] lite_r_hold_q;

  // quiet ports are checked from the second clock edge on, because a flop whose reset is already
  // low at time zero gets no falling edge and takes its reset value only at the first clock edge
  logic lite_quiet_armed_q = 1'b0;

  always @(posedge clk) lite_quiet_armed_q <= 1'b1;

  always @(posedge clk) begin
    lite_aw_fire <= s_axil_awvalid && s_axil_awready;
    lite_w_fire  <= s_axil_wvalid && s_axil_wready;
    lite_b_fire  <= s_axil_bvalid && s_axil_bready;
    lite_ar_fire <= s_axil_arvalid && s_axil_arready;
    lite_r_fire  <= s_axil_rvalid && s_axil_rready;
    lite_bresp_q <= s_axil_bresp;
    lite_rresp_q <= s_axil_rresp;
    lite_rdata_q <= s_axil_rdata;

    // responses held until taken
    if (rst_n && lite_b_wait_q && (!s_axil_bvalid || s_axil_bresp != lite_b_hold_q)) begin
      fail("axi-lite b response changed before bready");
    end
    if (rst_n && lite_r_wait_q && (!s_axil_rvalid || {s_axil_rresp, s_axil_rdata} != lite_r_hold_q)) begin
      fail("axi-lite r response changed before rready");
    end
    lite_b_wait_q <= rst_n && s_axil_bvalid && !s_axil_bready;
    lite_r_wait_q <= rst_n && s_axil_rvalid && !s_axil_rready;
    lite_b_hold_q <= s_axil_bresp;
    lite_r_hold_q <= {s_axil_rresp, s_axil_rdata};
    if (lite_quiet_armed_q && !rst_n && (s_axil_awready || s_axil_wready || s_axil_arready ||
                                         s_axil_bvalid || s_axil_rvalid)) begin
      fail("axi-lite ready or valid asserted in reset");
    end
  end

  function automatic void lite_idle();
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 1'b0;
    lite_busy = 1'b0;
  endfunction

  task automatic lite_acquire();
    @(negedge clk);
    while (lite_busy) begin
      @(negedge clk);
    end
    lite_busy = 1'b1;
  endtask

  // starts at a falling edge with the port owned
  task automatic lite_write_raw(input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, input int unsigned jitter,
                                output logic [1:0] resp);
    int unsigned aw_delay = urange(0, jitter);
    int unsigned w_delay = urange(0, jitter);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    while (!(aw_done && w_done)) begin
      if (s_axil_awvalid && lite_aw_fire) begin
        s_axil_awvalid = 1'b0;
        aw_done = 1'b1;
      end else if (!aw_done && !s_axil_awvalid) begin
        if (aw_delay == 0) begin
          s_axil_awvalid = 1'b1;
          s_axil_awaddr = addr;
          s_axil_awprot = 3'($urandom);
        end else begin
          aw_delay--;
        end
      end
      if (s_axil_wvalid && lite_w_fire) begin
        s_axil_wvalid = 1'b0;
        w_done = 1'b1;
      end else if (!w_done && !s_axil_wvalid) begin
        if (w_delay == 0) begin
          s_axil_wvalid = 1'b1;
          s_axil_wdata = data;
          s_axil_wstrb = strb;
        end else begin
          w_delay--;
        end
      end
      if (!(aw_done && w_done)) begin
        @(negedge clk);
      end
    end
    forever begin
      s_axil_bready = (jitter == 0) || chance(lite_ready_pct);
      @(negedge clk);
      if (lite_b_fire) begin
        resp = lite_bresp_q;
        break;
      end
    end
    s_axil_bready = 1'b0;
  endtask

  task automatic lite_read_raw(input logic [11:0] addr, input int unsigned jitter,
                               output logic [31:0] data, output logic [1:0] resp);
    int unsigned ar_delay = urange(0, jitter);
    while (ar_delay != 0) begin
      ar_delay--;
      @(negedge clk);
    end
    s_axil_arvalid = 1'b1;
    s_axil_araddr = addr;
    s_axil_arprot = 3'($urandom);
    do begin
      @(negedge clk);
    end while (!lite_ar_fire);
    s_axil_arvalid = 1'b0;
    forever begin
      s_axil_rready = (jitter == 0) || chance(lite_ready_pct);
      @(negedge clk);
      if (lite_r_fire) begin
        data = lite_rdata_q;
        resp = lite_rresp_q;
        break;
      end
    end
    s_axil_rready = 1'b0;
  endtask

  task automatic lite_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    lite_acquire();
    lite_write_raw(addr, data, strb, lite_jitter, resp);
    lite_busy = 1'b0;
  endtask

  task automatic lite_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    lite_acquire();
    lite_read_raw(addr, lite_jitter, data, resp);
    lite_busy = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    lite_write(addr, data, 4'hF, resp);
    if (resp != AXI_RESP_OKAY) begin
      fail($sformatf("register write 0x%03h answered %0d", addr, resp));
    end
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    lite_read(addr, data, resp);
    if (resp != AXI_RESP_OKAY) begin
      fail($sformatf("register read 0x%03h answered %0d", addr, resp));
    end
  endtask

  function automatic logic [11:0] ring_reg(int ring, logic [11:0] offset);
    return offset + 12'(ring * RingStride);
  endfunction

  // clocks
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_dut(int unsigned hold);
    @(negedge clk);
    rst_n = 1'b0;
    lite_idle();
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // host model
  typedef struct {
    int ring;
    int slot;
    logic [31:0] tag;
    logic [7:0] opcode;
    int unsigned status;
    int unsigned alt_status;
    int unsigned hits;
    int kind;
    int case_index;
    addr_t src_lo;
    addr_t data_lo;
    int unsigned data_bytes;
    longint unsigned submit_cycle;
  } job_t;

  localparam int JobPlain = 0;
  localparam int JobDecode = 1;
  localparam int JobEncode = 2;
  localparam int JobSearch = 3;

  job_t job_table[int];
  gal_cpl_t cpl_seen[$];
  longint unsigned cpl_seen_cycle[$];
  addr_t ring_base[RingCount];
  int ring_log2[RingCount];
  int ring_tail[RingCount];
  addr_t cpl_base;
  int cpl_log2;
  int cpl_head;
  bit cpl_phase;
  logic [31:0] tag_next;
  int unsigned jobs_submitted;
  int unsigned jobs_completed;
  bit service_on;
  bit service_irq;
  bit service_busy;
  bit service_ack = 1'b1;
  int unsigned service_poll = 50;
  bit fatal_seen;
  int unsigned irq_services;

  bit verbose;

  function automatic int job_key(int ring, int slot);
    return ring * 65536 + slot;
  endfunction

  function automatic void host_model_clear();
    job_table.delete();
    cpl_seen.delete();
    cpl_seen_cycle.delete();
    jobs_submitted = 0;
    jobs_completed = 0;
    fatal_seen = 1'b0;
    for (int r = 0; r < RingCount; r++) begin
      ring_tail[r] = 0;
    end
  endfunction

  task automatic host_setup_cpl(int log2);
    int unsigned bytes = CplBytes << log2;
    cpl_log2 = log2;
    cpl_base = alloc(bytes, 64);
    mem_fill(cpl_base, bytes, 8'h00);
    cpl_head = 0;
    cpl_phase = 1'b1;
    reg_write(OffsetCplBaseLo, cpl_base[31:0]);
    reg_write(OffsetCplBaseHi, 32'(cpl_base[39:32]));
    reg_write(OffsetCplSize, 32'(log2));
  endtask

  task automatic host_setup_ring(int ring, int log2, bit enable);
    ring_log2[ring] = log2;
    ring_base[ring] = alloc(DescBytes << log2, 64);
    ring_tail[ring] = 0;
    mem_fill(ring_base[ring], DescBytes << log2, 8'h00);
    reg_write(ring_reg(ring, OffsetRingBaseLo), ring_base[ring][31:0]);
    reg_write(ring_reg(ring, OffsetRingBaseHi), 32'(ring_base[ring][39:32]));
    reg_write(ring_reg(ring, OffsetRingSize), 32'(log2));
    reg_write(ring_reg(ring, OffsetRingCtrl), 32'(enable));
  endtask

  task automatic host_setup(int ring_log2_size, int cpl_log2_size, bit run);
    host_model_clear();
    host_setup_cpl(cpl_log2_size);
    for (int r = 0; r < RingCount; r++) begin
      host_setup_ring(r, ring_log2_size, 1'b1);
    end
    reg_write(OffsetCoalCount, 1);
    reg_write(OffsetCoalTimer, 0);
    reg_write(OffsetIrqEnable, 32'h3);
    reg_write(OffsetCtrl, 32'(run));
  endtask

  task automatic ring_publish(int ring);
    reg_write(ring_reg(ring, OffsetRingTail), 32'(ring_tail[ring]));
  endtask

  function automatic void desc_store(addr_t addr, gal_desc_t desc);
    for (int i = 0; i < DescBytes; i++) begin
      mem_write8(addr + addr_t'(i), desc[8*i+:8]);
    end
  endfunction

  function automatic gal_cpl_t cpl_load(addr_t addr);
    gal_cpl_t record;
    for (int i = 0; i < CplBytes; i++) begin
      record[8*i+:8] = mem_read8(addr + addr_t'(i));
    end
    return record;
  endfunction

  task automatic host_submit(input int ring, input gal_desc_t desc, input int unsigned status,
                             input int unsigned alt_status, input int unsigned hits,
                             input int kind, input int case_index, input bit publish,
                             output job_t job);
    int slot = ring_tail[ring];
    int size = 1 << ring_log2[ring];
    int next = (slot + 1) % size;
    logic [31:0] head;
    longint unsigned start = cycle;

    // one entry stays free and a slot is reused only after its completion
    forever begin
      reg_read(ring_reg(ring, OffsetRingHead), head);
      if (!job_table.exists(job_key(ring, slot)) && int'(head[15:0]) != next) begin
        break;
      end
      if (!publish) begin
        fail($sformatf("ring %0d has no free slot for an unpublished descriptor", ring));
        return;
      end
      wait_cycles(20);
    end

    desc.tag = tag_next;
    tag_next = tag_next + 32'h0001_0003;
    desc_store(ring_base[ring] + addr_t'(slot * DescBytes), desc);

    job.ring = ring;
    job.slot = slot;
    job.tag = desc.tag;
    job.opcode = desc.opcode;
    job.status = status;
    job.alt_status = alt_status;
    job.hits = hits;
    job.kind = kind;
    job.case_index = case_index;
    job.src_lo = addr_t'(desc.src_addr);
    job.data_lo = addr_t'(desc.dst_addr);
    job.data_bytes = 0;
    job.submit_cycle = cycle;
    job_table[job_key(ring, slot)] = job;
    jobs_submitted++;
    if (verbose) begin
      note($sformatf("submit ring %0d slot %0d opcode %0d a %0d e %0d tag 0x%0h", ring, slot,
                     desc.opcode, desc.a_len, desc.e_len, desc.tag));
    end
    ring_tail[ring] = next;
    if (publish) begin
      ring_publish(ring);
    end
  endtask

  function automatic void job_set_data(job_t job, int unsigned bytes);
    job_table[job_key(job.ring, job.slot)].data_bytes = bytes;
  endfunction

  // every data write of the job must have its response before the completion is issued
  function automatic void check_write_order(job_t job, addr_t cpl_addr);
    longint unsigned cpl_aw = 0;
    addr_t data_hi = job.data_lo + addr_t'(job.data_bytes) - 1;
    foreach (write_log[i]) begin
      if (write_log[i].lo <= cpl_addr && write_log[i].hi >= cpl_addr &&
          write_log[i].resp == AXI_RESP_OKAY) begin
        cpl_aw = write_log[i].aw_cycle;
      end
    end
    expect_true($sformatf("completion write for ring %0d slot %0d found on the bus", job.ring,
                          job.slot), cpl_aw != 0);
    if (job.data_bytes == 0) begin
      return;
    end
    foreach (write_log[i]) begin
      if (write_log[i].lo <= data_hi && write_log[i].hi >= job.data_lo &&
          write_log[i].aw_cycle <= cpl_aw) begin
        expect_true($sformatf(
                    "data write at 0x%0h (b at %0d) answered before the completion write at %0d",
                    write_log[i].lo, write_log[i].b_cycle, cpl_aw),
                    write_log[i].b_cycle != 0 && write_log[i].b_cycle < cpl_aw);
      end
    end
  endfunction

  task automatic handle_completion(gal_cpl_t record, addr_t addr);
    int key = job_key(int'(record.ring), int'(record.slot));
    job_t job;
    cpl_seen.push_back(record);
    cpl_seen_cycle.push_back(cycle);
    if (verbose) begin
      note($sformatf("completion ring %0d slot %0d tag 0x%0h status %0d hits %0d cycles %0d",
                     record.ring, record.slot, record.tag, record.status, record.hit_count,
                     record.cycles));
    end
    expect_equal($sformatf("completion phase at index %0d", cpl_head), record.phase, cpl_phase);
    if (!job_table.exists(key)) begin
      fail($sformatf("completion for ring %0d slot %0d tag 0x%0h with no job outstanding",
                     record.ring, record.slot, record.tag));
      return;
    end
    job = job_table[key];
    job_table.delete(key);
    jobs_completed++;
    expect_equal($sformatf("ring %0d slot %0d tag", job.ring, job.slot), record.tag, job.tag);
    if (job.status != ExpectAny) begin
      checks++;
      if (record.status != job.status[7:0] &&
          (job.alt_status == ExpectAny || record.status != job.alt_status[7:0])) begin
        fail($sformatf("ring %0d slot %0d opcode %0d: status expected %0d (or %0d), seen %0d",
                       job.ring, job.slot, job.opcode, job.status, job.alt_status,
                       record.status));
      end
    end
    if (job.hits != ExpectAny && record.status == job.status[7:0]) begin
      expect_equal($sformatf("ring %0d slot %0d hit count", job.ring, job.slot),
                   record.hit_count, job.hits);
    end
    if (record.status == STATUS_OK) begin
      check_write_order(job, addr);
    end
    job_check_data(job, record);
  endtask

  task automatic host_collect();
    logic [31:0] tail;
    logic [31:0] status;
    int size = 1 << cpl_log2;
    int taken = 0;
    reg_read(OffsetIrqStatus, status);
    if (status[1]) begin
      fatal_seen = 1'b1;
    end
    reg_read(OffsetCplTail, tail);
    while (cpl_head != int'(tail[15:0]) % size) begin
      addr_t addr = cpl_base + addr_t'(cpl_head * CplBytes);
      handle_completion(cpl_load(addr), addr);
      cpl_head = (cpl_head + 1) % size;
      if (cpl_head == 0) begin
        cpl_phase = !cpl_phase;
      end
      taken++;
    end
    if (service_ack) begin
      if (taken != 0) begin
        reg_write(OffsetCplHead, 32'(cpl_head));
      end
      reg_write(OffsetIrqStatus, 32'h1);
    end
  endtask

  task automatic host_service();
    forever begin
      @(negedge clk);
      if (!service_on || !rst_n) begin
        continue;
      end
      if (service_irq) begin
        if (!irq || fatal_seen) begin
          continue;
        end
        irq_services++;
      end else begin
        wait_cycles(service_poll);
      end
      service_busy = 1'b1;
      host_collect();
      service_busy = 1'b0;
    end
  endtask

  task automatic host_drain(longint unsigned limit);
    longint unsigned start = cycle;
    while (job_table.size() != 0 && cycle - start < limit) begin
      wait_cycles(100);
    end
    while (service_busy) begin
      @(negedge clk);
    end
    if (job_table.size() != 0) begin
      foreach (job_table[key]) begin
        fail($sformatf("ring %0d slot %0d opcode %0d tag 0x%0h never completed",
                       job_table[key].ring, job_table[key].slot, job_table[key].opcode,
                       job_table[key].tag));
      end
    end
    checks++;
  endtask

  // register and bus state when the watchdog fires
  task automatic state_report();
    logic [31:0] value;
    logic [1:0] resp;
    lite_busy = 1'b0;
    lite_idle();
    foreach (job_table[key]) begin
      note($sformatf("outstanding ring %0d slot %0d opcode %0d tag 0x%0h submitted at %0d",
                     job_table[key].ring, job_table[key].slot, job_table[key].opcode,
                     job_table[key].tag, job_table[key].submit_cycle));
    end
    note($sformatf("reads in flight %0d, read bursts %0d, write bursts %0d", reads_in_flight,
                   read_bursts, write_bursts));
    foreach (write_log[i]) begin
      if (write_log[i].b_cycle == 0) note($sformatf("write at 0x%0h waits for its response", write_log[i].lo));
    end
    foreach (read_log[i]) begin
      if (read_log[i].last_cycle == 0) note($sformatf("read at 0x%0h waits for data", read_log[i].lo));
    end
    lite_acquire();
    lite_read_raw(OffsetStatus, 0, value, resp);
    note($sformatf("STATUS 0x%0h", value));
    lite_read_raw(OffsetCplTail, 0, value, resp);
    note($sformatf("CPL_TAIL 0x%0h", value));
    lite_read_raw(OffsetJobsDone, 0, value, resp);
    note($sformatf("JOBS_DONE 0x%0h", value));
    for (int r = 0; r < RingCount; r++) begin
      logic [31:0] head;
      logic [31:0] status;
      lite_read_raw(ring_reg(r, OffsetRingHead), 0, head, resp);
      lite_read_raw(ring_reg(r, OffsetRingStatus), 0, status, resp);
      note($sformatf("ring %0d head %0d status 0x%0h, model tail %0d", r, head, status,
                     ring_tail[r]));
    end
    lite_busy = 1'b0;
  endtask

  task automatic expect_idle(longint unsigned limit);
    logic [31:0] status;
    longint unsigned start = cycle;
    do begin
      reg_read(OffsetStatus, status);
    end while (!status[StatusIdle] && cycle - start < limit);
    expect_true($sformatf("STATUS.IDLE within %0d cycles (STATUS 0x%0h)", limit, status),
                status[StatusIdle]);
  endtask

  // descriptors
  function automatic gal_desc_t desc_blank(gal_opcode_e opcode);
    gal_desc_t desc = '0;
    desc.opcode = opcode;
    return desc;
  endfunction

  function automatic gal_desc_t desc_decode(int a, int e, int list_log2, int rnti_count,
                                            logic [63:0] rnti, addr_t src, addr_t dst);
    gal_desc_t desc = '0;
    desc.opcode = OP_DECODE;
    desc.list_log2 = 8'(list_log2);
    desc.rnti_count = 8'(rnti_count);
    desc.src_addr = 64'(src);
    desc.dst_addr = 64'(dst);
    desc.e_len = 16'(e);
    desc.a_len = 16'(a);
    desc.rnti = rnti;
    return desc;
  endfunction

  function automatic gal_desc_t desc_encode(int a, int e, addr_t src, addr_t dst);
    gal_desc_t desc = '0;
    desc.opcode = OP_ENCODE;
    desc.src_addr = 64'(src);
    desc.dst_addr = 64'(dst);
    desc.e_len = 16'(e);
    desc.a_len = 16'(a);
    return desc;
  endfunction

  function automatic gal_desc_t desc_search(int a, int size1, int list_log2, int rnti_count,
                                            logic [63:0] rnti, addr_t src, int cce_count,
                                            addr_t cand, int cand_count, addr_t dst);
    gal_desc_t desc = '0;
    desc.opcode = OP_SEARCH;
    desc.list_log2 = 8'(list_log2);
    desc.rnti_count = 8'(rnti_count);
    desc.src_addr = 64'(src);
    desc.dst_addr = 64'(dst);
    desc.cand_addr = 64'(cand);
    desc.a_len = 16'(a);
    desc.size1 = 16'(size1);
    desc.cce_count = 16'(cce_count);
    desc.cand_count = 16'(cand_count);
    desc.rnti = rnti;
    return desc;
  endfunction

  // a bad descriptor completes without running, so it needs no engine
  function automatic gal_desc_t desc_bad(int variant);
    gal_desc_t desc = desc_decode(40, 432, 3, 1, 64'h1234, alloc(16, 16), alloc(32, 32));
    case (variant % 4)
      0: desc.opcode = 8'h00;
      1: desc.reserved_3 = 8'h01;
      2: desc.list_log2 = 8'd4;
      default: desc.reserved_56 = 64'h1 << (variant % 64);
    endcase
    return desc;
  endfunction
