module gal_host_tb;
  import gal_pkg::*;

  localparam longint unsigned CplBase = 64'h00_1000_0000;
  localparam longint unsigned RingArea = 64'h00_2000_0000;
  localparam int unsigned Timeout = 100000;

  logic                             clk;
  logic                             rst_n;

  logic                             s_axil_awvalid;
  logic                             s_axil_awready;
  logic             [AxilAddrW-1:0] s_axil_awaddr;
  logic             [          2:0] s_axil_awprot;
  logic                             s_axil_wvalid;
  logic                             s_axil_wready;
  logic             [AxilDataW-1:0] s_axil_wdata;
  logic             [AxilStrbW-1:0] s_axil_wstrb;
  logic                             s_axil_bvalid;
  logic                             s_axil_bready;
  logic             [          1:0] s_axil_bresp;
  logic                             s_axil_arvalid;
  logic                             s_axil_arready;
  logic             [AxilAddrW-1:0] s_axil_araddr;
  logic             [          2:0] s_axil_arprot;
  logic                             s_axil_rvalid;
  logic                             s_axil_rready;
  logic             [AxilDataW-1:0] s_axil_rdata;
  logic             [          1:0] s_axil_rresp;
  logic                             irq;

  logic                             host_dma_rd_req_valid;
  logic                             dma_host_rd_req_ready;
  gal_dma_req_t                     host_dma_rd_req;
  logic                             dma_host_rd_beat_valid;
  logic                             host_dma_rd_beat_ready;
  gal_dma_rd_beat_t                 dma_host_rd_beat;
  logic                             host_dma_wr_req_valid;
  logic                             dma_host_wr_req_ready;
  gal_dma_req_t                     host_dma_wr_req;
  logic                             host_dma_wr_beat_valid;
  logic                             dma_host_wr_beat_ready;
  gal_dma_wr_beat_t                 host_dma_wr_beat;
  logic                             dma_host_wr_rsp_valid;
  logic                             host_dma_wr_rsp_ready;
  logic                             dma_host_wr_rsp_err;

  logic                             host_srch_job_valid;
  logic                             srch_host_job_ready;
  gal_job_t                         host_srch_job;
  logic                             srch_host_done_valid;
  logic                             host_srch_done_ready;
  gal_job_done_t                    srch_host_done;
  logic             [RingCount-1:0] host_srch_abort;
  logic                             host_enc_job_valid;
  logic                             enc_host_job_ready;
  gal_job_t                         host_enc_job;
  logic                             enc_host_done_valid;
  logic                             host_enc_done_ready;
  gal_job_done_t                    enc_host_done;
  logic             [RingCount-1:0] host_enc_abort;

  gal_host dut (.*);

  initial clk = 1'b0;
  always #5 clk = !clk;

  // cycle watchdog
  longint unsigned cycle;
  longint unsigned test_start;
  string test_name = "host_setup";
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - test_start > Timeout) begin
      $display("TEST %s FAIL (cycle watchdog after %0d cycles)", test_name, Timeout);
      $finish;
    end
  end

  // stand-ins drop what they were doing when the block is reset
  int unsigned epoch;
  always @(negedge rst_n) epoch++;

  // memory
  byte unsigned mem[longint unsigned];

  function automatic byte unsigned mem_read(longint unsigned address);
    return mem.exists(address) ? mem[address] : 8'h00;
  endfunction

  // dma stand-in, descriptor reads
  longint unsigned read_error_addr[$];
  int unsigned read_latency = 3;
  gal_dma_req_t read_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_host_rd_req_ready <= 1'b0;
    end else begin
      dma_host_rd_req_ready <= ($urandom_range(3) != 0);
      if (host_dma_rd_req_valid && dma_host_rd_req_ready) begin
        read_queue.push_back(host_dma_rd_req);
      end
    end
  end

  initial begin
    dma_host_rd_beat_valid = 1'b0;
    dma_host_rd_beat = '0;
    serve_reads();
  end

  task automatic serve_reads();
    forever begin
      gal_dma_req_t request;
      bit failing;
      int unsigned start_epoch;
      @(posedge clk);
      if (!rst_n || read_queue.size() == 0) begin
        continue;
      end
      start_epoch = epoch;
      request = read_queue.pop_front();
      failing = 1'b0;
      foreach (read_error_addr[i]) begin
        if (read_error_addr[i] == 64'(request.addr)) begin
          failing = 1'b1;
        end
      end
      repeat (read_latency + $urandom_range(3)) @(posedge clk);
      for (int beat = 0; beat < int'(request.beats); beat++) begin
        gal_dma_rd_beat_t data;
        for (int b = 0; b < AxiBeatBytes; b++) begin
          data.data[8*b+:8] = mem_read(64'(request.addr) + 64'(16 * beat + b));
        end
        data.last = (beat == int'(request.beats) - 1);
        data.err  = failing && (beat == 2);
        if ($urandom_range(3) == 0) begin
          dma_host_rd_beat_valid <= 1'b0;
          @(posedge clk);
        end
        if (epoch != start_epoch) break;
        dma_host_rd_beat_valid <= 1'b1;
        dma_host_rd_beat <= data;
        do @(posedge clk); while (!host_dma_rd_beat_ready && epoch == start_epoch);
        if (epoch != start_epoch) break;
      end
      dma_host_rd_beat_valid <= 1'b0;
    end
  endtask

  // dma stand-in, completion writes
  int unsigned write_fail_count;
  gal_dma_req_t write_req_queue[$];
  gal_dma_wr_beat_t write_beat_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_host_wr_req_ready  <= 1'b0;
      dma_host_wr_beat_ready <= 1'b0;
    end else begin
      dma_host_wr_req_ready  <= ($urandom_range(3) != 0);
      dma_host_wr_beat_ready <= ($urandom_range(3) != 0);
      if (host_dma_wr_req_valid && dma_host_wr_req_ready) begin
        write_req_queue.push_back(host_dma_wr_req);
      end
      if (host_dma_wr_beat_valid && dma_host_wr_beat_ready) begin
        write_beat_queue.push_back(host_dma_wr_beat);
      end
    end
  end

  initial begin
    dma_host_wr_rsp_valid = 1'b0;
    dma_host_wr_rsp_err   = 1'b0;
    serve_writes();
  end

  task automatic serve_writes();
    forever begin
      gal_dma_req_t request;
      gal_dma_wr_beat_t data;
      bit failing;
      int unsigned start_epoch;
      @(posedge clk);
      if (!rst_n || write_req_queue.size() == 0 || write_beat_queue.size() == 0) begin
        continue;
      end
      start_epoch = epoch;
      request = write_req_queue.pop_front();
      data = write_beat_queue.pop_front();
      failing = (write_fail_count != 0);
      if (failing) begin
        write_fail_count--;
      end else begin
        for (int b = 0; b < AxiBeatBytes; b++) begin
          mem[64'(request.addr)+64'(b)] = data.data[8*b+:8];
        end
      end
      repeat (2 + $urandom_range(4)) @(posedge clk);
      if (epoch != start_epoch) continue;
      dma_host_wr_rsp_valid <= 1'b1;
      dma_host_wr_rsp_err   <= failing;
      do @(posedge clk); while (!host_dma_wr_rsp_ready && epoch == start_epoch);
      dma_host_wr_rsp_valid <= 1'b0;
      dma_host_wr_rsp_err   <= 1'b0;
    end
  endtask

  // engine stand-ins, a job runs for tag[15:8] x 4 cycles and reports tag[3:0] hits
  typedef struct {
    gal_job_t job;
    bit aborted_at_start;
  } engine_job_t;

  engine_job_t dec_queue[$];
  engine_job_t enc_queue[$];
  bit dec_stall;
  bit enc_stall;
  int unsigned dec_accepted;
  int unsigned enc_accepted;
  gal_job_t dec_log[$];
  gal_job_t enc_log[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_host_job_ready <= 1'b0;
      enc_host_job_ready  <= 1'b0;
    end else begin
      srch_host_job_ready <= !dec_stall && (dec_queue.size() < 2) && ($urandom_range(3) != 0);
      enc_host_job_ready  <= !enc_stall && (enc_queue.size() < 2) && ($urandom_range(3) != 0);
      if (host_srch_job_valid && srch_host_job_ready) begin
        dec_queue.push_back('{host_srch_job, host_srch_abort[host_srch_job.ring]});
        dec_log.push_back(host_srch_job);
        dec_accepted++;
      end
      if (host_enc_job_valid && enc_host_job_ready) begin
        enc_queue.push_back('{host_enc_job, host_enc_abort[host_enc_job.ring]});
        enc_log.push_back(host_enc_job);
        enc_accepted++;
      end
    end
  end

  task automatic run_engine(input bit encoder);
    forever begin
      engine_job_t   entry;
      int unsigned   remaining;
      gal_job_done_t done;
      int unsigned   start_epoch;
      @(posedge clk);
      if (!rst_n || (encoder ? enc_queue.size() : dec_queue.size()) == 0) begin
        continue;
      end
      start_epoch = epoch;
      entry = encoder ? enc_queue[0] : dec_queue[0];
      remaining = 4 * int'(entry.job.desc.tag[15:8]);
      done.ring = entry.job.ring;
      done.status = STATUS_OK;
      done.hit_count = HitCountW'(entry.job.desc.tag[3:0]);
      while (remaining != 0) begin
        if (encoder ? host_enc_abort[entry.job.ring] : host_srch_abort[entry.job.ring]) begin
          done.status = STATUS_ABORTED;
          done.hit_count = '0;
          break;
        end
        remaining--;
        @(posedge clk);
      end
      if (epoch != start_epoch) continue;
      if (entry.aborted_at_start) begin
        done.status = STATUS_ABORTED;
        done.hit_count = '0;
      end
      if (encoder) begin
        enc_host_done_valid <= 1'b1;
        enc_host_done <= done;
        do @(posedge clk); while (!host_enc_done_ready && epoch == start_epoch);
        enc_host_done_valid <= 1'b0;
        if (epoch == start_epoch) void'(enc_queue.pop_front());
      end else begin
        srch_host_done_valid <= 1'b1;
        srch_host_done <= done;
        do @(posedge clk); while (!host_srch_done_ready && epoch == start_epoch);
        srch_host_done_valid <= 1'b0;
        if (epoch == start_epoch) void'(dec_queue.pop_front());
      end
    end
  endtask

  initial begin
    srch_host_done_valid = 1'b0;
    srch_host_done = '0;
    run_engine(1'b0);
  end

  initial begin
    enc_host_done_valid = 1'b0;
    enc_host_done = '0;
    run_engine(1'b1);
  end

  // axi4-lite manager
  task automatic reg_write(input logic [AxilAddrW-1:0] address, input logic [31:0] data,
                           output logic [1:0] resp, input logic [3:0] strb = 4'hF);
    int unsigned order;
    bit aw_done;
    bit w_done;
    order   = $urandom_range(2);
    aw_done = 1'b0;
    w_done  = 1'b0;
    if (order != 1) begin
      s_axil_awvalid <= 1'b1;
      s_axil_awaddr  <= address;
    end
    if (order != 0) begin
      s_axil_wvalid <= 1'b1;
      s_axil_wdata  <= data;
      s_axil_wstrb  <= strb;
    end
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      if (!aw_done && !s_axil_awvalid) begin
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= address;
      end
      if (!w_done && !s_axil_wvalid) begin
        s_axil_wvalid <= 1'b1;
        s_axil_wdata  <= data;
        s_axil_wstrb  <= strb;
      end
    end
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic reg_read(input logic [AxilAddrW-1:0] address, output logic [31:0] data,
                          output logic [1:0] resp);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= address;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
  endtask

  // test bookkeeping
  int unsigned test_errors;

  task automatic fail(input string message);
    test_errors++;
    $display("  %s: %s (cycle %0d)", test_name, message, cycle);
  endtask

  task automatic test_begin(input string name);
    test_name   = {"host_", name};
    test_start  = cycle;
    test_errors = 0;
  endtask

  task automatic test_end();
    $display("TEST %s %s", test_name, (test_errors == 0) ? "PASS" : "FAIL");
  endtask

  task automatic wr(input logic [AxilAddrW-1:0] address, input logic [31:0] data);
    logic [1:0] resp;
    reg_write(address, data, resp);
    if (resp != AXI_RESP_OKAY) begin
      fail($sformatf("write 0x%03x answered %0d", address, resp));
    end
  endtask

  task automatic rd_expect(input logic [AxilAddrW-1:0] address, input logic [31:0] expected,
                           input logic [1:0] expected_resp = AXI_RESP_OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_read(address, data, resp);
    if (data !== expected || resp !== expected_resp) begin
      fail($sformatf(
           "read 0x%03x gave 0x%08x resp %0d, expected 0x%08x resp %0d",
           address,
           data,
           resp,
           expected,
           expected_resp
           ));
    end
  endtask

  task automatic wr_expect_resp(input logic [AxilAddrW-1:0] address, input logic [31:0] data,
                                input logic [1:0] expected_resp);
    logic [1:0] resp;
    reg_write(address, data, resp);
    if (resp !== expected_resp) begin
      fail($sformatf("write 0x%03x answered %0d, expected %0d", address, resp, expected_resp));
    end
  endtask

  function automatic logic [AxilAddrW-1:0] ring_reg(input int ring, input logic [4:0] offset);
    return RegRingFirst + AxilAddrW'(RegRingStride * ring) + AxilAddrW'(offset);
  endfunction

  // descriptors
  function automatic gal_desc_t decode_desc(input int unsigned tag, input int unsigned a,
                                            input int unsigned e);
    gal_desc_t d;
    d = '0;
    d.opcode = OP_DECODE;
    d.list_log2 = 8'd3;
    d.rnti_count = 8'd1;
    d.tag = tag;
    d.src_addr = 64'h00_3000_0000;
    d.dst_addr = 64'h00_3100_0000;
    d.e_len = 16'(e);
    d.a_len = 16'(a);
    d.rnti[0] = 16'hBEEF;
    return d;
  endfunction

  function automatic gal_desc_t search_desc(input int unsigned tag);
    gal_desc_t d;
    d = '0;
    d.opcode = OP_SEARCH;
    d.list_log2 = 8'd2;
    d.rnti_count = 8'd2;
    d.tag = tag;
    d.src_addr = 64'h00_3200_0000;
    d.dst_addr = 64'h00_3300_0020;
    d.cand_addr = 64'h00_3400_0010;
    d.a_len = 16'd40;
    d.size1 = 16'd44;
    d.cce_count = 16'd48;
    d.cand_count = 16'd40;
    d.rnti[0] = 16'h1234;
    d.rnti[1] = 16'h5678;
    return d;
  endfunction

  function automatic gal_desc_t encode_desc(input int unsigned tag, input int unsigned a,
                                            input int unsigned e);
    gal_desc_t d;
    d = '0;
    d.opcode = OP_ENCODE;
    d.tag = tag;
    d.src_addr = 64'h00_3500_0000;
    d.dst_addr = 64'h00_3600_0010;
    d.e_len = 16'(e);
    d.a_len = 16'(a);
    return d;
  endfunction

  longint unsigned ring_base_addr[RingCount];
  int unsigned ring_size_log2[RingCount];
  int unsigned ring_tail[RingCount];
  int unsigned cpl_size_log2;
  int unsigned cpl_head;
  bit expected_phase;

  task automatic put_desc(input int ring, input gal_desc_t d);
    logic [DescBytes*8-1:0] image;
    image = d;
    for (int b = 0; b < DescBytes; b++) begin
      mem[ring_base_addr[ring]+64'(64*ring_tail[ring]+b)] = image[8*b+:8];
    end
    ring_tail[ring] = (ring_tail[ring] + 1) % (1 << ring_size_log2[ring]);
  endtask

  task automatic ring_setup(input int ring, input int unsigned size_log2);
    ring_base_addr[ring] = RingArea + 64'(ring) * 64'h10_0000;
    ring_size_log2[ring] = size_log2;
    ring_tail[ring] = 0;
    wr(ring_reg(ring, RingRegBaseLo), ring_base_addr[ring][31:0]);
    wr(ring_reg(ring, RingRegBaseHi), 32'(ring_base_addr[ring][39:32]));
    wr(ring_reg(ring, RingRegSize), size_log2);
  endtask

  task automatic cpl_setup(input int unsigned size_log2);
    cpl_size_log2 = size_log2;
    cpl_head = 0;
    expected_phase = 1'b1;
    wr(RegCplBaseLo, CplBase[31:0]);
    wr(RegCplBaseHi, 32'(CplBase[39:32]));
    wr(RegCplSize, size_log2);
  endtask

  // completion reader, polls memory by phase
  function automatic gal_cpl_t cpl_entry(input int unsigned index);
    logic [CplBytes*8-1:0] image;
    for (int b = 0; b < CplBytes; b++) begin
      image[8*b+:8] = mem_read(CplBase + 64'(16 * index + b));
    end
    return gal_cpl_t'(image);
  endfunction

  task automatic cpl_collect(input int unsigned count, ref gal_cpl_t records[$],
                             input bit advance_head = 1'b1);
    int unsigned waited;
    waited = 0;
    while (count != 0) begin
      gal_cpl_t record;
      record = cpl_entry(cpl_head);
      if (record.phase == expected_phase) begin
        records.push_back(record);
        cpl_head = (cpl_head + 1) % (1 << cpl_size_log2);
        if (cpl_head == 0) begin
          expected_phase = !expected_phase;
        end
        if (advance_head) begin
          wr(RegCplHead, cpl_head);
        end
        count--;
      end else begin
        @(posedge clk);
        waited++;
        if (waited > 20000) begin
          fail($sformatf("completion %0d never arrived", cpl_head));
          return;
        end
      end
    end
  endtask

  task automatic expect_cpl(input gal_cpl_t record, input int ring, input int unsigned slot,
                            input int unsigned tag, input gal_status_e status,
                            input int unsigned hits);
    if (record.ring != RingIdxW'(ring) || record.slot != SlotW'(slot) || record.tag != tag ||
        record.status != status || record.hit_count != HitCountW'(hits) ||
        record.reserved_6 != '0 || record.reserved_10 != '0) begin
      fail($sformatf(
           "completion ring %0d slot %0d tag 0x%08x status %0d hits %0d, expected %0d %0d 0x%08x %0d %0d",
           record.ring,
           record.slot,
           record.tag,
           record.status,
           record.hit_count,
           ring,
           slot,
           tag,
           status,
           hits
           ));
    end
  endtask

  task automatic wait_idle();
    logic [31:0] status;
    logic [ 1:0] resp;
    for (int i = 0; i < 5000; i++) begin
      reg_read(RegStatus, status, resp);
      if (status[3]) begin
        return;
      end
    end
    fail("block never became idle");
  endtask

  // validity rule as written in the interface specification
  function automatic bit spec_valid(input gal_desc_t d);
    bit ok;
    int unsigned a;
    int unsigned e;
    a = d.a_len;
    e = d.e_len;
    ok = (d.reserved_3 == 0) && (d.reserved_42 == 0) && (d.reserved_56 == 0) &&
        (d.src_addr[63:40] == 0) && (d.dst_addr[63:40] == 0) && (d.cand_addr[63:40] == 0) &&
        ((d.opcode != 8'd3) || (d.threshold == 0));
    for (int i = 0; i < 4; i++) begin
      if (i >= int'(d.rnti_count) && d.rnti[i] != 0) ok = 0;
    end
    case (d.opcode)
      8'd1: begin
        ok &= d.list_log2 <= 3 && d.rnti_count >= 1 && d.rnti_count <= 4;
        ok &= d.src_addr % 16 == 0 && d.dst_addr % 32 == 0 && d.cand_addr == 0;
        ok &= a >= 1 && a <= 140 && e >= a + 24 && e <= 8192;
        ok &= d.size1 == 0 && d.cce_count == 0 && d.cand_count == 0;
      end
      8'd2: begin
        ok &= d.list_log2 <= 3 && d.rnti_count >= 1 && d.rnti_count <= 4;
        ok &= d.src_addr % 128 == 0 && d.dst_addr % 32 == 0 && d.cand_addr % 16 == 0;
        ok &= e == 0 && a >= 1 && a <= 140 && d.size1 <= 140;
        ok &= d.cce_count >= 1 && d.cce_count <= 256 && d.cand_count >= 1 && d.cand_count <= 64;
      end
      8'd3: begin
        int unsigned crc;
        int unsigned pc;
        int unsigned bits;
        int unsigned er;
        bit two;
        ok &= d.list_log2 == 0 && d.rnti_count == 0 && d.rnti == 0;
        ok &= d.src_addr % 16 == 0 && d.dst_addr % 16 == 0 && d.cand_addr == 0;
        ok &= d.size1 == 0 && d.cce_count == 0 && d.cand_count == 0;
        ok &= a >= 12 && a <= 1706;
        crc  = (a <= 19) ? 6 : 11;
        pc   = (a <= 19) ? 3 : 0;
        two  = (a >= 1013) || (a >= 360 && e >= 1088);
        bits = two ? (a + 1) / 2 : a;
        er   = two ? e / 2 : e;
        ok &= (bits + crc + pc <= er) && (er <= 8192);
      end
      default: ok = 0;
    endcase
    return ok;
  endfunction

  // tests
  task automatic reset_block();
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    mem.delete();
    read_error_addr.delete();
    write_fail_count = 0;
    dec_stall = 0;
    enc_stall = 0;
  endtask

  task automatic test_registers();
    test_begin("registers");
    rd_expect(RegId, RegIdValue);
    rd_expect(RegBuild, {12'h0, 4'(EngineCount), 12'h48A, 4'(DecLogNMax)});
    rd_expect(RegCtrl, 0);
    rd_expect(RegStatus, 32'h8);
    rd_expect(RegCoalCount, 1);
    rd_expect(RegCplSize, 1);
    for (int r = 0; r < RingCount; r++) begin
      rd_expect(ring_reg(r, RingRegSize), 1);
      rd_expect(ring_reg(r, RingRegHead), 0);
    end
    rd_expect(12'h038, 0, AXI_RESP_SLVERR);
    rd_expect(12'h11C, 0, AXI_RESP_SLVERR);
    rd_expect(12'h180, 0, AXI_RESP_SLVERR);
    rd_expect(12'h002, 0, AXI_RESP_SLVERR);
    wr_expect_resp(12'h200, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    wr_expect_resp(RegId, 0, AXI_RESP_OKAY);
    rd_expect(RegId, RegIdValue);
    wr(RegCoalTimer, 32'h1234_5678);
    rd_expect(RegCoalTimer, 32'h1234_5678);
    wr(RegCplBaseLo, 32'hFFFF_FFFF);
    rd_expect(RegCplBaseLo, 32'hFFFF_FFF0);
    wr_expect_resp(RegCplSize, 13, AXI_RESP_SLVERR);
    wr_expect_resp(RegCplSize, 0, AXI_RESP_SLVERR);
    rd_expect(RegCplSize, 1);
    wr(ring_reg(2, RingRegBaseLo), 32'hFFFF_FFFF);
    rd_expect(ring_reg(2, RingRegBaseLo), 32'hFFFF_FFC0);
    wr(ring_reg(2, RingRegSize), 3);
    wr(ring_reg(2, RingRegTail), 32'h0000_FFFF);
    rd_expect(ring_reg(2, RingRegTail), 32'h7);
    begin
      logic [1:0] resp;
      reg_write(RegCoalCount, 32'hAB00_CD00, resp, 4'b0010);
    end
    rd_expect(RegCoalCount, 32'h0000_CD01);
    test_end();
  endtask

  // writes that the register map refuses or ignores
  task automatic test_register_writes();
    test_begin("register_writes");
    wr_expect_resp(12'h038, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    rd_expect(12'h038, 0, AXI_RESP_SLVERR);
    wr_expect_resp(ring_reg(1, 5'h1C), 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    wr(ring_reg(1, RingRegHead), 32'h5);
    rd_expect(ring_reg(1, RingRegHead), 0);
    wr(ring_reg(1, RingRegStatus), 32'h3);
    rd_expect(ring_reg(1, RingRegStatus), 0);
    test_end();
  endtask

  task automatic test_decode_flow();
    gal_cpl_t records[$];
    logic [31:0] data;
    logic [1:0] resp;
    test_begin("decode_flow");
    cpl_setup(3);
    ring_setup(0, 4);
    for (int i = 0; i < 10; i++) begin
      put_desc(0, decode_desc(32'h0000_0200 | 32'(i) | (32'(i) << 24), 40, 108 * (i + 1)));
    end
    wr(ring_reg(0, RingRegTail), ring_tail[0]);
    wr(ring_reg(0, RingRegCtrl), 1);
    wr(RegCtrl, 1);
    cpl_collect(10, records);
    foreach (records[i]) begin
      expect_cpl(records[i], 0, i, 32'h0000_0200 | 32'(i) | (32'(i) << 24), STATUS_OK, i % 16);
      if (records[i].cycles < 8) begin
        fail($sformatf("record %0d reports %0d cycles for an 8-cycle job", i, records[i].cycles));
      end
    end
    wait_idle();
    rd_expect(RegJobsDone, 10);
    rd_expect(RegCplTail, 10 % 8);
    rd_expect(ring_reg(0, RingRegHead), 10);
    reg_read(RegStatus, data, resp);
    if (data != 32'h8) fail($sformatf("STATUS 0x%x after the jobs", data));
    test_end();
  endtask

  task automatic test_validity();
    gal_desc_t cases  [$];
    gal_cpl_t  records[$];
    gal_desc_t d;
    test_begin("validity");
    cpl_setup(6);
    ring_setup(1, 7);

    cases.push_back(decode_desc(1, 40, 64));
    cases.push_back(decode_desc(2, 40, 63));
    cases.push_back(decode_desc(3, 140, 8192));
    cases.push_back(decode_desc(4, 141, 8192));
    cases.push_back(decode_desc(5, 0, 100));
    cases.push_back(decode_desc(6, 1, 8193));
    d = decode_desc(7, 40, 200);
    d.list_log2 = 4;
    cases.push_back(d);
    d = decode_desc(8, 40, 200);
    d.rnti_count = 0;
    cases.push_back(d);
    d = decode_desc(9, 40, 200);
    d.rnti_count = 5;
    cases.push_back(d);
    d = decode_desc(10, 40, 200);
    d.rnti[1] = 1;
    cases.push_back(d);
    d = decode_desc(11, 40, 200);
    d.rnti_count = 4;
    d.rnti[3] = 16'hFFFF;
    cases.push_back(d);
    d = decode_desc(12, 40, 200);
    d.src_addr[3] = 1'b1;
    cases.push_back(d);
    d = decode_desc(13, 40, 200);
    d.dst_addr[4] = 1'b1;
    cases.push_back(d);
    d = decode_desc(14, 40, 200);
    d.threshold = 1;
    cases.push_back(d);
    d = decode_desc(14, 40, 200);
    d.threshold = 32'h0001_5600;
    cases.push_back(d);
    d = decode_desc(14, 40, 200);
    d.threshold = 32'h8000_0000;
    cases.push_back(d);
    d = decode_desc(15, 40, 200);
    d.reserved_56[63] = 1'b1;
    cases.push_back(d);
    d = decode_desc(16, 40, 200);
    d.reserved_3 = 8'h80;
    cases.push_back(d);
    d = decode_desc(17, 40, 200);
    d.src_addr[40] = 1'b1;
    cases.push_back(d);
    d = decode_desc(18, 40, 200);
    d.cand_count = 1;
    cases.push_back(d);
    d = decode_desc(19, 40, 200);
    d.opcode = 8'd4;
    cases.push_back(d);
    d = decode_desc(20, 40, 200);
    d.opcode = 8'd0;
    cases.push_back(d);

    cases.push_back(search_desc(30));
    d = search_desc(31);
    d.src_addr[6] = 1'b1;
    cases.push_back(d);
    d = search_desc(32);
    d.cce_count = 257;
    cases.push_back(d);
    d = search_desc(33);
    d.cand_count = 65;
    cases.push_back(d);
    d = search_desc(34);
    d.cand_count = 0;
    cases.push_back(d);
    d = search_desc(35);
    d.size1 = 141;
    cases.push_back(d);
    d = search_desc(36);
    d.size1 = 0;
    cases.push_back(d);
    d = search_desc(37);
    d.e_len = 108;
    cases.push_back(d);
    d = search_desc(38);
    d.cand_addr[2] = 1'b1;
    cases.push_back(d);
    d = search_desc(39);
    d.reserved_42 = 1;
    cases.push_back(d);
    d = search_desc(40);
    d.threshold = 32'h5500_5600;
    cases.push_back(d);
    d = search_desc(41);
    d.threshold = 32'hFFFF_0000;
    cases.push_back(d);

    cases.push_back(encode_desc(50, 12, 21));
    cases.push_back(encode_desc(51, 12, 20));
    cases.push_back(encode_desc(52, 19, 28));
    cases.push_back(encode_desc(53, 19, 27));
    cases.push_back(encode_desc(54, 20, 31));
    cases.push_back(encode_desc(55, 20, 30));
    cases.push_back(encode_desc(56, 1706, 1728));
    cases.push_back(encode_desc(57, 1706, 1727));
    cases.push_back(encode_desc(58, 1706, 16385));
    cases.push_back(encode_desc(59, 1706, 16386));
    cases.push_back(encode_desc(60, 1012, 1023));
    cases.push_back(encode_desc(61, 1012, 1022));
    cases.push_back(encode_desc(62, 1013, 1036));
    cases.push_back(encode_desc(63, 1013, 1035));
    cases.push_back(encode_desc(64, 360, 1087));
    cases.push_back(encode_desc(65, 360, 1088));
    cases.push_back(encode_desc(66, 359, 8192));
    cases.push_back(encode_desc(67, 400, 8193));
    cases.push_back(encode_desc(68, 400, 8194));
    cases.push_back(encode_desc(69, 11, 100));
    cases.push_back(encode_desc(70, 1707, 4000));
    d = encode_desc(71, 100, 400);
    d.rnti[0] = 1;
    cases.push_back(d);
    d = encode_desc(72, 100, 400);
    d.list_log2 = 1;
    cases.push_back(d);
    d = encode_desc(73, 100, 400);
    d.dst_addr[3] = 1;
    cases.push_back(d);
    d = encode_desc(74, 100, 400);
    d.dst_addr[4] = 1;
    cases.push_back(d);
    d = encode_desc(75, 100, 400);
    d.threshold = 32'h0001_0000;
    cases.push_back(d);
    d = encode_desc(76, 100, 400);
    d.threshold = 32'h0000_0001;
    cases.push_back(d);
    for (int i = 0; i < 40; i++) begin
      d = encode_desc(100 + i, 12 + $urandom_range(1694), 1 + $urandom_range(17000));
      cases.push_back(d);
    end

    foreach (cases[i]) begin
      cases[i].tag[15:8] = 0;
      put_desc(1, cases[i]);
    end
    wr(ring_reg(1, RingRegTail), ring_tail[1]);
    wr(ring_reg(1, RingRegCtrl), 1);
    wr(RegCtrl, 1);
    cpl_collect(cases.size(), records);
    foreach (records[i]) begin
      gal_status_e expected;
      expected = spec_valid(cases[i]) ? STATUS_OK : STATUS_BAD_DESC;
      expect_cpl(records[i], 1, i, cases[i].tag, expected,
                 (expected == STATUS_OK) ? cases[i].tag[3:0] : 0);
    end
    wait_idle();
    test_end();
  endtask

  task automatic test_fetch_error();
    gal_cpl_t records[$];
    test_begin("fetch_error");
    cpl_setup(4);
    ring_setup(2, 3);
    put_desc(2, decode_desc(32'hA1, 40, 200));
    put_desc(2, decode_desc(32'hA2, 40, 200));
    put_desc(2, decode_desc(32'hA3, 40, 200));
    read_error_addr.push_back(ring_base_addr[2] + 64);
    wr(ring_reg(2, RingRegTail), ring_tail[2]);
    wr(ring_reg(2, RingRegCtrl), 1);
    wr(RegCtrl, 1);
    cpl_collect(3, records);
    expect_cpl(records[0], 2, 0, 32'hA1, STATUS_OK, 1);
    expect_cpl(records[1], 2, 1, 32'hA2, STATUS_DESC_FETCH, 0);
    expect_cpl(records[2], 2, 2, 32'hA3, STATUS_OK, 3);
    wait_idle();
    test_end();
  endtask

  task automatic test_priority();
    gal_cpl_t records[$];
    int unsigned expected_ring[$];
    test_begin("priority");
    cpl_setup(5);
    for (int r = 0; r < RingCount; r++) begin
      ring_setup(r, 2);
      put_desc(r, decode_desc(32'h0000_1000 | 32'(16 * r), 40, 200));
      put_desc(r, decode_desc(32'h0000_1000 | 32'(16 * r + 1), 40, 200));
      wr(ring_reg(r, RingRegTail), ring_tail[r]);
    end
    put_desc(3, encode_desc(32'h0000_0100 | 32'h3F, 100, 400));
    wr(ring_reg(3, RingRegTail), ring_tail[3]);
    dec_log.delete();
    enc_log.delete();
    for (int r = RingCount - 1; r >= 0; r--) begin
      wr(ring_reg(r, RingRegCtrl), 1);
    end
    repeat (200) @(posedge clk);
    rd_expect(RegStatus, 32'h0);
    if (dec_log.size() != 0) fail("dispatch while RUN is 0");
    dec_stall = 1;
    wr(RegCtrl, 1);
    repeat (400) @(posedge clk);
    if (enc_log.size() != 0) begin
      fail("encode job dispatched before the decode jobs ahead of it in ring 3");
    end
    dec_stall = 0;
    cpl_collect(9, records);
    // each ring refetches well within one 64-cycle job, so rings drain in priority order
    if (dec_log.size() != 8) begin
      fail($sformatf("%0d decode jobs dispatched", dec_log.size()));
    end else begin
      for (int i = 0; i < 8; i++) begin
        if (dec_log[i].ring != RingIdxW'(i / 2) || dec_log[i].slot != SlotW'(i % 2)) begin
          fail($sformatf("dispatch %0d was ring %0d slot %0d", i, dec_log[i].ring, dec_log[i].slot
               ));
        end
      end
    end
    wait_idle();
    test_end();
  endtask

  task automatic test_encoder_bypass();
    gal_cpl_t records[$];
    test_begin("encoder_bypass");
    cpl_setup(4);
    ring_setup(0, 2);
    ring_setup(3, 2);
    put_desc(0, decode_desc(32'h0000_0101, 40, 200));
    put_desc(3, encode_desc(32'h0000_0102, 100, 400));
    dec_stall = 1;
    enc_log.delete();
    wr(ring_reg(0, RingRegTail), ring_tail[0]);
    wr(ring_reg(3, RingRegTail), ring_tail[3]);
    wr(ring_reg(0, RingRegCtrl), 1);
    wr(ring_reg(3, RingRegCtrl), 1);
    wr(RegCtrl, 1);
    cpl_collect(1, records);
    expect_cpl(records[0], 3, 0, 32'h0000_0102, STATUS_OK, 2);
    dec_stall = 0;
    cpl_collect(1, records);
    expect_cpl(records[1], 0, 0, 32'h0000_0101, STATUS_OK, 1);
    wait_idle();
    test_end();
  endtask

  task automatic test_abort();
    gal_cpl_t records[$];
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned aborted;
    test_begin("abort");
    cpl_setup(5);
    ring_setup(1, 3);
    put_desc(1, decode_desc(32'h0000_F001, 40, 200));
    put_desc(1, decode_desc(32'h0000_F002, 40, 200));
    for (int i = 0; i < 4; i++) begin
      put_desc(1, decode_desc(32'h0000_0110 + 32'(i), 40, 200));
    end
    wr(ring_reg(1, RingRegTail), ring_tail[1]);
    wr(ring_reg(1, RingRegCtrl), 1);
    wr(RegCtrl, 1);
    repeat (300) @(posedge clk);
    wr(ring_reg(1, RingRegCtrl), 3);
    rd_expect(ring_reg(1, RingRegStatus), 3);
    for (int i = 0; i < 2000; i++) begin
      reg_read(ring_reg(1, RingRegCtrl), data, resp);
      if (data[1] == 1'b0) break;
    end
    if (data[1] != 1'b0) fail("ABORT never cleared");
    rd_expect(RegCplTail, 6);
    cpl_collect(6, records);
    records.sort(x) with (x.slot);
    aborted = 0;
    foreach (records[i]) begin
      if (records[i].ring != 1 || records[i].slot != SlotW'(i) ||
          records[i].status != STATUS_ABORTED) begin
        fail($sformatf(
             "record %0d ring %0d slot %0d status %0d",
             i,
             records[i].ring,
             records[i].slot,
             records[i].status
             ));
      end
      if (i < 2 && records[i].tag != 32'h0000_F001 + 32'(i)) begin
        fail($sformatf("aborted running job %0d has tag 0x%x", i, records[i].tag));
      end
      if (records[i].tag == 0 && records[i].cycles != 0) begin
        fail("unread aborted descriptor reports cycles");
      end
    end
    rd_expect(ring_reg(1, RingRegCtrl), 32'h1);
    put_desc(1, decode_desc(32'h0000_0133, 40, 200));
    wr(ring_reg(1, RingRegTail), ring_tail[1]);
    cpl_collect(1, records);
    expect_cpl(records[6], 1, 6, 32'h0000_0133, STATUS_OK, 3);
    wait_idle();
    test_end();
  endtask

  task automatic test_fatal();
    gal_cpl_t records[$];
    int unsigned irq_seen;
    test_begin("completion_fatal");
    cpl_setup(3);
    ring_setup(0, 3);
    wr(RegIrqEnable, 2);
    write_fail_count = 1;
    put_desc(0, decode_desc(32'h0000_0201, 40, 200));
    put_desc(0, decode_desc(32'h0000_0202, 40, 200));
    put_desc(0, decode_desc(32'h0000_0203, 40, 200));
    wr(ring_reg(0, RingRegTail), ring_tail[0]);
    wr(ring_reg(0, RingRegCtrl), 1);
    wr(RegCtrl, 1);
    irq_seen = 0;
    for (int i = 0; i < 3000 && !irq; i++) @(posedge clk);
    if (!irq) fail("no interrupt on the failed completion write");
    repeat (300) @(posedge clk);
    rd_expect(RegStatus, 32'h1);
    rd_expect(RegIrqStatus, 32'h2);
    rd_expect(RegCplTail, 0);
    rd_expect(RegJobsDone, 0);
    begin
      logic [1:0] resp;
      reg_write(RegIrqStatus, 32'h3, resp, 4'b1110);
    end
    rd_expect(RegIrqStatus, 32'h2);
    wr(RegIrqStatus, 2);
    wr(RegStatus, 1);
    cpl_collect(3, records);
    expect_cpl(records[0], 0, 0, 32'h0000_0201, STATUS_OK, 1);
    expect_cpl(records[1], 0, 1, 32'h0000_0202, STATUS_OK, 2);
    expect_cpl(records[2], 0, 2, 32'h0000_0203, STATUS_OK, 3);
    wait_idle();
    rd_expect(RegJobsDone, 3);
    rd_expect(RegIrqStatus, 1);
    wr(RegIrqStatus, 1);
    rd_expect(RegIrqStatus, 0);
    test_end();
  endtask

  task automatic test_full_ring();
    gal_cpl_t records[$];
    test_begin("completion_full");
    cpl_setup(1);
    ring_setup(0, 3);
    for (int i = 0; i < 4; i++) begin
      put_desc(0, decode_desc(32'h0000_0000 | 32'(i), 40, 200));
    end
    wr(ring_reg(0, RingRegTail), ring_tail[0]);
    wr(ring_reg(0, RingRegCtrl), 1);
    wr(RegCtrl, 1);
    repeat (500) @(posedge clk);
    rd_expect(RegCplTail, 1);
    rd_expect(RegJobsDone, 1);
    for (int i = 0; i < 4; i++) begin
      cpl_collect(1, records);
      repeat (100) @(posedge clk);
    end
    foreach (records[i]) begin
      expect_cpl(records[i], 0, i, 32'(i), STATUS_OK, i);
      if (records[i].phase != 1'(((i / 2) + 1) % 2)) fail($sformatf("record %0d phase", i));
    end
    wait_idle();
    test_end();
  endtask

  task automatic test_coalescing();
    gal_cpl_t records[$];
    int unsigned rise;
    test_begin("coalescing");
    cpl_setup(4);
    ring_setup(0, 3);
    wr(RegCoalCount, 3);
    wr(RegIrqEnable, 1);
    put_desc(0, decode_desc(32'h0000_0001, 40, 200));
    put_desc(0, decode_desc(32'h0000_0002, 40, 200));
    wr(ring_reg(0, RingRegTail), ring_tail[0]);
    wr(ring_reg(0, RingRegCtrl), 1);
    wr(RegCtrl, 1);
    repeat (400) @(posedge clk);
    rd_expect(RegCplTail, 2);
    if (irq) fail("interrupt below the count threshold");
    put_desc(0, decode_desc(32'h0000_0003, 40, 200));
    wr(ring_reg(0, RingRegTail), ring_tail[0]);
    for (int i = 0; i < 2000 && !irq; i++) @(posedge clk);
    if (!irq) fail("no interrupt at the count threshold");
    wr(RegIrqStatus, 1);
    for (int i = 0; i < 20; i++) begin
      @(posedge clk);
      if (!irq) fail("IRQ_STATUS.CPL cleared while the count condition held");
    end
    rd_expect(RegIrqStatus, 1);
    cpl_collect(3, records);
    wr(RegIrqStatus, 1);
    rd_expect(RegIrqStatus, 0);

    wr(RegCoalTimer, 100);
    put_desc(0, decode_desc(32'h0000_0004, 40, 200));
    wr(ring_reg(0, RingRegTail), ring_tail[0]);
    rise = 0;
    for (int i = 0; i < 2000 && !irq; i++) begin
      @(posedge clk);
      if (dut.cpl_tail != SlotW'(cpl_head)) rise++;
    end
    if (!irq) fail("no interrupt from the timer");
    else if (rise < 100 || rise > 104) fail($sformatf("timer interrupt after %0d cycles", rise));
    cpl_collect(1, records);
    wr(RegIrqStatus, 1);

    // a CPL_HEAD write restarts the timer
    wr(RegCoalTimer, 200);
    put_desc(0, decode_desc(32'h0000_0006, 40, 200));
    put_desc(0, decode_desc(32'h0000_0007, 40, 200));
    wr(ring_reg(0, RingRegTail), ring_tail[0]);
    for (int i = 0; i < 2000 && dut.cpl_tail == SlotW'(cpl_head); i++) @(posedge clk);
    repeat (120) @(posedge clk);
    if (irq) fail("timer interrupt before COAL_TIMER cycles");
    wr(RegCplHead, cpl_head + 1);
    rise = 0;
    for (int i = 0; i < 2000 && !irq; i++) begin
      @(posedge clk);
      rise++;
    end
    if (rise < 190 || rise > 210) begin
      fail($sformatf("timer interrupt %0d cycles after a CPL_HEAD write", rise));
    end
    cpl_collect(2, records);
    wr(RegIrqStatus, 1);
    wr(RegCoalTimer, 0);
    wr(RegIrqEnable, 0);
    wait_idle();
    test_end();
  endtask

  task automatic test_reset_traffic();
    gal_cpl_t records[$];
    test_begin("reset_traffic");
    cpl_setup(4);
    ring_setup(0, 4);
    for (int i = 0; i < 8; i++) begin
      put_desc(0, decode_desc(32'h0000_0400 | 32'(i), 40, 200));
    end
    wr(ring_reg(0, RingRegTail), ring_tail[0]);
    wr(ring_reg(0, RingRegCtrl), 1);
    wr(RegCtrl, 1);
    repeat (150) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (s_axil_awready || s_axil_arready || s_axil_wready || host_dma_rd_req_valid ||
        host_dma_wr_req_valid || host_srch_job_valid) begin
      fail("ready or valid high in reset");
    end
    read_queue.delete();
    write_req_queue.delete();
    write_beat_queue.delete();
    dec_queue.delete();
    enc_queue.delete();
    rst_n <= 1'b1;
    rd_expect(RegCtrl, 0);
    rd_expect(RegStatus, 32'h8);
    rd_expect(ring_reg(0, RingRegHead), 0);
    rd_expect(RegJobsDone, 0);
    mem.delete();
    cpl_setup(4);
    ring_setup(0, 4);
    put_desc(0, decode_desc(32'h0000_0155, 40, 200));
    wr(ring_reg(0, RingRegTail), ring_tail[0]);
    wr(ring_reg(0, RingRegCtrl), 1);
    wr(RegCtrl, 1);
    cpl_collect(1, records);
    expect_cpl(records[0], 0, 0, 32'h0000_0155, STATUS_OK, 5);
    wait_idle();
    test_end();
  endtask

  // random traffic on every ring, with bad descriptors, read errors and aborts
  typedef struct {
    int ring;
    int unsigned slot;
    int unsigned tag;
    gal_status_e expected;
    bit may_abort;
  } pending_t;

  task automatic test_random_traffic();
    pending_t pending[$];
    int unsigned outstanding[RingCount];
    int unsigned submitted;
    int unsigned completed;
    int unsigned aborts;
    int unsigned idle_polls;
    int unsigned seen[gal_status_e];
    test_begin("random_traffic");
    cpl_setup(5);
    for (int r = 0; r < RingCount; r++) begin
      ring_setup(r, 3);
      outstanding[r] = 0;
      wr(ring_reg(r, RingRegCtrl), 1);
    end
    wr(RegCtrl, 1);
    submitted = 0;
    completed = 0;
    aborts = 0;
    idle_polls = 0;
    while (completed < 120 && idle_polls < 20000) begin
      int r;
      r = $urandom_range(RingCount - 1);
      if (submitted < 120 && outstanding[r] < (1 << ring_size_log2[r]) - 1 && $urandom_range(
              3
          ) == 0) begin
        gal_desc_t d;
        pending_t entry;
        longint unsigned address;
        int unsigned kind;
        kind = $urandom_range(9);
        if (kind < 5) begin
          d = decode_desc(0, 1 + $urandom_range(139), 25 + $urandom_range(2000));
        end else if (kind < 8) begin
          d = encode_desc(0, 12 + $urandom_range(1694), 21 + $urandom_range(9000));
        end else begin
          d = search_desc(0);
          d.cce_count = 16'($urandom_range(300));
        end
        d.tag = {16'(submitted + 1), 8'($urandom_range(12)), 4'h0, 4'($urandom_range(15))};
        entry.ring = r;
        entry.slot = ring_tail[r];
        entry.tag = d.tag;
        entry.expected = spec_valid(d) ? STATUS_OK : STATUS_BAD_DESC;
        entry.may_abort = 1'b0;
        address = ring_base_addr[r] + 64'(64 * ring_tail[r]);
        foreach (read_error_addr[i]) begin
          if (read_error_addr[i] == address) read_error_addr.delete(i);
        end
        if ($urandom_range(15) == 0) begin
          read_error_addr.push_back(address);
          entry.expected = STATUS_DESC_FETCH;
        end
        put_desc(r, d);
        pending.push_back(entry);
        outstanding[r]++;
        submitted++;
        wr(ring_reg(r, RingRegTail), ring_tail[r]);
      end
      if (aborts < 4 && $urandom_range(60) == 0) begin
        foreach (pending[i]) begin
          if (pending[i].ring == r) pending[i].may_abort = 1'b1;
        end
        wr(ring_reg(r, RingRegCtrl), 3);
        aborts++;
      end
      begin
        gal_cpl_t record;
        record = cpl_entry(cpl_head);
        if (record.phase == expected_phase) begin
          int found;
          found = -1;
          foreach (pending[i]) begin
            if (found < 0 && pending[i].ring == int'(record.ring) &&
                pending[i].slot == int'(record.slot)) begin
              found = i;
            end
          end
          if (found < 0) begin
            fail($sformatf(
                 "completion for ring %0d slot %0d matches nothing outstanding",
                 record.ring,
                 record.slot
                 ));
          end else begin
            pending_t entry;
            entry = pending[found];
            if (record.status == STATUS_ABORTED && entry.may_abort) begin
              if (record.tag != 0 && record.tag != entry.tag)
                fail("aborted record with a wrong tag");
            end else if (record.status != entry.expected || record.tag != entry.tag ||
                         (entry.expected == STATUS_OK &&
                          record.hit_count != HitCountW'(entry.tag[3:0]))) begin
              fail($sformatf(
                   "ring %0d slot %0d tag 0x%08x: status %0d tag 0x%08x hits %0d",
                   entry.ring,
                   entry.slot,
                   entry.tag,
                   record.status,
                   record.tag,
                   record.hit_count
                   ));
            end
            pending.delete(found);
            outstanding[entry.ring]--;
          end
          completed++;
          seen[gal_status_e'(record.status)]++;
          cpl_head = (cpl_head + 1) % (1 << cpl_size_log2);
          if (cpl_head == 0) expected_phase = !expected_phase;
          wr(RegCplHead, cpl_head);
          idle_polls = 0;
        end else begin
          @(posedge clk);
          idle_polls++;
        end
      end
    end
    $display("%s: %0d jobs, %0d aborts, ok %0d bad %0d fetch %0d aborted %0d", test_name,
             completed, aborts, seen[STATUS_OK], seen[STATUS_BAD_DESC], seen[STATUS_DESC_FETCH],
             seen[STATUS_ABORTED]);
    if (completed != submitted || pending.size() != 0) begin
      fail($sformatf(
           "%0d submitted, %0d completed, %0d outstanding", submitted, completed, pending.size()));
    end
    wait_idle();
    test_end();
  endtask

  task automatic test_in_use();
    gal_cpl_t records[$];
    logic [31:0] data;
    logic [1:0] resp;
    test_begin("in_use_writes");
    cpl_setup(3);
    ring_setup(2, 3);
    put_desc(2, decode_desc(32'h0000_4001, 40, 200));
    put_desc(2, encode_desc(32'h0000_4002, 100, 400));
    wr(ring_reg(2, RingRegTail), ring_tail[2]);
    wr(ring_reg(2, RingRegCtrl), 1);
    wr_expect_resp(ring_reg(2, RingRegSize), 4, AXI_RESP_SLVERR);
    wr_expect_resp(ring_reg(2, RingRegBaseLo), 32'h0, AXI_RESP_SLVERR);
    rd_expect(ring_reg(2, RingRegSize), 3);
    wr(RegCtrl, 1);
    repeat (40) @(posedge clk);
    reg_read(RegStatus, data, resp);
    if (data[3:1] != 3'b011) fail($sformatf("STATUS 0x%x with both engines busy", data));
    rd_expect(ring_reg(2, RingRegStatus), 1);
    wr_expect_resp(RegCplSize, 4, AXI_RESP_SLVERR);
    wr_expect_resp(RegCplBaseHi, 1, AXI_RESP_SLVERR);
    rd_expect(RegCplSize, 3);
    rd_expect(RegCplBaseHi, 32'(CplBase[39:32]));
    cpl_collect(2, records);
    records.sort(x) with (x.slot);
    expect_cpl(records[0], 2, 0, 32'h0000_4001, STATUS_OK, 1);
    expect_cpl(records[1], 2, 1, 32'h0000_4002, STATUS_OK, 2);
    wait_idle();
    rd_expect(ring_reg(2, RingRegStatus), 0);
    wr(ring_reg(2, RingRegCtrl), 0);
    rd_expect(ring_reg(2, RingRegHead), 2);
    wr(ring_reg(2, RingRegSize), 4);
    rd_expect(ring_reg(2, RingRegHead), 0);
    rd_expect(ring_reg(2, RingRegTail), 0);
    wr(RegCplSize, 2);
    rd_expect(RegCplTail, 0);
    rd_expect(RegCplHead, 0);
    test_end();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    // a falling edge before the first clock applies the asynchronous reset
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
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

    reset_block();
    test_registers();
    reset_block();
    test_register_writes();
    reset_block();
    test_decode_flow();
    reset_block();
    test_validity();
    reset_block();
    test_fetch_error();
    reset_block();
    test_priority();
    reset_block();
    test_encoder_bypass();
    reset_block();
    test_abort();
    reset_block();
    test_fatal();
    reset_block();
    test_full_ring();
    reset_block();
    test_coalescing();
    reset_block();
    test_reset_traffic();
    reset_block();
    test_in_use();
    reset_block();
    test_random_traffic();
    $display("host tests ran %0d cycles", cycle);
    $finish;
  end

endmodule
