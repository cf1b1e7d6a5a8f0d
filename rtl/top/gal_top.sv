module gal_top
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register port
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic [AxilStrbW-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // memory port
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

    output logic irq
);

  logic core_rst_n;

  // host and dma
  logic host_dma_rd_req_valid;
  logic dma_host_rd_req_ready;
  gal_dma_req_t host_dma_rd_req;
  logic dma_host_rd_beat_valid;
  logic host_dma_rd_beat_ready;
  gal_dma_rd_beat_t dma_host_rd_beat;
  logic host_dma_wr_req_valid;
  logic dma_host_wr_req_ready;
  gal_dma_req_t host_dma_wr_req;
  logic host_dma_wr_beat_valid;
  logic dma_host_wr_beat_ready;
  gal_dma_wr_beat_t host_dma_wr_beat;
  logic dma_host_wr_rsp_valid;
  logic host_dma_wr_rsp_ready;
  logic dma_host_wr_rsp_err;

  // srch and dma
  logic srch_dma_rd_req_valid;
  logic dma_srch_rd_req_ready;
  gal_dma_req_t srch_dma_rd_req;
  logic dma_srch_rd_beat_valid;
  logic srch_dma_rd_beat_ready;
  gal_dma_rd_beat_t dma_srch_rd_beat;
  logic srch_dma_wr_req_valid;
  logic dma_srch_wr_req_ready;
  gal_dma_req_t srch_dma_wr_req;
  logic srch_dma_wr_beat_valid;
  logic dma_srch_wr_beat_ready;
  gal_dma_wr_beat_t srch_dma_wr_beat;
  logic dma_srch_wr_rsp_valid;
  logic srch_dma_wr_rsp_ready;
  logic dma_srch_wr_rsp_err;
  logic srch_dma_gather_req_valid;
  logic dma_srch_gather_req_ready;
  gal_gather_req_t srch_dma_gather_req;
  logic dma_rrec_llr_valid;
  logic rrec_dma_llr_ready;
  gal_llr_beat_t dma_rrec_llr;

  // enc and dma
  logic enc_dma_rd_req_valid;
  logic dma_enc_rd_req_ready;
  gal_dma_req_t enc_dma_rd_req;
  logic dma_enc_rd_beat_valid;
  logic enc_dma_rd_beat_ready;
  gal_dma_rd_beat_t dma_enc_rd_beat;
  logic enc_dma_wr_req_valid;
  logic dma_enc_wr_req_ready;
  gal_dma_req_t enc_dma_wr_req;
  logic enc_dma_wr_beat_valid;
  logic dma_enc_wr_beat_ready;
  gal_dma_wr_beat_t enc_dma_wr_beat;
  logic dma_enc_wr_rsp_valid;
  logic enc_dma_wr_rsp_ready;
  logic dma_enc_wr_rsp_err;

  // job dispatch
  logic host_srch_job_valid;
  logic srch_host_job_ready;
  gal_job_t host_srch_job;
  logic srch_host_done_valid;
  logic host_srch_done_ready;
  gal_job_done_t srch_host_done;
  logic [RingCount-1:0] host_srch_abort;
  logic host_enc_job_valid;
  logic enc_host_job_ready;
  gal_job_t host_enc_job;
  logic enc_host_done_valid;
  logic host_enc_done_ready;
  gal_job_done_t enc_host_done;
  logic [RingCount-1:0] host_enc_abort;

  // front end
  logic srch_cons_code_req_valid;
  logic cons_srch_code_req_ready;
  gal_code_req_t srch_cons_code_req;
  logic cons_srch_code_rsp_valid;
  logic srch_cons_code_rsp_ready;
  gal_code_rsp_t cons_srch_code_rsp;
  logic srch_cons_build_valid;
  logic cons_srch_build_ready;
  gal_build_req_t srch_cons_build;
  logic cons_srch_built_valid;
  logic srch_cons_built_ready;
  gal_buf_done_t cons_srch_built;
  logic srch_rrec_fill_valid;
  logic rrec_srch_fill_ready;
  gal_fill_req_t srch_rrec_fill;
  logic rrec_srch_filled_valid;
  logic srch_rrec_filled_ready;
  gal_fill_done_t rrec_srch_filled;

  // hand-off buffers, one read path of each per engine
  logic [EngineCount-1:0] tree_rrec_root_rd_en;
  logic [EngineCount-1:0][EnginePairW-1:0] tree_rrec_root_rd_buffer;
  logic [EngineCount-1:0][RootRowW-1:0] tree_rrec_root_rd_row_a;
  logic [EngineCount-1:0][RootRowW-1:0] tree_rrec_root_rd_row_b;
  logic [EngineCount-1:0][FgWidth-1:0][LlrW-1:0] rrec_tree_root_rd_data_a;
  logic [EngineCount-1:0][FgWidth-1:0][LlrW-1:0] rrec_tree_root_rd_data_b;
  logic [EngineCount-1:0] tree_cons_sched_rd_en;
  logic [EngineCount-1:0][EnginePairW-1:0] tree_cons_sched_rd_buffer;
  logic [EngineCount-1:0][SchedAddrW-1:0] tree_cons_sched_rd_addr;
  gal_sched_rec_t [EngineCount-1:0] cons_tree_sched_rd_data;
  gal_sched_rec_t [EngineCount-1:0][PairsPerEngine-1:0] cons_tree_sched_first;
  gal_hyp_ctx_t [EngineCount-1:0][PairsPerEngine-1:0] cons_eng_ctx;
  logic [EngineCount-1:0][PairsPerEngine-1:0][DciKMax-1:0][DciKW-1:0] cons_crc_pi;

  // list engines
  logic [EngineCount-1:0] srch_tree_start_valid;
  logic [EngineCount-1:0] tree_srch_start_ready;
  gal_engine_start_t [EngineCount-1:0] srch_tree_start;
  logic [EngineCount-1:0] srch_eng_abort;
  logic [EngineCount-1:0] tree_srch_end_valid;
  logic [EngineCount-1:0] crc_srch_verdict_valid;
  logic [EngineCount-1:0] srch_crc_verdict_ready;
  gal_verdict_t [EngineCount-1:0] crc_srch_verdict;

  // encoder construction
  logic enc_cons_req_valid;
  logic cons_enc_req_ready;
  gal_enc_cons_req_t enc_cons_req;
  logic cons_enc_mask_valid;
  logic enc_cons_mask_ready;
  gal_enc_mask_beat_t cons_enc_mask;

  gal_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(core_rst_n)
  );

  gal_host u_host (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .irq                   (irq),
      .host_dma_rd_req_valid (host_dma_rd_req_valid),
      .dma_host_rd_req_ready (dma_host_rd_req_ready),
      .host_dma_rd_req       (host_dma_rd_req),
      .dma_host_rd_beat_valid(dma_host_rd_beat_valid),
      .host_dma_rd_beat_ready(host_dma_rd_beat_ready),
      .dma_host_rd_beat      (dma_host_rd_beat),
      .host_dma_wr_req_valid (host_dma_wr_req_valid),
      .dma_host_wr_req_ready (dma_host_wr_req_ready),
      .host_dma_wr_req       (host_dma_wr_req),
      .host_dma_wr_beat_valid(host_dma_wr_beat_valid),
      .dma_host_wr_beat_ready(dma_host_wr_beat_ready),
      .host_dma_wr_beat      (host_dma_wr_beat),
      .dma_host_wr_rsp_valid (dma_host_wr_rsp_valid),
      .host_dma_wr_rsp_ready (host_dma_wr_rsp_ready),
      .dma_host_wr_rsp_err   (dma_host_wr_rsp_err),
      .host_srch_job_valid   (host_srch_job_valid),
      .srch_host_job_ready   (srch_host_job_ready),
      .host_srch_job         (host_srch_job),
      .srch_host_done_valid  (srch_host_done_valid),
      .host_srch_done_ready  (host_srch_done_ready),
      .srch_host_done        (srch_host_done),
      .host_srch_abort       (host_srch_abort),
      .host_enc_job_valid    (host_enc_job_valid),
      .enc_host_job_ready    (enc_host_job_ready),
      .host_enc_job          (host_enc_job),
      .enc_host_done_valid   (enc_host_done_valid),
      .host_enc_done_ready   (host_enc_done_ready),
      .enc_host_done         (enc_host_done),
      .host_enc_abort        (host_enc_abort)
  );

  gal_dma u_dma (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .m_axi_awid               (m_axi_awid),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awcache            (m_axi_awcache),
      .m_axi_awprot             (m_axi_awprot),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_bid                (m_axi_bid),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready),
      .m_axi_arid               (m_axi_arid),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arcache            (m_axi_arcache),
      .m_axi_arprot             (m_axi_arprot),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_rid                (m_axi_rid),
      .m_axi_rdata              (m_axi_rdata),
      .m_axi_rresp              (m_axi_rresp),
      .m_axi_rlast              (m_axi_rlast),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready),
      .host_dma_rd_req_valid    (host_dma_rd_req_valid),
      .dma_host_rd_req_ready    (dma_host_rd_req_ready),
      .host_dma_rd_req          (host_dma_rd_req),
      .dma_host_rd_beat_valid   (dma_host_rd_beat_valid),
      .host_dma_rd_beat_ready   (host_dma_rd_beat_ready),
      .dma_host_rd_beat         (dma_host_rd_beat),
      .srch_dma_rd_req_valid    (srch_dma_rd_req_valid),
      .dma_srch_rd_req_ready    (dma_srch_rd_req_ready),
      .srch_dma_rd_req          (srch_dma_rd_req),
      .dma_srch_rd_beat_valid   (dma_srch_rd_beat_valid),
      .srch_dma_rd_beat_ready   (srch_dma_rd_beat_ready),
      .dma_srch_rd_beat         (dma_srch_rd_beat),
      .enc_dma_rd_req_valid     (enc_dma_rd_req_valid),
      .dma_enc_rd_req_ready     (dma_enc_rd_req_ready),
      .enc_dma_rd_req           (enc_dma_rd_req),
      .dma_enc_rd_beat_valid    (dma_enc_rd_beat_valid),
      .enc_dma_rd_beat_ready    (enc_dma_rd_beat_ready),
      .dma_enc_rd_beat          (dma_enc_rd_beat),
      .srch_dma_gather_req_valid(srch_dma_gather_req_valid),
      .dma_srch_gather_req_ready(dma_srch_gather_req_ready),
      .srch_dma_gather_req      (srch_dma_gather_req),
      .dma_rrec_llr_valid       (dma_rrec_llr_valid),
      .rrec_dma_llr_ready       (rrec_dma_llr_ready),
      .dma_rrec_llr             (dma_rrec_llr),
      .host_dma_wr_req_valid    (host_dma_wr_req_valid),
      .dma_host_wr_req_ready    (dma_host_wr_req_ready),
      .host_dma_wr_req          (host_dma_wr_req),
      .host_dma_wr_beat_valid   (host_dma_wr_beat_valid),
      .dma_host_wr_beat_ready   (dma_host_wr_beat_ready),
      .host_dma_wr_beat         (host_dma_wr_beat),
      .dma_host_wr_rsp_valid    (dma_host_wr_rsp_valid),
      .host_dma_wr_rsp_ready    (host_dma_wr_rsp_ready),
      .dma_host_wr_rsp_err      (dma_host_wr_rsp_err),
      .srch_dma_wr_req_valid    (srch_dma_wr_req_valid),
      .dma_srch_wr_req_ready    (dma_srch_wr_req_ready),
      .srch_dma_wr_req          (srch_dma_wr_req),
      .srch_dma_wr_beat_valid   (srch_dma_wr_beat_valid),
      .dma_srch_wr_beat_ready   (dma_srch_wr_beat_ready),
      .srch_dma_wr_beat         (srch_dma_wr_beat),
      .dma_srch_wr_rsp_valid    (dma_srch_wr_rsp_valid),
      .srch_dma_wr_rsp_ready    (srch_dma_wr_rsp_ready),
      .dma_srch_wr_rsp_err      (dma_srch_wr_rsp_err),
      .enc_dma_wr_req_valid     (enc_dma_wr_req_valid),
      .dma_enc_wr_req_ready     (dma_enc_wr_req_ready),
      .enc_dma_wr_req           (enc_dma_wr_req),
      .enc_dma_wr_beat_valid    (enc_dma_wr_beat_valid),
      .dma_enc_wr_beat_ready    (dma_enc_wr_beat_ready),
      .enc_dma_wr_beat          (enc_dma_wr_beat),
      .dma_enc_wr_rsp_valid     (dma_enc_wr_rsp_valid),
      .enc_dma_wr_rsp_ready     (enc_dma_wr_rsp_ready),
      .dma_enc_wr_rsp_err       (dma_enc_wr_rsp_err)
  );

  gal_srch u_srch (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .host_srch_job_valid      (host_srch_job_valid),
      .srch_host_job_ready      (srch_host_job_ready),
      .host_srch_job            (host_srch_job),
      .srch_host_done_valid     (srch_host_done_valid),
      .host_srch_done_ready     (host_srch_done_ready),
      .srch_host_done           (srch_host_done),
      .host_srch_abort          (host_srch_abort),
      .srch_dma_rd_req_valid    (srch_dma_rd_req_valid),
      .dma_srch_rd_req_ready    (dma_srch_rd_req_ready),
      .srch_dma_rd_req          (srch_dma_rd_req),
      .dma_srch_rd_beat_valid   (dma_srch_rd_beat_valid),
      .srch_dma_rd_beat_ready   (srch_dma_rd_beat_ready),
      .dma_srch_rd_beat         (dma_srch_rd_beat),
      .srch_dma_gather_req_valid(srch_dma_gather_req_valid),
      .dma_srch_gather_req_ready(dma_srch_gather_req_ready),
      .srch_dma_gather_req      (srch_dma_gather_req),
      .srch_dma_wr_req_valid    (srch_dma_wr_req_valid),
      .dma_srch_wr_req_ready    (dma_srch_wr_req_ready),
      .srch_dma_wr_req          (srch_dma_wr_req),
      .srch_dma_wr_beat_valid   (srch_dma_wr_beat_valid),
      .dma_srch_wr_beat_ready   (dma_srch_wr_beat_ready),
      .srch_dma_wr_beat         (srch_dma_wr_beat),
      .dma_srch_wr_rsp_valid    (dma_srch_wr_rsp_valid),
      .srch_dma_wr_rsp_ready    (srch_dma_wr_rsp_ready),
      .dma_srch_wr_rsp_err      (dma_srch_wr_rsp_err),
      .srch_cons_code_req_valid (srch_cons_code_req_valid),
      .cons_srch_code_req_ready (cons_srch_code_req_ready),
      .srch_cons_code_req       (srch_cons_code_req),
      .cons_srch_code_rsp_valid (cons_srch_code_rsp_valid),
      .srch_cons_code_rsp_ready (srch_cons_code_rsp_ready),
      .cons_srch_code_rsp       (cons_srch_code_rsp),
      .srch_cons_build_valid    (srch_cons_build_valid),
      .cons_srch_build_ready    (cons_srch_build_ready),
      .srch_cons_build          (srch_cons_build),
      .cons_srch_built_valid    (cons_srch_built_valid),
      .srch_cons_built_ready    (srch_cons_built_ready),
      .cons_srch_built          (cons_srch_built),
      .srch_rrec_fill_valid     (srch_rrec_fill_valid),
      .rrec_srch_fill_ready     (rrec_srch_fill_ready),
      .srch_rrec_fill           (srch_rrec_fill),
      .rrec_srch_filled_valid   (rrec_srch_filled_valid),
      .srch_rrec_filled_ready   (srch_rrec_filled_ready),
      .rrec_srch_filled         (rrec_srch_filled),
      .srch_tree_start_valid    (srch_tree_start_valid),
      .tree_srch_start_ready    (tree_srch_start_ready),
      .srch_tree_start          (srch_tree_start),
      .srch_eng_abort           (srch_eng_abort),
      .tree_srch_end_valid      (tree_srch_end_valid),
      .crc_srch_verdict_valid   (crc_srch_verdict_valid),
      .srch_crc_verdict_ready   (srch_crc_verdict_ready),
      .crc_srch_verdict         (crc_srch_verdict)
  );

  gal_rrec u_rrec (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .srch_rrec_fill_valid    (srch_rrec_fill_valid),
      .rrec_srch_fill_ready    (rrec_srch_fill_ready),
      .srch_rrec_fill          (srch_rrec_fill),
      .rrec_srch_filled_valid  (rrec_srch_filled_valid),
      .srch_rrec_filled_ready  (srch_rrec_filled_ready),
      .rrec_srch_filled        (rrec_srch_filled),
      .dma_rrec_llr_valid      (dma_rrec_llr_valid),
      .rrec_dma_llr_ready      (rrec_dma_llr_ready),
      .dma_rrec_llr            (dma_rrec_llr),
      .tree_rrec_root_rd_en    (tree_rrec_root_rd_en),
      .tree_rrec_root_rd_buffer(tree_rrec_root_rd_buffer),
      .tree_rrec_root_rd_row_a (tree_rrec_root_rd_row_a),
      .tree_rrec_root_rd_row_b (tree_rrec_root_rd_row_b),
      .rrec_tree_root_rd_data_a(rrec_tree_root_rd_data_a),
      .rrec_tree_root_rd_data_b(rrec_tree_root_rd_data_b)
  );

  gal_cons u_cons (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .srch_cons_code_req_valid (srch_cons_code_req_valid),
      .cons_srch_code_req_ready (cons_srch_code_req_ready),
      .srch_cons_code_req       (srch_cons_code_req),
      .cons_srch_code_rsp_valid (cons_srch_code_rsp_valid),
      .srch_cons_code_rsp_ready (srch_cons_code_rsp_ready),
      .cons_srch_code_rsp       (cons_srch_code_rsp),
      .srch_cons_build_valid    (srch_cons_build_valid),
      .cons_srch_build_ready    (cons_srch_build_ready),
      .srch_cons_build          (srch_cons_build),
      .cons_srch_built_valid    (cons_srch_built_valid),
      .srch_cons_built_ready    (srch_cons_built_ready),
      .cons_srch_built          (cons_srch_built),
      .tree_cons_sched_rd_en    (tree_cons_sched_rd_en),
      .tree_cons_sched_rd_buffer(tree_cons_sched_rd_buffer),
      .tree_cons_sched_rd_addr  (tree_cons_sched_rd_addr),
      .cons_tree_sched_rd_data  (cons_tree_sched_rd_data),
      .cons_tree_sched_first    (cons_tree_sched_first),
      .cons_eng_ctx             (cons_eng_ctx),
      .cons_crc_pi              (cons_crc_pi),
      .enc_cons_req_valid       (enc_cons_req_valid),
      .cons_enc_req_ready       (cons_enc_req_ready),
      .enc_cons_req             (enc_cons_req),
      .cons_enc_mask_valid      (cons_enc_mask_valid),
      .enc_cons_mask_ready      (enc_cons_mask_ready),
      .cons_enc_mask            (cons_enc_mask)
  );

  for (genvar e = 0; e < EngineCount; e++) begin : g_engine
    gal_engine u_engine (
        .clk                      (clk),
        .rst_n                    (core_rst_n),
        .srch_tree_start_valid    (srch_tree_start_valid[e]),
        .tree_srch_start_ready    (tree_srch_start_ready[e]),
        .srch_tree_start          (srch_tree_start[e]),
        .srch_eng_abort           (srch_eng_abort[e]),
        .tree_srch_end_valid      (tree_srch_end_valid[e]),
        .crc_srch_verdict_valid   (crc_srch_verdict_valid[e]),
        .srch_crc_verdict_ready   (srch_crc_verdict_ready[e]),
        .crc_srch_verdict         (crc_srch_verdict[e]),
        .tree_rrec_root_rd_en     (tree_rrec_root_rd_en[e]),
        .tree_rrec_root_rd_buffer (tree_rrec_root_rd_buffer[e]),
        .tree_rrec_root_rd_row_a  (tree_rrec_root_rd_row_a[e]),
        .tree_rrec_root_rd_row_b  (tree_rrec_root_rd_row_b[e]),
        .rrec_tree_root_rd_data_a (rrec_tree_root_rd_data_a[e]),
        .rrec_tree_root_rd_data_b (rrec_tree_root_rd_data_b[e]),
        .tree_cons_sched_rd_en    (tree_cons_sched_rd_en[e]),
        .tree_cons_sched_rd_buffer(tree_cons_sched_rd_buffer[e]),
        .tree_cons_sched_rd_addr  (tree_cons_sched_rd_addr[e]),
        .cons_tree_sched_rd_data  (cons_tree_sched_rd_data[e]),
        .cons_tree_sched_first    (cons_tree_sched_first[e]),
        .cons_eng_ctx             (cons_eng_ctx[e]),
        .cons_crc_pi              (cons_crc_pi[e])
    );
  end

  gal_enc u_enc (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .host_enc_job_valid   (host_enc_job_valid),
      .enc_host_job_ready   (enc_host_job_ready),
      .host_enc_job         (host_enc_job),
      .enc_host_done_valid  (enc_host_done_valid),
      .host_enc_done_ready  (host_enc_done_ready),
      .enc_host_done        (enc_host_done),
      .host_enc_abort       (host_enc_abort),
      .enc_dma_rd_req_valid (enc_dma_rd_req_valid),
      .dma_enc_rd_req_ready (dma_enc_rd_req_ready),
      .enc_dma_rd_req       (enc_dma_rd_req),
      .dma_enc_rd_beat_valid(dma_enc_rd_beat_valid),
      .enc_dma_rd_beat_ready(enc_dma_rd_beat_ready),
      .dma_enc_rd_beat      (dma_enc_rd_beat),
      .enc_dma_wr_req_valid (enc_dma_wr_req_valid),
      .dma_enc_wr_req_ready (dma_enc_wr_req_ready),
      .enc_dma_wr_req       (enc_dma_wr_req),
      .enc_dma_wr_beat_valid(enc_dma_wr_beat_valid),
      .dma_enc_wr_beat_ready(dma_enc_wr_beat_ready),
      .enc_dma_wr_beat      (enc_dma_wr_beat),
      .dma_enc_wr_rsp_valid (dma_enc_wr_rsp_valid),
      .enc_dma_wr_rsp_ready (enc_dma_wr_rsp_ready),
      .dma_enc_wr_rsp_err   (dma_enc_wr_rsp_err),
      .enc_cons_req_valid   (enc_cons_req_valid),
      .cons_enc_req_ready   (cons_enc_req_ready),
      .enc_cons_req         (enc_cons_req),
      .cons_enc_mask_valid  (cons_enc_mask_valid),
      .enc_cons_mask_ready  (enc_cons_mask_ready),
      .cons_enc_mask        (cons_enc_mask)
  );

endmodule
