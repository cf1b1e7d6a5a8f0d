module gal_host_formal
  import gal_pkg::*;
(
    input logic clk,

    input logic                 s_axil_awvalid,
    input logic [AxilAddrW-1:0] s_axil_awaddr,
    input logic [          2:0] s_axil_awprot,
    input logic                 s_axil_wvalid,
    input logic [AxilDataW-1:0] s_axil_wdata,
    input logic [AxilStrbW-1:0] s_axil_wstrb,
    input logic                 s_axil_bready,
    input logic                 s_axil_arvalid,
    input logic [AxilAddrW-1:0] s_axil_araddr,
    input logic [          2:0] s_axil_arprot,
    input logic                 s_axil_rready,

    input logic             dma_host_rd_req_ready,
    input logic             dma_host_rd_beat_valid,
    input gal_dma_rd_beat_t dma_host_rd_beat,
    input logic             dma_host_wr_req_ready,
    input logic             dma_host_wr_beat_ready,
    input logic             dma_host_wr_rsp_valid,
    input logic             dma_host_wr_rsp_err,

    input logic          srch_host_job_ready,
    input logic          srch_host_done_valid,
    input gal_job_done_t srch_host_done,
    input logic          enc_host_job_ready,
    input logic          enc_host_done_valid,
    input gal_job_done_t enc_host_done
);

  localparam int unsigned CountW = 4;

  logic rst_n;
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [AxilDataW-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;
  logic host_dma_rd_req_valid;
  gal_dma_req_t host_dma_rd_req;
  logic host_dma_rd_beat_ready;
  logic host_dma_wr_req_valid;
  gal_dma_req_t host_dma_wr_req;
  logic host_dma_wr_beat_valid;
  gal_dma_wr_beat_t host_dma_wr_beat;
  logic host_dma_wr_rsp_ready;
  logic host_srch_job_valid;
  gal_job_t host_srch_job;
  logic host_srch_done_ready;
  logic [RingCount-1:0] host_srch_abort;
  logic host_enc_job_valid;
  gal_job_t host_enc_job;
  logic host_enc_done_ready;
  logic [RingCount-1:0] host_enc_abort;

  gal_host u_dut (.*);

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  assign rst_n = !init_q;

  // state seen through the hierarchy
  logic [RingCount-1:0][SlotW-1:0] ring_head;
  logic [RingCount-1:0][SlotW-1:0] ring_tail;
  logic [RingCount-1:0][SlotW-1:0] ring_mask;
  logic [RingCount-1:0] ring_enable;
  logic [RingCount-1:0] ring_aborting;
  logic [RingCount-1:0] ring_size_write;
  logic [RingCount-1:0] ring_job_valid;
  logic [RingCount-1:0] ring_job_encode;
  logic [RingCount-1:0] ring_fetch_eligible;
  logic [RingCount-1:0] dec_ring_take;
  logic [RingCount-1:0] enc_ring_take;
  logic [SlotW-1:0] cpl_head;
  logic [SlotW-1:0] cpl_tail;
  logic [SlotW-1:0] cpl_mask;
  logic cpl_size_write;
  logic fetch_grant;
  logic [RingIdxW-1:0] fetch_grant_ring;
  logic run;
  logic fatal;

  assign ring_head           = u_dut.ring_head;
  assign ring_tail           = u_dut.ring_tail;
  assign ring_mask           = u_dut.ring_mask;
  assign ring_enable         = u_dut.ring_enable;
  assign ring_aborting       = u_dut.ring_aborting;
  assign ring_size_write     = u_dut.ring_size_write;
  assign ring_job_valid      = u_dut.ring_job_valid;
  assign ring_job_encode     = u_dut.ring_job_encode;
  assign ring_fetch_eligible = u_dut.ring_fetch_eligible;
  assign dec_ring_take       = u_dut.dec_ring_take;
  assign enc_ring_take       = u_dut.enc_ring_take;
  assign cpl_head            = u_dut.cpl_head;
  assign cpl_tail            = u_dut.cpl_tail;
  assign cpl_mask            = u_dut.cpl_mask;
  assign cpl_size_write      = u_dut.cpl_size_write;
  assign fetch_grant         = u_dut.fetch_grant;
  assign fetch_grant_ring    = u_dut.fetch_grant_ring;
  assign run                 = u_dut.run;
  assign fatal               = u_dut.fatal;

  // memory and engines answer only what was asked
  logic rd_req_take;
  logic rd_beat_take;
  logic wr_req_take;
  logic wr_beat_take;
  logic wr_rsp_take;
  logic [1:0] job_take;
  logic [1:0] done_take;
  logic [1:0][RingIdxW-1:0] job_ring;
  logic [1:0][RingIdxW-1:0] done_ring;
  logic [CountW-1:0] rd_beats_owed_q;
  logic [CountW-1:0] wr_req_count_q;
  logic [CountW-1:0] wr_beat_count_q;
  logic [CountW-1:0] wr_rsp_count_q;
  logic [1:0][RingCount-1:0][CountW-1:0] open_jobs_q;

  assign rd_req_take  = host_dma_rd_req_valid && dma_host_rd_req_ready;
  assign rd_beat_take = dma_host_rd_beat_valid && host_dma_rd_beat_ready;
  assign wr_req_take  = host_dma_wr_req_valid && dma_host_wr_req_ready;
  assign wr_beat_take = host_dma_wr_beat_valid && dma_host_wr_beat_ready;
  assign wr_rsp_take  = dma_host_wr_rsp_valid && host_dma_wr_rsp_ready;
  assign job_take     = {host_enc_job_valid && enc_host_job_ready,
                         host_srch_job_valid && srch_host_job_ready};
  assign done_take    = {enc_host_done_valid && host_enc_done_ready,
                         srch_host_done_valid && host_srch_done_ready};
  assign job_ring     = {host_enc_job.ring, host_srch_job.ring};
  assign done_ring    = {enc_host_done.ring, srch_host_done.ring};

  always_ff @(posedge clk) begin
    if (init_q) begin
      rd_beats_owed_q <= '0;
      wr_req_count_q  <= '0;
      wr_beat_count_q <= '0;
      wr_rsp_count_q  <= '0;
      open_jobs_q     <= '0;
    end else begin
      if (rd_req_take) begin
        rd_beats_owed_q <= CountW'(host_dma_rd_req.beats);
      end else if (rd_beat_take) begin
        rd_beats_owed_q <= rd_beats_owed_q - CountW'(1);
      end
      wr_req_count_q  <= wr_req_count_q + CountW'(wr_req_take);
      wr_beat_count_q <= wr_beat_count_q + CountW'(wr_beat_take);
      wr_rsp_count_q  <= wr_rsp_count_q + CountW'(wr_rsp_take);
      for (int e = 0; e < 2; e++) begin
        for (int r = 0; r < RingCount; r++) begin
          open_jobs_q[e][r] <= open_jobs_q[e][r] +
              CountW'(job_take[e] && job_ring[e] == RingIdxW'(r)) -
              CountW'(done_take[e] && done_ring[e] == RingIdxW'(r));
        end
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      if (dma_host_rd_beat_valid) begin
        assume (rd_beats_owed_q != '0);
        assume (dma_host_rd_beat.last == (rd_beats_owed_q == CountW'(1)));
      end
      if (dma_host_wr_rsp_valid) begin
        assume (wr_req_count_q != wr_rsp_count_q && wr_beat_count_q != wr_rsp_count_q);
      end
      if (srch_host_done_valid) assume (open_jobs_q[0][srch_host_done.ring] != '0);
      if (enc_host_done_valid) assume (open_jobs_q[1][enc_host_done.ring] != '0);
    end
  end

  // last cycle's pointers
  logic [RingCount-1:0][SlotW-1:0] ring_head_q;
  logic [RingCount-1:0][SlotW-1:0] ring_tail_q;
  logic [RingCount-1:0][SlotW-1:0] ring_mask_q;
  logic [RingCount-1:0] ring_size_write_q;
  logic [SlotW-1:0] cpl_head_q;
  logic [SlotW-1:0] cpl_tail_q;
  logic [SlotW-1:0] cpl_mask_q;
  logic cpl_size_write_q;

  always_ff @(posedge clk) begin
    ring_head_q       <= ring_head;
    ring_tail_q       <= ring_tail;
    ring_mask_q       <= ring_mask;
    ring_size_write_q <= ring_size_write;
    cpl_head_q        <= cpl_head;
    cpl_tail_q        <= cpl_tail;
    cpl_mask_q        <= cpl_mask;
    cpl_size_write_q  <= cpl_size_write;
  end

  // software never moves a ring tail back over a descriptor, and consumes only records in
  // memory, which includes one whose write response is still on its way
  logic record_written_q;

  always_ff @(posedge clk) begin
    record_written_q <= (wr_req_count_q != wr_rsp_count_q) && (wr_beat_count_q != wr_rsp_count_q);
  end

  always_comb begin
    if (!init_q) begin
      for (int r = 0; r < RingCount; r++) begin
        if (!ring_size_write_q[r] && ring_tail[r] != ring_tail_q[r]) begin
          assume (((ring_tail[r] - ring_head_q[r]) & ring_mask_q[r]) >=
                  ((ring_tail_q[r] - ring_head_q[r]) & ring_mask_q[r]));
        end
      end
      if (!cpl_size_write_q && cpl_head != cpl_head_q) begin
        assume (((cpl_head - cpl_head_q) & cpl_mask_q) <=
                ((cpl_tail_q - cpl_head_q) & cpl_mask_q) + SlotW'(record_written_q));
      end
    end
  end

  // rings
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= !init_q;

  always_comb begin
`ifdef GAL_HOST_RINGS
    if (!init_q) begin
      for (int r = 0; r < RingCount; r++) begin
        assert ((ring_head[r] & ~ring_mask[r]) == '0);
        assert ((ring_tail[r] & ~ring_mask[r]) == '0);
      end
    end
`endif
`ifdef GAL_HOST_COMPLETION
    if (!init_q) begin
      assert ((cpl_head & ~cpl_mask) == '0);
      assert ((cpl_tail & ~cpl_mask) == '0);
      if (host_dma_wr_req_valid) assert (((cpl_tail + SlotW'(1)) & cpl_mask) != cpl_head);
    end
`endif

`ifdef GAL_HOST_RINGS
    if (started_q) begin
      for (int r = 0; r < RingCount; r++) begin
        if (ring_size_write_q[r]) begin
          assert (ring_head[r] == '0);
        end else if (ring_head[r] != ring_head_q[r]) begin
          assert (ring_head[r] == ((ring_head_q[r] + SlotW'(1)) & ring_mask_q[r]));
          assert (ring_head_q[r] != ring_tail_q[r]);
        end
      end
    end
`endif
`ifdef GAL_HOST_COMPLETION
    if (started_q) begin
      if (cpl_size_write_q) begin
        assert (cpl_tail == '0);
      end else if (cpl_tail != cpl_tail_q) begin
        assert (cpl_tail == ((cpl_tail_q + SlotW'(1)) & cpl_mask_q));
      end
    end
`endif
  end

  // fetch and dispatch
  logic [RingCount-1:0] dec_work;
  logic [RingCount-1:0] enc_work;

  assign dec_work = ring_job_valid & ~ring_job_encode & ~ring_aborting;
  assign enc_work = ring_job_valid & ring_job_encode & ~ring_aborting;

  always_comb begin
`ifdef GAL_HOST_DISPATCH
    if (!init_q) begin
      if (fetch_grant) begin
        assert (ring_enable[fetch_grant_ring] && !ring_aborting[fetch_grant_ring]);
        assert (ring_head[fetch_grant_ring] != ring_tail[fetch_grant_ring]);
        for (int r = 0; r < RingCount; r++) begin
          if (r < int'(fetch_grant_ring)) assert (!ring_fetch_eligible[r]);
        end
      end

      assert ((dec_ring_take & (dec_ring_take - 1'b1)) == '0);
      assert ((enc_ring_take & (enc_ring_take - 1'b1)) == '0);
      for (int r = 0; r < RingCount; r++) begin
        if (dec_ring_take[r] || enc_ring_take[r]) assert (run && !fatal);
        if (dec_ring_take[r]) begin
          assert (dec_work[r]);
          for (int h = 0; h < r; h++) assert (!dec_work[h]);
        end
        if (enc_ring_take[r]) begin
          assert (enc_work[r]);
          for (int h = 0; h < r; h++) assert (!enc_work[h]);
        end
      end
    end
`endif
  end

  // events within the depth
  always_comb begin
    if (!init_q) begin
      cover (dec_ring_take != '0);
      cover (started_q && !ring_size_write_q[0] && ring_head[0] == '0 && ring_head_q[0] == SlotW'(1));
      cover (u_dut.u_cpl.state_q == 3'd1 &&
             ((cpl_tail + SlotW'(1)) & cpl_mask) == cpl_head);
    end
  end

endmodule
