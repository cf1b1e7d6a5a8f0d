module gal_dma_tb;

  import gal_pkg::*;
  import gal_dma_tb_pkg::*;

  localparam int unsigned Clients = 3;
  localparam int unsigned WatchdogCycles = 400000;
  localparam beat_addr_t WriteBase = 64'h10_0000_0000 >> 4;
  localparam int unsigned GatherRateSlack = 4;
  localparam int unsigned GatherQueueSlack = 1;
  localparam int unsigned HostLatencyMax = 120;
  localparam int unsigned GatherEdge[11] = '{1, 15, 16, 17, 31, 33, 255, 256, 257, 8191, 8192};

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = !clk;

  // axi manager port
  logic             [  AxiIdW-1:0] m_axi_awid;
  logic             [AxiAddrW-1:0] m_axi_awaddr;
  logic             [ AxiLenW-1:0] m_axi_awlen;
  logic             [         2:0] m_axi_awsize;
  logic             [         1:0] m_axi_awburst;
  logic             [         3:0] m_axi_awcache;
  logic             [         2:0] m_axi_awprot;
  logic                            m_axi_awvalid;
  logic                            m_axi_awready;
  logic             [AxiDataW-1:0] m_axi_wdata;
  logic             [AxiStrbW-1:0] m_axi_wstrb;
  logic                            m_axi_wlast;
  logic                            m_axi_wvalid;
  logic                            m_axi_wready;
  logic             [  AxiIdW-1:0] m_axi_bid;
  logic             [         1:0] m_axi_bresp;
  logic                            m_axi_bvalid;
  logic                            m_axi_bready;
  logic             [  AxiIdW-1:0] m_axi_arid;
  logic             [AxiAddrW-1:0] m_axi_araddr;
  logic             [ AxiLenW-1:0] m_axi_arlen;
  logic             [         2:0] m_axi_arsize;
  logic             [         1:0] m_axi_arburst;
  logic             [         3:0] m_axi_arcache;
  logic             [         2:0] m_axi_arprot;
  logic                            m_axi_arvalid;
  logic                            m_axi_arready;
  logic             [  AxiIdW-1:0] m_axi_rid;
  logic             [AxiDataW-1:0] m_axi_rdata;
  logic             [         1:0] m_axi_rresp;
  logic                            m_axi_rlast;
  logic                            m_axi_rvalid;
  logic                            m_axi_rready;

  // client side
  logic             [ Clients-1:0] rd_req_valid;
  logic             [ Clients-1:0] rd_req_ready;
  gal_dma_req_t                    rd_req           [Clients];
  logic             [ Clients-1:0] rd_beat_valid;
  logic             [ Clients-1:0] rd_beat_ready;
  gal_dma_rd_beat_t                rd_beat          [Clients];
  logic                            gather_req_valid;
  logic                            gather_req_ready;
  gal_gather_req_t                 gather_req;
  logic                            llr_valid;
  logic                            llr_ready;
  gal_llr_beat_t                   llr;
  logic             [ Clients-1:0] wr_req_valid;
  logic             [ Clients-1:0] wr_req_ready;
  gal_dma_req_t                    wr_req           [Clients];
  logic             [ Clients-1:0] wr_beat_valid;
  logic             [ Clients-1:0] wr_beat_ready;
  gal_dma_wr_beat_t                wr_beat          [Clients];
  logic             [ Clients-1:0] wr_rsp_valid;
  logic             [ Clients-1:0] wr_rsp_ready;
  logic             [ Clients-1:0] wr_rsp_err;

  gal_dma u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .host_dma_rd_req_valid(rd_req_valid[0]),
      .dma_host_rd_req_ready(rd_req_ready[0]),
      .host_dma_rd_req(rd_req[0]),
      .dma_host_rd_beat_valid(rd_beat_valid[0]),
      .host_dma_rd_beat_ready(rd_beat_ready[0]),
      .dma_host_rd_beat(rd_beat[0]),
      .srch_dma_rd_req_valid(rd_req_valid[1]),
      .dma_srch_rd_req_ready(rd_req_ready[1]),
      .srch_dma_rd_req(rd_req[1]),
      .dma_srch_rd_beat_valid(rd_beat_valid[1]),
      .srch_dma_rd_beat_ready(rd_beat_ready[1]),
      .dma_srch_rd_beat(rd_beat[1]),
      .enc_dma_rd_req_valid(rd_req_valid[2]),
      .dma_enc_rd_req_ready(rd_req_ready[2]),
      .enc_dma_rd_req(rd_req[2]),
      .dma_enc_rd_beat_valid(rd_beat_valid[2]),
      .enc_dma_rd_beat_ready(rd_beat_ready[2]),
      .dma_enc_rd_beat(rd_beat[2]),
      .srch_dma_gather_req_valid(gather_req_valid),
      .dma_srch_gather_req_ready(gather_req_ready),
      .srch_dma_gather_req(gather_req),
      .dma_rrec_llr_valid(llr_valid),
      .rrec_dma_llr_ready(llr_ready),
      .dma_rrec_llr(llr),
      .host_dma_wr_req_valid(wr_req_valid[0]),
      .dma_host_wr_req_ready(wr_req_ready[0]),
      .host_dma_wr_req(wr_req[0]),
      .host_dma_wr_beat_valid(wr_beat_valid[0]),
      .dma_host_wr_beat_ready(wr_beat_ready[0]),
      .host_dma_wr_beat(wr_beat[0]),
      .dma_host_wr_rsp_valid(wr_rsp_valid[0]),
      .host_dma_wr_rsp_ready(wr_rsp_ready[0]),
      .dma_host_wr_rsp_err(wr_rsp_err[0]),
      .srch_dma_wr_req_valid(wr_req_valid[1]),
      .dma_srch_wr_req_ready(wr_req_ready[1]),
      .srch_dma_wr_req(wr_req[1]),
      .srch_dma_wr_beat_valid(wr_beat_valid[1]),
      .dma_srch_wr_beat_ready(wr_beat_ready[1]),
      .srch_dma_wr_beat(wr_beat[1]),
      .dma_srch_wr_rsp_valid(wr_rsp_valid[1]),
      .srch_dma_wr_rsp_ready(wr_rsp_ready[1]),
      .dma_srch_wr_rsp_err(wr_rsp_err[1]),
      .enc_dma_wr_req_valid(wr_req_valid[2]),
      .dma_enc_wr_req_ready(wr_req_ready[2]),
      .enc_dma_wr_req(wr_req[2]),
      .enc_dma_wr_beat_valid(wr_beat_valid[2]),
      .dma_enc_wr_beat_ready(wr_beat_ready[2]),
      .enc_dma_wr_beat(wr_beat[2]),
      .dma_enc_wr_rsp_valid(wr_rsp_valid[2]),
      .enc_dma_wr_rsp_ready(wr_rsp_ready[2]),
      .dma_enc_wr_rsp_err(wr_rsp_err[2])
  );

  gal_dma_tb_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // client knobs
  int unsigned rd_valid_pct[Clients] = '{100, 100, 100};
  int unsigned rd_ready_pct[Clients] = '{100, 100, 100};
  int unsigned wr_valid_pct[Clients] = '{100, 100, 100};
  int unsigned wr_beat_pct[Clients] = '{100, 100, 100};
  int unsigned wr_rsp_pct[Clients] = '{100, 100, 100};
  int unsigned gather_valid_pct = 100;
  int unsigned llr_ready_pct = 100;

  // client queues
  gal_dma_req_t rd_pending[Clients][$];
  gal_dma_rd_beat_t rd_expect[Clients][$];
  gal_gather_req_t gather_pending[$];
  gal_llr_beat_t llr_expect[$];
  gal_dma_req_t wr_pending[Clients][$];
  gal_dma_wr_beat_t wr_supply[Clients][$];
  logic wr_expect[Clients][$];
  beat_data_t image[beat_addr_t];

  // results
  string mode_name[2] = '{"cce", "contiguous"};
  int errors;
  longint unsigned rd_checked;
  longint unsigned wr_checked;
  longint unsigned image_checked;
  longint unsigned cycle;
  longint unsigned llr_first_cycle;
  longint unsigned llr_last_cycle;
  longint unsigned llr_beats;
  int unsigned llr_request_beat;
  longint unsigned host_wr_issue_cycle[$];
  longint unsigned host_wr_latency_max;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // read clients
  for (genvar client = 0; client < Clients; client++) begin : g_rd_client
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_req_valid[client]  <= 1'b0;
        rd_beat_ready[client] <= 1'b0;
      end else begin
        if (rd_req_valid[client] && rd_req_ready[client]) begin
          void'(rd_pending[client].pop_front());
        end
        if (!rd_req_valid[client] || rd_req_ready[client]) begin
          if (rd_pending[client].size() != 0 && chance(rd_valid_pct[client])) begin
            rd_req_valid[client] <= 1'b1;
            rd_req[client] <= rd_pending[client][0];
          end else begin
            rd_req_valid[client] <= 1'b0;
            rd_req[client] <= 'x;
          end
        end

        if (rd_beat_valid[client] && rd_beat_ready[client]) begin
          if (rd_expect[client].size() == 0) begin
            fail($sformatf("read client %0d got an unexpected beat", client));
          end else begin
            gal_dma_rd_beat_t expect_beat;
            expect_beat = rd_expect[client].pop_front();
            rd_checked++;
            if (rd_beat[client] !== expect_beat) begin
              fail($sformatf(
                   "read client %0d beat data %h last %0b err %0b, expected %h %0b %0b",
                   client,
                   rd_beat[client].data,
                   rd_beat[client].last,
                   rd_beat[client].err,
                   expect_beat.data,
                   expect_beat.last,
                   expect_beat.err
                   ));
            end
          end
        end
        rd_beat_ready[client] <= chance(rd_ready_pct[client]);
      end
    end
  end

  // gather client
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_req_valid <= 1'b0;
      llr_ready <= 1'b0;
    end else begin
      if (gather_req_valid && gather_req_ready) begin
        void'(gather_pending.pop_front());
      end
      if (!gather_req_valid || gather_req_ready) begin
        if (gather_pending.size() != 0 && chance(gather_valid_pct)) begin
          gather_req_valid <= 1'b1;
          gather_req <= gather_pending[0];
        end else begin
          gather_req_valid <= 1'b0;
          gather_req <= 'x;
        end
      end

      if (llr_valid && llr_ready) begin
        if (llr_beats == 0) begin
          llr_first_cycle = cycle;
        end
        llr_last_cycle = cycle;
        llr_beats++;
        if (llr_expect.size() == 0) begin
          fail("gather produced an unexpected beat");
        end else begin
          gal_llr_beat_t expect_beat;
          expect_beat = llr_expect.pop_front();
          if (llr.count !== expect_beat.count || llr.last !== expect_beat.last ||
              llr.err !== expect_beat.err) begin
            fail($sformatf(
                 "gather beat %0d of its request: count %0d last %0b err %0b, expected %0d %0b %0b",
                 llr_request_beat,
                 llr.count,
                 llr.last,
                 llr.err,
                 expect_beat.count,
                 expect_beat.last,
                 expect_beat.err
                 ));
          end
          for (int lane = 0; lane < GatherLanes; lane++) begin
            if (lane < int'(expect_beat.count) && llr.llr[lane] !== expect_beat.llr[lane]) begin
              fail($sformatf(
                   "gather lane %0d is %h, expected %h", lane, llr.llr[lane], expect_beat.llr[lane]
                   ));
            end
          end
        end
        llr_request_beat = llr.last ? 0 : llr_request_beat + 1;
      end
      llr_ready <= chance(llr_ready_pct);
    end
  end

  // write clients
  for (genvar client = 0; client < Clients; client++) begin : g_wr_client
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_req_valid[client]  <= 1'b0;
        wr_beat_valid[client] <= 1'b0;
        wr_rsp_ready[client]  <= 1'b0;
      end else begin
        if (wr_req_valid[client] && wr_req_ready[client]) begin
          void'(wr_pending[client].pop_front());
          if (client == DMA_WR_HOST) begin
            host_wr_issue_cycle.push_back(cycle);
          end
        end
        if (!wr_req_valid[client] || wr_req_ready[client]) begin
          if (wr_pending[client].size() != 0 && chance(wr_valid_pct[client])) begin
            wr_req_valid[client] <= 1'b1;
            wr_req[client] <= wr_pending[client][0];
          end else begin
            wr_req_valid[client] <= 1'b0;
            wr_req[client] <= 'x;
          end
        end

        if (wr_beat_valid[client] && wr_beat_ready[client]) begin
          void'(wr_supply[client].pop_front());
        end
        if (!wr_beat_valid[client] || wr_beat_ready[client]) begin
          if (wr_supply[client].size() != 0 && chance(wr_beat_pct[client])) begin
            wr_beat_valid[client] <= 1'b1;
            wr_beat[client] <= wr_supply[client][0];
          end else begin
            wr_beat_valid[client] <= 1'b0;
            wr_beat[client] <= 'x;
          end
        end

        if (wr_rsp_valid[client] && wr_rsp_ready[client]) begin
          if (wr_expect[client].size() == 0) begin
            fail($sformatf("write client %0d got an unexpected response", client));
          end else begin
            logic expect_err;
            expect_err = wr_expect[client].pop_front();
            wr_checked++;
            if (wr_rsp_err[client] !== expect_err) begin
              fail($sformatf(
                   "write client %0d response err %0b, expected %0b",
                   client,
                   wr_rsp_err[client],
                   expect_err
                   ));
            end
          end
          if (client == DMA_WR_HOST && host_wr_issue_cycle.size() != 0) begin
            longint unsigned latency;
            latency = cycle - host_wr_issue_cycle.pop_front();
            if (latency > host_wr_latency_max) begin
              host_wr_latency_max = latency;
            end
          end
        end
        wr_rsp_ready[client] <= chance(wr_rsp_pct[client]);
      end
    end
  end

  // request builders
  function automatic void read(input int client, input beat_addr_t beat_addr,
                               input int unsigned beats);
    gal_dma_req_t req;
    req.addr  = AxiAddrW'(beat_addr << 4);
    req.beats = DmaReqBeatsW'(beats);
    rd_pending[client].push_back(req);
    for (int unsigned beat = 0; beat < beats; beat++) begin
      gal_dma_rd_beat_t expect_beat;
      expect_beat.data = read_beat(beat_addr + beat);
      expect_beat.last = beat == beats - 1;
      expect_beat.err  = is_error(resp_of(beat_addr + beat));
      rd_expect[client].push_back(expect_beat);
    end
  endfunction

  function automatic void gather(input beat_addr_t beat_addr, input bit cce_mode,
                                 input int unsigned llr_count);
    gal_gather_req_t req;
    gal_llr_beat_t expect_beat;
    int unsigned lane;
    req.addr = AxiAddrW'(beat_addr << 4);
    req.cce_mode = cce_mode;
    req.llr_count = EW'(llr_count);
    gather_pending.push_back(req);
    lane = 0;
    expect_beat = '0;
    for (int unsigned index = 0; index < llr_count; index++) begin
      longint unsigned byte_addr;
      beat_data_t data;
      if (cce_mode) begin
        byte_addr = (beat_addr << 4) + (index / CceLlrs) * CceBytes + (index % CceLlrs);
      end else begin
        byte_addr = (beat_addr << 4) + index;
      end
      data = read_beat(byte_addr >> 4);
      expect_beat.llr[lane] = data[(byte_addr%16)*8+:ChLlrW];
      expect_beat.err = expect_beat.err || is_error(resp_of(byte_addr >> 4));
      lane++;
      if (lane == GatherLanes || index == llr_count - 1) begin
        expect_beat.count = GatherLaneIdxW'(lane);
        expect_beat.last  = index == llr_count - 1;
        llr_expect.push_back(expect_beat);
        expect_beat = '0;
        lane = 0;
      end
    end
  endfunction

  function automatic void write(input int client, input beat_addr_t beat_addr,
                                input int unsigned beats, input bit partial_strobes);
    gal_dma_req_t req;
    logic err;
    req.addr  = AxiAddrW'(beat_addr << 4);
    req.beats = DmaReqBeatsW'(beats);
    wr_pending[client].push_back(req);
    err = 1'b0;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      gal_dma_wr_beat_t supply_beat;
      beat_data_t merged;
      for (int word = 0; word < AxiDataW / 32; word++) begin
        supply_beat.data[word*32+:32] = $urandom;
      end
      supply_beat.strb = partial_strobes ? AxiStrbW'($urandom) : '1;
      supply_beat.last = beat == beats - 1;
      wr_supply[client].push_back(supply_beat);
      if (is_error(resp_of(beat_addr + beat))) begin
        err = 1'b1;
      end else begin
        merged = image.exists(beat_addr + beat) ? image[beat_addr+beat] :
            read_beat(beat_addr + beat);
        for (int lane = 0; lane < AxiStrbW; lane++) begin
          if (supply_beat.strb[lane]) begin
            merged[lane*8+:8] = supply_beat.data[lane*8+:8];
          end
        end
        image[beat_addr+beat] = merged;
      end
    end
    wr_expect[client].push_back(err);
  endfunction

  function automatic void inject(input beat_addr_t beat_addr, input logic [1:0] resp);
    fault[beat_addr] = resp;
  endfunction

  function automatic bit drained();
    bit empty;
    empty = gather_pending.size() == 0 && llr_expect.size() == 0;
    for (int client = 0; client < Clients; client++) begin
      empty = empty && rd_pending[client].size() == 0 && rd_expect[client].size() == 0 &&
          wr_pending[client].size() == 0 && wr_supply[client].size() == 0 &&
          wr_expect[client].size() == 0;
    end
    return empty;
  endfunction

  function automatic void clear_clients();
    gather_pending.delete();
    llr_expect.delete();
    for (int client = 0; client < Clients; client++) begin
      rd_pending[client].delete();
      rd_expect[client].delete();
      wr_pending[client].delete();
      wr_supply[client].delete();
      wr_expect[client].delete();
    end
    host_wr_issue_cycle.delete();
  endfunction

  task automatic wait_drained(input string what);
    longint unsigned start;
    start = cycle;
    while (!drained()) begin
      @(posedge clk);
      if (cycle - start > WatchdogCycles) begin
        fail($sformatf("watchdog: %s did not drain in %0d cycles", what, WatchdogCycles));
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic void check_image();
    foreach (image[beat_addr]) begin
      image_checked++;
      if (read_beat(beat_addr) !== image[beat_addr]) begin
        fail($sformatf(
             "memory beat %h is %h, expected %h", beat_addr, read_beat(beat_addr), image[beat_addr]
             ));
      end
    end
  endfunction

  task automatic reset_for(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // random traffic
  function automatic beat_addr_t read_addr();
    return beat_addr_t'($urandom % (1 << 20));
  endfunction

  function automatic void random_reads(input int count, input int unsigned max_beats);
    for (int index = 0; index < count; index++) begin
      read($urandom % Clients, read_addr(), between(1, max_beats));
    end
  endfunction

  function automatic void random_gathers(input int count);
    for (int index = 0; index < count; index++) begin
      if (chance(50)) begin
        gather(read_addr() & ~beat_addr_t'(7), 1'b1, CceLlrs * between(1, 16));
      end else begin
        gather(read_addr(), 1'b0, between(1, EMax));
      end
    end
  endfunction

  beat_addr_t write_next = WriteBase;

  function automatic void random_writes(input int count, input int unsigned max_beats);
    for (int index = 0; index < count; index++) begin
      int unsigned beats;
      beats = between(1, max_beats);
      write_next = write_next + beat_addr_t'($urandom % 40);
      write($urandom % Clients, write_next, beats, chance(30));
      write_next = write_next + beats;
    end
  endfunction

  function automatic void random_faults(input beat_addr_t base, input int unsigned span,
                                        input int count);
    for (int index = 0; index < count; index++) begin
      inject(base + ($urandom % span), chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
    end
  endfunction

  function automatic void memory_random(input bit interleave);
    u_mem.latency_min  = 1;
    u_mem.latency_max  = 60;
    u_mem.ar_ready_pct = 60;
    u_mem.aw_ready_pct = 60;
    u_mem.w_ready_pct  = 70;
    u_mem.r_valid_pct  = 75;
    u_mem.b_valid_pct  = 60;
    u_mem.interleave   = interleave;
  endfunction

  function automatic void clients_random();
    for (int client = 0; client < Clients; client++) begin
      rd_valid_pct[client] = between(30, 100);
      rd_ready_pct[client] = between(30, 100);
      wr_valid_pct[client] = between(30, 100);
      wr_beat_pct[client]  = between(30, 100);
      wr_rsp_pct[client]   = between(30, 100);
    end
    gather_valid_pct = between(30, 100);
    llr_ready_pct = between(30, 100);
  endfunction

  // tests
  task automatic test_directed();
    read(DMA_RD_HOST, 64'h100, 4);
    read(DMA_RD_SRCH, 64'h207, 1);
    read(DMA_RD_ENC, 64'h30a, 17);
    read(DMA_RD_HOST, 64'h3ff, 33);
    gather(64'h800, 1'b1, CceLlrs);
    gather(64'h903, 1'b0, 16);
    gather(64'h905, 1'b0, 17);
    gather(64'h910, 1'b1, CceLlrs * 3);
    write(DMA_WR_HOST, WriteBase, 1, 1'b0);
    write(DMA_WR_SRCH, WriteBase + 64'h10, 2, 1'b0);
    write(DMA_WR_ENC, WriteBase + 64'h2e, 20, 1'b1);
    wait_drained("directed traffic");
    check_image();
  endtask

  task automatic test_outstanding();
    memory_random(1'b1);
    u_mem.ar_ready_pct = 100;
    u_mem.r_valid_pct  = 90;
    u_mem.latency_min  = 40;
    u_mem.latency_max  = 120;
    random_reads(300, 64);
    random_gathers(12);
    wait_drained("interleaved reads");
    if (u_mem.in_flight_max != AxiReadsMax) begin
      fail($sformatf(
           "at most %0d reads were in flight, expected %0d", u_mem.in_flight_max, AxiReadsMax));
    end
    if (u_mem.r_switches == 0) begin
      fail("read data of different ids never interleaved");
    end
  endtask

  task automatic test_page();
    memory_random(1'b1);
    for (int index = 0; index < 60; index++) begin
      beat_addr_t page_end;
      page_end = beat_addr_t'(index + 1) << 9;
      read($urandom % Clients, page_end - between(1, 40), between(1, 1023));
      write($urandom % Clients, WriteBase + page_end - between(1, 40), between(1, 300), 1'b0);
    end
    gather((beat_addr_t'(300) << 8) - 3, 1'b0, EMax);
    wait_drained("4 KB splits");
    check_image();
  endtask

  task automatic test_gather();
    memory_random(1'b1);
    llr_ready_pct = 60;
    for (int blocks = 1; blocks <= 16; blocks++) begin
      gather(read_addr() & ~beat_addr_t'(7), 1'b1, CceLlrs * blocks);
    end
    foreach (GatherEdge[index]) begin
      gather(read_addr(), 1'b0, GatherEdge[index]);
    end
    gather(read_addr() & ~beat_addr_t'(7), 1'b1, 50);
    gather(read_addr() & ~beat_addr_t'(7), 1'b1, CceLlrs * 3 + 100);
    random_gathers(30);
    wait_drained("gather");
  endtask

  // with data returned in order, one llr beat leaves per read beat
  task automatic test_gather_rate();
    int unsigned in_beats;
    longint unsigned span;
    u_mem.in_order = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      llr_beats = 0;
      if (pass == 0) begin
        gather(64'h4000, 1'b1, CceLlrs * 16);
        in_beats = 16 * 7;
      end else begin
        gather(64'h5000, 1'b0, EMax);
        in_beats = EMax / GatherLanes;
      end
      wait_drained("gather rate");
      span = llr_last_cycle - llr_first_cycle + 1;
      $display("gather %s: %0d output beats in %0d cycles from %0d read beats", mode_name[pass],
               llr_beats, span, in_beats);
      if (span > in_beats + GatherRateSlack) begin
        fail($sformatf("gather took %0d cycles for %0d read beats", span, in_beats));
      end
    end
  endtask

  // output span of a long gather against a fixed read latency, printed for the record
  task automatic test_gather_latency();
    int unsigned latency[5] = '{1, 20, 40, 60, 100};
    u_mem.in_order = 1'b1;
    foreach (latency[index]) begin
      u_mem.latency_min = latency[index];
      u_mem.latency_max = latency[index];
      for (int pass = 0; pass < 2; pass++) begin
        llr_beats = 0;
        if (pass == 0) begin
          gather(64'h4000, 1'b1, CceLlrs * 16);
        end else begin
          gather(64'h5000, 1'b0, EMax);
        end
        wait_drained("gather at a fixed latency");
        $display("gather %s at read latency %0d: %0d output beats in %0d cycles", mode_name[pass],
                 latency[index], llr_beats, llr_last_cycle - llr_first_cycle + 1);
      end
    end
  endtask

  // three gathers queued back to back, alone and beside descriptor reads, stream at the rate of
  // the read channel with no gap between gathers
  task automatic test_gather_queue();
    u_mem.in_order = 1'b1;
    for (int pass = 0; pass < 4; pass++) begin
      int unsigned blocks;
      int unsigned read_beats;
      longint unsigned span;
      blocks = (pass % 2 == 0) ? 4 : 1;
      read_beats = 3 * blocks * ((CceLlrs + GatherLanes - 1) / GatherLanes);
      llr_beats = 0;
      for (int index = 0; index < 3; index++) begin
        gather(64'h4000 + beat_addr_t'(index) * 64'h100, 1'b1, CceLlrs * blocks);
      end
      if (pass >= 2) begin
        for (int index = 0; index < 6; index++) begin
          read(DMA_RD_HOST, 64'h9000 + beat_addr_t'(index) * 4, DescBeats);
        end
        read_beats += 6 * DescBeats;
      end
      wait_drained("gathers back to back");
      span = llr_last_cycle - llr_first_cycle + 1;
      $display("gather queue of 3 x %0d blocks, %0d descriptor reads: %0d beats in %0d cycles",
               blocks, (pass >= 2) ? 6 : 0, llr_beats, span);
      $display("gather queue read beats: %0d", read_beats);
      if (span > read_beats + ((pass >= 2) ? GatherRateSlack : GatherQueueSlack)) begin
        fail($sformatf("gathers back to back took %0d cycles for %0d read beats", span,
                       read_beats));
      end
    end
  endtask

  // one large gather alone fills every read id, whatever the latency
  task automatic test_in_flight();
    int unsigned latency[3] = '{0, 40, 100};
    u_mem.in_order = 1'b1;
    foreach (latency[index]) begin
      u_mem.latency_min = latency[index];
      u_mem.latency_max = latency[index];
      for (int pass = 0; pass < 2; pass++) begin
        longint unsigned start;
        llr_beats = 0;
        u_mem.in_flight_max = 0;
        start = cycle;
        if (pass == 0) begin
          gather(64'h4000, 1'b1, CceLlrs * 16);
        end else begin
          gather(64'h5000, 1'b0, EMax);
        end
        wait_drained("gather for reads in flight");
        $display(
            "gather %s at read latency %0d: %0d reads in flight, %0d output beats in %0d cycles",
            mode_name[pass], latency[index], u_mem.in_flight_max, llr_beats,
            llr_last_cycle - llr_first_cycle + 1);
        if (u_mem.in_flight_max != AxiReadsMax) begin
          fail($sformatf(
               "gather %s at read latency %0d had %0d reads in flight, expected %0d",
               mode_name[pass],
               latency[index],
               u_mem.in_flight_max,
               AxiReadsMax
               ));
        end
      end
    end
  endtask

  // the gather stops taking beats while every other client finishes its reads
  task automatic test_stall_gather();
    memory_random(1'b1);
    llr_ready_pct = 0;
    gather(read_addr(), 1'b0, EMax);
    gather(read_addr() & ~beat_addr_t'(7), 1'b1, CceLlrs * 16);
    repeat (400) @(posedge clk);
    for (int index = 0; index < 60; index++) begin
      read(index % Clients, read_addr(), between(1, 64));
    end
    random_writes(20, 32);
    begin
      longint unsigned start;
      bit pending;
      start = cycle;
      do begin
        @(posedge clk);
        pending = 1'b0;
        for (int client = 0; client < Clients; client++) begin
          pending = pending || rd_expect[client].size() != 0 || wr_expect[client].size() != 0;
        end
        if (cycle - start > WatchdogCycles) begin
          fail("read clients blocked behind a stalled gather");
          break;
        end
      end while (pending);
    end
    llr_ready_pct = 100;
    wait_drained("stalled gather released");
    check_image();
  endtask

  // an error response is reported to the client that owns the beat and to no other. every round
  // gets its own regions, as a fault injected later must not land in a read already queued.
  task automatic test_error_clients();
    localparam beat_addr_t CleanBase = beat_addr_t'(1) << 21;
    memory_random(1'b1);
    clients_random();
    for (int round = 0; round < 8; round++) begin
      beat_addr_t region;
      region = beat_addr_t'(round) << 16;
      for (int client = 0; client < Clients; client++) begin
        beat_addr_t  base;
        int unsigned beats;
        base  = region + (beat_addr_t'(client) << 12) + beat_addr_t'(between(0, 100));
        beats = between(1, 40);
        inject(base + between(0, beats - 1), chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
        read(client, base, beats);
        read(client, CleanBase + read_addr(), between(1, 40));
      end
      begin
        beat_addr_t base;
        base = region + (beat_addr_t'(Clients) << 12);
        inject(base + 8 * between(0, 3) + between(0, 6), AXI_RESP_SLVERR);
        gather(base, 1'b1, CceLlrs * 4);
        base = region + (beat_addr_t'(Clients + 1) << 12) + beat_addr_t'(between(0, 100));
        inject(base + between(0, 60), AXI_RESP_DECERR);
        gather(base, 1'b0, 1024);
      end
    end
    wait_drained("reads with an error per client");
  endtask

  task automatic test_read_errors();
    memory_random(1'b1);
    random_faults(0, 1 << 20, 20000);
    random_reads(150, 48);
    random_gathers(20);
    wait_drained("reads with errors");
  endtask

  task automatic test_write_errors();
    memory_random(1'b0);
    clients_random();
    random_faults(WriteBase, 8000, 300);
    random_writes(200, 40);
    wait_drained("writes with errors");
    check_image();
  endtask

  task automatic test_random();
    memory_random(1'b1);
    clients_random();
    random_faults(0, 1 << 20, 5000);
    random_faults(WriteBase, 20000, 100);
    random_reads(200, 80);
    random_gathers(15);
    random_writes(150, 80);
    wait_drained("random traffic");
    check_image();
  endtask

  task automatic test_reset();
    memory_random(1'b1);
    clients_random();
    for (int round = 0; round < 4; round++) begin
      random_reads(60, 64);
      random_gathers(4);
      random_writes(40, 64);
      repeat (between(50, 2000)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      clear_clients();
      image.delete();
      repeat (between(1, 6)) @(negedge clk);
      read(DMA_RD_HOST, read_addr(), 4);
      read(DMA_RD_SRCH, read_addr(), 9);
      read(DMA_RD_ENC, read_addr(), 20);
      gather(read_addr() & ~beat_addr_t'(7), 1'b1, CceLlrs * 2);
      write_next = write_next + 64'h1000;
      random_writes(3, 20);
      rst_n = 1'b1;
      wait_drained("traffic after reset");
      check_image();
    end
  endtask

  // a client that stops taking beats must not hold up the others
  task automatic test_stall();
    memory_random(1'b1);
    rd_ready_pct[DMA_RD_ENC] = 0;
    for (int index = 0; index < 6; index++) begin
      read(DMA_RD_ENC, read_addr(), 200);
    end
    for (int index = 0; index < 80; index++) begin
      read(index % 2, read_addr(), between(1, 64));
    end
    random_gathers(8);
    gather(read_addr() & ~beat_addr_t'(7), 1'b1, CceLlrs * 16);
    gather(read_addr(), 1'b0, EMax);
    random_writes(20, 32);
    begin
      longint unsigned start;
      start = cycle;
      while (rd_expect[DMA_RD_HOST].size() != 0 || rd_expect[DMA_RD_SRCH].size() != 0 ||
             llr_expect.size() != 0) begin
        @(posedge clk);
        if (cycle - start > WatchdogCycles) begin
          fail("other read clients blocked behind a stalled client");
          break;
        end
      end
    end
    rd_ready_pct[DMA_RD_ENC] = 100;
    wait_drained("stalled client released");
    check_image();
  endtask

  // completions of the host keep flowing while codewords stream
  task automatic test_fairness();
    u_mem.latency_min = 1;
    u_mem.latency_max = 8;
    for (int index = 0; index < 12; index++) begin
      write(DMA_WR_ENC, WriteBase + beat_addr_t'(index) * 1024, 1023, 1'b0);
      write(DMA_WR_SRCH, WriteBase + 64'h10_0000 + beat_addr_t'(index) * 64, 2, 1'b0);
    end
    fork
      begin
        for (int index = 0; index < 40; index++) begin
          repeat (between(20, 200)) @(posedge clk);
          write(DMA_WR_HOST, WriteBase + 64'h20_0000 + beat_addr_t'(index), 1, 1'b0);
        end
      end
    join
    wait_drained("host completions beside codewords");
    check_image();
    $display("host completion write latency, worst: %0d cycles", host_wr_latency_max);
    if (host_wr_latency_max > HostLatencyMax) begin
      fail($sformatf("host write waited %0d cycles behind codeword writes", host_wr_latency_max));
    end
  endtask

  initial begin
    string name;
    int unsigned seed;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) begin
      name = "directed";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    salt = salt ^ longint'(seed);

    reset_for(5);
    case (name)
      "directed": test_directed();
      "outstanding": test_outstanding();
      "page": test_page();
      "gather": test_gather();
      "gather_rate": test_gather_rate();
      "gather_latency": test_gather_latency();
      "gather_queue": test_gather_queue();
      "in_flight": test_in_flight();
      "stall_gather": test_stall_gather();
      "error_clients": test_error_clients();
      "read_errors": test_read_errors();
      "write_errors": test_write_errors();
      "random": test_random();
      "reset": test_reset();
      "stall": test_stall();
      "fairness": test_fairness();
      default: fail($sformatf("no test %s", name));
    endcase

    $display("checked %0d read beats, %0d llr beats, %0d write responses, %0d memory beats",
             rd_checked, llr_beats, wr_checked, image_checked);
    if (rd_checked + llr_beats + wr_checked == 0) begin
      fail("no traffic was checked");
    end
    if (errors == 0) begin
      $display("TEST dma_%s PASS", name);
    end else begin
      $display("TEST dma_%s FAIL (%0d errors)", name, errors);
    end
    $finish;
  end

endmodule
