module gal_dma
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [ AxiLenW-1:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [  AxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [ AxiLenW-1:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,

    input  logic             host_dma_rd_req_valid,
    output logic             dma_host_rd_req_ready,
    input  gal_dma_req_t     host_dma_rd_req,
    output logic             dma_host_rd_beat_valid,
    input  logic             host_dma_rd_beat_ready,
    output gal_dma_rd_beat_t dma_host_rd_beat,

    input  logic             srch_dma_rd_req_valid,
    output logic             dma_srch_rd_req_ready,
    input  gal_dma_req_t     srch_dma_rd_req,
    output logic             dma_srch_rd_beat_valid,
    input  logic             srch_dma_rd_beat_ready,
    output gal_dma_rd_beat_t dma_srch_rd_beat,

    input  logic             enc_dma_rd_req_valid,
    output logic             dma_enc_rd_req_ready,
    input  gal_dma_req_t     enc_dma_rd_req,
    output logic             dma_enc_rd_beat_valid,
    input  logic             enc_dma_rd_beat_ready,
    output gal_dma_rd_beat_t dma_enc_rd_beat,

    input  logic            srch_dma_gather_req_valid,
    output logic            dma_srch_gather_req_ready,
    input  gal_gather_req_t srch_dma_gather_req,
    output logic            dma_rrec_llr_valid,
    input  logic            rrec_dma_llr_ready,
    output gal_llr_beat_t   dma_rrec_llr,

    input  logic             host_dma_wr_req_valid,
    output logic             dma_host_wr_req_ready,
    input  gal_dma_req_t     host_dma_wr_req,
    input  logic             host_dma_wr_beat_valid,
    output logic             dma_host_wr_beat_ready,
    input  gal_dma_wr_beat_t host_dma_wr_beat,
    output logic             dma_host_wr_rsp_valid,
    input  logic             host_dma_wr_rsp_ready,
    output logic             dma_host_wr_rsp_err,

    input  logic             srch_dma_wr_req_valid,
    output logic             dma_srch_wr_req_ready,
    input  gal_dma_req_t     srch_dma_wr_req,
    input  logic             srch_dma_wr_beat_valid,
    output logic             dma_srch_wr_beat_ready,
    input  gal_dma_wr_beat_t srch_dma_wr_beat,
    output logic             dma_srch_wr_rsp_valid,
    input  logic             srch_dma_wr_rsp_ready,
    output logic             dma_srch_wr_rsp_err,

    input  logic             enc_dma_wr_req_valid,
    output logic             dma_enc_wr_req_ready,
    input  gal_dma_req_t     enc_dma_wr_req,
    input  logic             enc_dma_wr_beat_valid,
    output logic             dma_enc_wr_beat_ready,
    input  gal_dma_wr_beat_t enc_dma_wr_beat,
    output logic             dma_enc_wr_rsp_valid,
    input  logic             enc_dma_wr_rsp_ready,
    output logic             dma_enc_wr_rsp_err
);

  localparam logic [2:0] BeatSize = 3'($clog2(AxiBeatBytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  logic                                                      run_q;

  // read requests
  logic              [DMA_RD_GATHER-1:0]                     rd_req_valid;
  logic              [DMA_RD_GATHER-1:0]                     rd_req_ready;
  gal_dma_req_t      [DMA_RD_GATHER-1:0]                     rd_req;
  logic              [DmaRdChannels-1:0]                     rd_burst_valid;
  gal_dma_burst_t    [DmaRdChannels-1:0]                     rd_burst;
  logic              [DmaRdChannels-1:0]                     rd_burst_take;
  logic              [DmaRdChannels-1:0]                     rd_burst_part;
  logic              [DmaRdChannels-1:0]                     rd_out_valid;
  logic              [DmaRdChannels-1:0]                     rd_out_ready;
  gal_dma_buf_beat_t [DmaRdChannels-1:0]                     rd_out_beat;
  logic              [DMA_RD_GATHER-1:0][GatherLaneIdxW-1:0] unused_rd_out_lanes;

  // write requests
  logic              [ DmaWrClients-1:0]                     wr_req_valid;
  logic              [ DmaWrClients-1:0]                     wr_req_ready;
  gal_dma_req_t      [ DmaWrClients-1:0]                     wr_req;
  logic              [ DmaWrClients-1:0]                     wr_beat_valid;
  logic              [ DmaWrClients-1:0]                     wr_beat_ready;
  gal_dma_wr_beat_t  [ DmaWrClients-1:0]                     wr_beat;
  logic              [ DmaWrClients-1:0]                     wr_rsp_valid;
  logic              [ DmaWrClients-1:0]                     wr_rsp_ready;
  logic              [ DmaWrClients-1:0]                     wr_rsp_err;

  // ports open one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // read clients
  assign rd_req_valid[DMA_RD_HOST] = host_dma_rd_req_valid;
  assign rd_req_valid[DMA_RD_SRCH] = srch_dma_rd_req_valid;
  assign rd_req_valid[DMA_RD_ENC] = enc_dma_rd_req_valid;
  assign rd_req[DMA_RD_HOST] = host_dma_rd_req;
  assign rd_req[DMA_RD_SRCH] = srch_dma_rd_req;
  assign rd_req[DMA_RD_ENC] = enc_dma_rd_req;
  assign dma_host_rd_req_ready = rd_req_ready[DMA_RD_HOST];
  assign dma_srch_rd_req_ready = rd_req_ready[DMA_RD_SRCH];
  assign dma_enc_rd_req_ready = rd_req_ready[DMA_RD_ENC];

  for (genvar channel = 0; channel < DMA_RD_GATHER; channel++) begin : g_rd_split
    gal_dma_split u_split (
        .clk          (clk),
        .rst_n        (rst_n),
        .accept_enable(run_q),
        .req_valid    (rd_req_valid[channel]),
        .req_ready    (rd_req_ready[channel]),
        .req          (rd_req[channel]),
        .burst_valid  (rd_burst_valid[channel]),
        .burst        (rd_burst[channel]),
        .burst_take   (rd_burst_take[channel]),
        .burst_part   (rd_burst_part[channel])
    );
  end

  gal_dma_gather_split u_gather_split (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept_enable(run_q),
      .req_valid    (srch_dma_gather_req_valid),
      .req_ready    (dma_srch_gather_req_ready),
      .req          (srch_dma_gather_req),
      .burst_valid  (rd_burst_valid[DMA_RD_GATHER]),
      .burst        (rd_burst[DMA_RD_GATHER]),
      .burst_take   (rd_burst_take[DMA_RD_GATHER]),
      .burst_part   (rd_burst_part[DMA_RD_GATHER])
  );

  gal_dma_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run_q),
      .burst_valid  (rd_burst_valid),
      .burst        (rd_burst),
      .burst_take   (rd_burst_take),
      .burst_part   (rd_burst_part),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .out_valid    (rd_out_valid),
      .out_ready    (rd_out_ready),
      .out_beat     (rd_out_beat)
  );

  assign m_axi_arsize  = BeatSize;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_arcache = CacheModifiable;
  assign m_axi_arprot  = 3'b000;

  // beats are counted per burst, so rlast carries no extra information
  logic unused_rlast;
  assign unused_rlast = m_axi_rlast;

  // read beats out
  assign dma_host_rd_beat_valid = rd_out_valid[DMA_RD_HOST];
  assign dma_srch_rd_beat_valid = rd_out_valid[DMA_RD_SRCH];
  assign dma_enc_rd_beat_valid = rd_out_valid[DMA_RD_ENC];
  assign rd_out_ready[DMA_RD_HOST] = host_dma_rd_beat_ready;
  assign rd_out_ready[DMA_RD_SRCH] = srch_dma_rd_beat_ready;
  assign rd_out_ready[DMA_RD_ENC] = enc_dma_rd_beat_ready;

  // the output fifos keep last and err without reset, so both are gated with the valid
  always_comb begin
    dma_host_rd_beat.data = rd_out_beat[DMA_RD_HOST].data;
    dma_host_rd_beat.last = dma_host_rd_beat_valid && rd_out_beat[DMA_RD_HOST].last;
    dma_host_rd_beat.err  = dma_host_rd_beat_valid && rd_out_beat[DMA_RD_HOST].err;
    dma_srch_rd_beat.data = rd_out_beat[DMA_RD_SRCH].data;
    dma_srch_rd_beat.last = dma_srch_rd_beat_valid && rd_out_beat[DMA_RD_SRCH].last;
    dma_srch_rd_beat.err  = dma_srch_rd_beat_valid && rd_out_beat[DMA_RD_SRCH].err;
    dma_enc_rd_beat.data  = rd_out_beat[DMA_RD_ENC].data;
    dma_enc_rd_beat.last  = dma_enc_rd_beat_valid && rd_out_beat[DMA_RD_ENC].last;
    dma_enc_rd_beat.err   = dma_enc_rd_beat_valid && rd_out_beat[DMA_RD_ENC].err;
    for (int channel = 0; channel < DMA_RD_GATHER; channel++) begin
      unused_rd_out_lanes[channel] = rd_out_beat[channel].lanes;
    end
  end

  // llr gather
  gal_dma_pack u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_out_valid[DMA_RD_GATHER]),
      .in_ready (rd_out_ready[DMA_RD_GATHER]),
      .in_beat  (rd_out_beat[DMA_RD_GATHER]),
      .out_valid(dma_rrec_llr_valid),
      .out_ready(rrec_dma_llr_ready),
      .out_beat (dma_rrec_llr)
  );

  // write clients
  assign wr_req_valid[DMA_WR_HOST] = host_dma_wr_req_valid;
  assign wr_req_valid[DMA_WR_SRCH] = srch_dma_wr_req_valid;
  assign wr_req_valid[DMA_WR_ENC] = enc_dma_wr_req_valid;
  assign wr_req[DMA_WR_HOST] = host_dma_wr_req;
  assign wr_req[DMA_WR_SRCH] = srch_dma_wr_req;
  assign wr_req[DMA_WR_ENC] = enc_dma_wr_req;
  assign dma_host_wr_req_ready = wr_req_ready[DMA_WR_HOST];
  assign dma_srch_wr_req_ready = wr_req_ready[DMA_WR_SRCH];
  assign dma_enc_wr_req_ready = wr_req_ready[DMA_WR_ENC];

  assign wr_beat_valid[DMA_WR_HOST] = host_dma_wr_beat_valid;
  assign wr_beat_valid[DMA_WR_SRCH] = srch_dma_wr_beat_valid;
  assign wr_beat_valid[DMA_WR_ENC] = enc_dma_wr_beat_valid;
  assign wr_beat[DMA_WR_HOST] = host_dma_wr_beat;
  assign wr_beat[DMA_WR_SRCH] = srch_dma_wr_beat;
  assign wr_beat[DMA_WR_ENC] = enc_dma_wr_beat;
  assign dma_host_wr_beat_ready = wr_beat_ready[DMA_WR_HOST];
  assign dma_srch_wr_beat_ready = wr_beat_ready[DMA_WR_SRCH];
  assign dma_enc_wr_beat_ready = wr_beat_ready[DMA_WR_ENC];

  assign dma_host_wr_rsp_valid = wr_rsp_valid[DMA_WR_HOST];
  assign dma_srch_wr_rsp_valid = wr_rsp_valid[DMA_WR_SRCH];
  assign dma_enc_wr_rsp_valid = wr_rsp_valid[DMA_WR_ENC];
  assign dma_host_wr_rsp_err = wr_rsp_err[DMA_WR_HOST];
  assign dma_srch_wr_rsp_err = wr_rsp_err[DMA_WR_SRCH];
  assign dma_enc_wr_rsp_err = wr_rsp_err[DMA_WR_ENC];
  assign wr_rsp_ready[DMA_WR_HOST] = host_dma_wr_rsp_ready;
  assign wr_rsp_ready[DMA_WR_SRCH] = srch_dma_wr_rsp_ready;
  assign wr_rsp_ready[DMA_WR_ENC] = enc_dma_wr_rsp_ready;

  gal_dma_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run_q),
      .req_valid    (wr_req_valid),
      .req_ready    (wr_req_ready),
      .req          (wr_req),
      .beat_valid   (wr_beat_valid),
      .beat_ready   (wr_beat_ready),
      .beat         (wr_beat),
      .rsp_valid    (wr_rsp_valid),
      .rsp_ready    (wr_rsp_ready),
      .rsp_err      (wr_rsp_err),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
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
      .m_axi_bready (m_axi_bready)
  );

  assign m_axi_awsize  = BeatSize;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awcache = CacheModifiable;
  assign m_axi_awprot  = 3'b000;

endmodule
