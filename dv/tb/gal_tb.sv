`timescale 1ns / 1ps

module gal_tb;

  import gal_pkg::*;
  import gal_tb_pkg::*;

`include "gal_model_dpi.svh"

  // register map
  localparam logic [11:0] OffsetId = 12'h000;
  localparam logic [11:0] OffsetBuild = 12'h004;
  localparam logic [11:0] OffsetCtrl = 12'h008;
  localparam logic [11:0] OffsetStatus = 12'h00C;
  localparam logic [11:0] OffsetIrqStatus = 12'h010;
  localparam logic [11:0] OffsetIrqEnable = 12'h014;
  localparam logic [11:0] OffsetCoalCount = 12'h018;
  localparam logic [11:0] OffsetCoalTimer = 12'h01C;
  localparam logic [11:0] OffsetCplBaseLo = 12'h020;
  localparam logic [11:0] OffsetCplBaseHi = 12'h024;
  localparam logic [11:0] OffsetCplSize = 12'h028;
  localparam logic [11:0] OffsetCplHead = 12'h02C;
  localparam logic [11:0] OffsetCplTail = 12'h030;
  localparam logic [11:0] OffsetJobsDone = 12'h034;
  localparam logic [11:0] OffsetRingBaseLo = 12'h100;
  localparam logic [11:0] OffsetRingBaseHi = 12'h104;
  localparam logic [11:0] OffsetRingSize = 12'h108;
  localparam logic [11:0] OffsetRingHead = 12'h10C;
  localparam logic [11:0] OffsetRingTail = 12'h110;
  localparam logic [11:0] OffsetRingCtrl = 12'h114;
  localparam logic [11:0] OffsetRingStatus = 12'h118;
  localparam int unsigned RingStride = 32'h20;

  localparam logic [31:0] IdValue = 32'h4741_4C53;

  localparam int unsigned StatusFatal = 0;
  localparam int unsigned StatusDecBusy = 1;
  localparam int unsigned StatusIdle = 3;

  localparam int unsigned ExpectAny = 32'hFFFF_FFFF;

  // clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #0.8335 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // register port
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AxilAddrW-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [AxilDataW-1:0] s_axil_wdata;
  logic [AxilStrbW-1:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AxilAddrW-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [AxilDataW-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // memory port
  logic [AxiIdW-1:0] m_axi_awid;
  logic [AxiAddrW-1:0] m_axi_awaddr;
  logic [AxiLenW-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AxiDataW-1:0] m_axi_wdata;
  logic [AxiStrbW-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AxiIdW-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AxiIdW-1:0] m_axi_arid;
  logic [AxiAddrW-1:0] m_axi_araddr;
  logic [AxiLenW-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AxiIdW-1:0] m_axi_rid;
  logic [AxiDataW-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic irq;

  gal_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq)
  );

  gal_tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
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
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  gal_tb_axi_mon u_mon (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // port protocol
  gal_axi_chk u_axi_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  gal_axil_chk u_axil_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp)
  );

  gal_tb_cover u_cover (
      .clk  (clk),
      .rst_n(rst_n)
  );

`include "gal_tb_host.svh"
`include "gal_tb_decode.svh"
`include "gal_tb_decode_full.svh"
`include "gal_tb_engine.svh"
`include "gal_tb_demap.svh"
`include "gal_tb_search.svh"
`include "gal_tb_search_time.svh"
`include "gal_tb_threshold.svh"
`include "gal_tb_tests.svh"
`include "gal_tb_reset.svh"
`include "gal_tb_front_end.svh"
`include "gal_tb_enc_axi.svh"
`include "gal_tb_corner.svh"
`include "gal_tb_host_order.svh"
`include "gal_tb_engine2.svh"

  // watchdog
  longint unsigned watchdog_limit;
  string test_name;

  initial begin
    #1;
    wait (watchdog_limit != 0 && cycle > watchdog_limit);
    @(negedge clk);
    $display("[%0d] ERROR watchdog: test did not finish within %0d cycles", cycle,
             watchdog_limit);
    fork
      state_report();
      wait_cycles(5000);
    join_any
    $display("TEST %s FAIL", test_name);
    $finish;
  end

  initial begin
    int unsigned seed;
    longint unsigned limit;

    lite_idle();

    // a falling edge before the first clock so that the asynchronous reset acts at once
    rst_n = 1'b1;
    #0.1;
    rst_n = 1'b0;
    cycle = 0;
    service_on = 1'b0;
    service_busy = 1'b0;
    checks = 0;
    expect_next = 0;
    fork
      host_service();
    join_none
    watchdog_limit = 0;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "reg_access";
    end
    verbose = $test$plusargs("VERBOSE");
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end
    limit = 1_000_000;
    void'($value$plusargs("MAX_CYCLES=%d", limit));
    watchdog_limit = limit;

    run_test(test_name);

    if (checks == 0) begin
      fail("test ran no checks");
    end
    if (error_count == 0) begin
      $display("TEST %s PASS (%0d checks, %0d cycles)", test_name, checks, cycle);
    end else begin
      $display("TEST %s FAIL (%0d errors)", test_name, error_count);
    end
    $finish;
  end

endmodule
