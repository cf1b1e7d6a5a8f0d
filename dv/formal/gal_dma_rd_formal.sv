module gal_dma_rd_formal
  import gal_pkg::*;
(
    input logic clk,
    input logic run,

    input logic           [DmaRdChannels-1:0] burst_valid,
    input gal_dma_burst_t [DmaRdChannels-1:0] burst,

    input logic                m_axi_arready,
    input logic [  AxiIdW-1:0] m_axi_rid,
    input logic [AxiDataW-1:0] m_axi_rdata,
    input logic [         1:0] m_axi_rresp,
    input logic                m_axi_rvalid,

    input logic [DmaRdChannels-1:0] out_ready
);

  localparam int unsigned InflightW = 5;
  localparam int unsigned BeatCountW = DmaBurstW + 1;

  logic rst_n;
  logic [DmaRdChannels-1:0] burst_take;
  logic [DmaRdChannels-1:0] burst_part;
  logic [AxiIdW-1:0] m_axi_arid;
  logic [AxiAddrW-1:0] m_axi_araddr;
  logic [AxiLenW-1:0] m_axi_arlen;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic [DmaRdChannels-1:0] out_valid;
  gal_dma_buf_beat_t [DmaRdChannels-1:0] out_beat;

  gal_dma_rd u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .burst_valid  (burst_valid),
      .burst        (burst),
      .burst_take   (burst_take),
      .burst_part   (burst_part),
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
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_beat     (out_beat)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  assign rst_n = !init_q;

  // burst requests as the splitter makes them
  always_comb begin
    for (int channel = 0; channel < DmaRdChannels; channel++) begin
      if (burst_valid[channel]) begin
        assume (burst[channel].beats != '0);
        assume (burst[channel].beats <= DmaBurstW'(2 * DmaPageBeats));
      end
    end
  end

  // memory side: read data only for an accepted address, at most its length
  logic ar_take;
  logic r_take;
  logic [DmaPages-1:0][BeatCountW-1:0] bus_owed_q;
  logic [InflightW-1:0] inflight_q;
  logic r_final;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take  = m_axi_rvalid && m_axi_rready;
  assign r_final = r_take && (bus_owed_q[m_axi_rid] == BeatCountW'(1));

  always_comb begin
    if (!init_q && m_axi_rvalid) assume (bus_owed_q[m_axi_rid] != '0);
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      bus_owed_q <= '0;
      inflight_q <= '0;
    end else begin
      for (int page = 0; page < DmaPages; page++) begin
        if (ar_take && m_axi_arid == AxiIdW'(page)) begin
          bus_owed_q[page] <= BeatCountW'(m_axi_arlen) + BeatCountW'(1);
        end else if (r_take && m_axi_rid == AxiIdW'(page)) begin
          bus_owed_q[page] <= bus_owed_q[page] - BeatCountW'(1);
        end
      end
      inflight_q <= inflight_q + InflightW'(ar_take) - InflightW'(r_final);
    end
  end

  // page ownership as the reads claim and release it
  logic issue;
  logic issue_two;
  logic [DmaBurstW-1:0] issue_beats;
  logic [DmaPageIdxW-1:0] page_low;
  logic [DmaPageIdxW-1:0] page_high;
  logic release_one;
  logic release_two;
  logic [DmaPageIdxW-1:0] release_first;
  logic [DmaPageIdxW-1:0] release_second;

  assign issue          = u_dut.issue;
  assign issue_two      = u_dut.issue_two;
  assign issue_beats    = u_dut.issue_beats;
  assign page_low       = u_dut.page_low;
  assign page_high      = u_dut.page_high;
  assign release_one    = u_dut.release_one;
  assign release_two    = u_dut.release_two;
  assign release_first  = u_dut.deliver_first;
  assign release_second = u_dut.deliver_page;

  logic [DmaPages-1:0] owned_q;
  logic [DmaPages-1:0] first_q;
  logic [DmaPages-1:0] two_q;
  logic [DmaPages-1:0][DmaPageIdxW-1:0] second_q;
  logic [DmaPages-1:0][DmaBurstW-1:0] beats_q;
  logic [DmaPages-1:0] sent_q;
  logic [DmaPages-1:0] used_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      owned_q <= '0;
      first_q <= '0;
      sent_q  <= '0;
      used_q  <= '0;
    end else begin
      if (release_one) begin
        used_q[release_first] <= 1'b1;
        owned_q[release_first] <= 1'b0;
        first_q[release_first] <= 1'b0;
        sent_q[release_first]  <= 1'b0;
        if (release_two) owned_q[second_q[release_first]] <= 1'b0;
      end
      if (ar_take) sent_q[m_axi_arid] <= 1'b1;
      if (issue) begin
        owned_q[page_low] <= 1'b1;
        first_q[page_low] <= 1'b1;
        two_q[page_low]   <= issue_two;
        second_q[page_low] <= page_high;
        beats_q[page_low] <= issue_beats;
        if (issue_two) owned_q[page_high] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (!init_q) begin
`ifdef GAL_DMA_FLIGHT
      // reads in flight
      assert (inflight_q <= InflightW'(AxiReadsMax));
      assert (inflight_q + InflightW'(m_axi_arvalid) <= InflightW'(AxiReadsMax));
`endif

`ifdef GAL_DMA_ISSUE
      // a read claims only free pages, enough for its whole burst
      if (issue) begin
        assert (!owned_q[page_low]);
        assert (issue_beats != '0);
        assert (issue_beats <= DmaBurstW'(issue_two ? 2 * DmaPageBeats : DmaPageBeats));
        if (issue_two) assert (!owned_q[page_high] && page_high != page_low);
      end
`endif

`ifdef GAL_DMA_ADDRESS
      // the address goes out under its own claim, once
      if (m_axi_arvalid) begin
        assert (owned_q[m_axi_arid] && first_q[m_axi_arid] && !sent_q[m_axi_arid]);
        assert (BeatCountW'(m_axi_arlen) + BeatCountW'(1) == BeatCountW'(beats_q[m_axi_arid]));
      end
`endif

`ifdef GAL_DMA_RELEASE
      // pages are released as they were claimed, by their own read
      if (release_one) begin
        assert (owned_q[release_first] && first_q[release_first]);
        assert (release_two == two_q[release_first]);
        if (release_two) assert (release_second == second_q[release_first]);
      end
      assert (u_dut.busy_q == owned_q);
`endif

`ifdef GAL_DMA_DATA
      // and only after the last data beat of that read has arrived
      if (release_one) assert (sent_q[release_first] && bus_owed_q[release_first] == '0);
`endif
    end
  end

  // the limits are reachable within the depth
  always_comb begin
    if (!init_q) begin
      cover (inflight_q == InflightW'(AxiReadsMax));
      cover (u_dut.free_q == '0);
      cover (issue && issue_two && used_q[page_low]);
    end
  end

endmodule
