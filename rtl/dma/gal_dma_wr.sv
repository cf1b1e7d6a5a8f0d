module gal_dma_wr
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    input  logic             [DmaWrClients-1:0] req_valid,
    output logic             [DmaWrClients-1:0] req_ready,
    input  gal_dma_req_t     [DmaWrClients-1:0] req,
    input  logic             [DmaWrClients-1:0] beat_valid,
    output logic             [DmaWrClients-1:0] beat_ready,
    input  gal_dma_wr_beat_t [DmaWrClients-1:0] beat,
    output logic             [DmaWrClients-1:0] rsp_valid,
    input  logic             [DmaWrClients-1:0] rsp_ready,
    output logic             [DmaWrClients-1:0] rsp_err,

    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [ AxiLenW-1:0] m_axi_awlen,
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
    output logic                m_axi_bready
);

  localparam int unsigned TrackCountW = $clog2(DmaWrRspDepth + 1);
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);
  localparam int unsigned WindowSpanW = DmaReqBeatsW + 1;

  typedef struct packed {
    logic [DmaWrClientW-1:0] client;
    logic [DmaBurstW-1:0] beats;
  } order_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic last;
  } w_beat_t;

  // request split
  logic           [DmaWrClients-1:0]                       accept_enable;
  logic           [DmaWrClients-1:0]                       accept;
  logic           [DmaWrClients-1:0]                       burst_valid;
  gal_dma_burst_t [DmaWrClients-1:0]                       burst;
  logic           [DmaWrClients-1:0]                       burst_take;

  // response tracking
  logic           [DmaWrClients-1:0][DmaWrBurstCountW-1:0] request_bursts;
  logic           [DmaWrClients-1:0]                       track_push_ready;
  logic           [DmaWrClients-1:0]                       track_valid;
  logic           [DmaWrClients-1:0]                       track_pop;
  logic           [DmaWrClients-1:0][DmaWrBurstCountW-1:0] track_bursts;
  logic           [DmaWrClients-1:0][     TrackCountW-1:0] track_count;
  logic           [DmaWrClients-1:0]                       rsp_push;
  logic           [DmaWrClients-1:0]                       rsp_push_err;
  logic           [DmaWrClients-1:0][     TrackCountW-1:0] rsp_count;
  logic           [DmaWrClients-1:0]                       unused_rsp_push_ready;
  logic           [DmaWrClients-1:0]                       rsp_head_err;
  logic           [DmaWrClients-1:0][DmaWrBurstCountW-1:0] b_count_q;
  logic           [DmaWrClients-1:0]                       b_err_q;
  logic                                                    b_fire;
  logic           [DmaWrClientW-1:0]                       b_client;

  // address issue
  logic           [DmaWrClients-1:0]                       issue_request;
  logic                                                    issue_valid;
  logic           [DmaWrClientW-1:0]                       issue_client;
  logic                                                    issue;
  gal_dma_burst_t                                          issue_burst;
  logic                                                    aw_valid_q;
  logic           [DmaWrClientW-1:0]                       aw_client_q;
  logic           [DmaBeatAddrW-1:0]                       aw_beat_addr_q;
  logic           [     AxiLenW-1:0]                       aw_len_q;

  // write data
  order_t                                                  order_in;
  logic                                                    order_push_ready;
  logic                                                    order_valid;
  logic                                                    order_pop;
  order_t                                                  order_head;
  logic           [ OrderCountW-1:0]                       unused_order_count;
  logic           [   DmaBurstW-1:0]                       w_count_q;
  logic                                                    w_in_valid;
  logic                                                    w_in_ready;
  w_beat_t                                                 w_in;
  w_beat_t                                                 w_out;
  logic                                                    w_fire_in;

  // split and track every client
  for (genvar client = 0; client < DmaWrClients; client++) begin : g_client
    logic [WindowSpanW-1:0] span;

    assign accept_enable[client] = run && track_push_ready[client] &&
        (track_count[client] + rsp_count[client] < TrackCountW'(DmaWrRspDepth));
    assign accept[client] = req_valid[client] && req_ready[client];

    // bursts of a request are the 256-byte windows it touches, as writes are never cut short
    assign span = WindowSpanW'(req[client].addr[7:4]) + WindowSpanW'(req[client].beats) - 1'b1;
    assign request_bursts[client] = DmaWrBurstCountW'(span >> DmaBeatIdxW) + 1'b1;

    gal_dma_split u_split (
        .clk          (clk),
        .rst_n        (rst_n),
        .accept_enable(accept_enable[client]),
        .req_valid    (req_valid[client]),
        .req_ready    (req_ready[client]),
        .req          (req[client]),
        .burst_valid  (burst_valid[client]),
        .burst        (burst[client]),
        .burst_take   (burst_take[client]),
        .burst_part   (1'b0)
    );

    gal_fifo #(
        .Width(DmaWrBurstCountW),
        .Depth(DmaWrRspDepth)
    ) u_track (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(accept[client]),
        .push_ready(track_push_ready[client]),
        .push_data (request_bursts[client]),
        .pop_valid (track_valid[client]),
        .pop_ready (track_pop[client]),
        .pop_data  (track_bursts[client]),
        .count     (track_count[client])
    );

    gal_fifo #(
        .Width(1),
        .Depth(DmaWrRspDepth)
    ) u_rsp (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(rsp_push[client]),
        .push_ready(unused_rsp_push_ready[client]),
        .push_data (rsp_push_err[client]),
        .pop_valid (rsp_valid[client]),
        .pop_ready (rsp_ready[client]),
        .pop_data  (rsp_head_err[client]),
        .count     (rsp_count[client])
    );

    // the FIFO's entries have no reset, so the error is held at 0 while no response waits
    assign rsp_err[client] = rsp_valid[client] && rsp_head_err[client];
  end

  // address channel
  assign issue_request = burst_valid & {DmaWrClients{order_push_ready}};

  gal_dma_arb #(
      .Count(DmaWrClients)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (issue_request),
      .advance    (issue),
      .grant_valid(issue_valid),
      .grant_index(issue_client)
  );

  assign issue = issue_valid && (!aw_valid_q || m_axi_awready);
  assign issue_burst = burst[issue_client];

  // write bursts carry no lane count, and the request end is tracked by burst count
  logic unused_burst_fields;
  assign unused_burst_fields = ^{issue_burst.tail_lanes, issue_burst.req_last};

  always_comb begin
    burst_take = '0;
    if (issue) begin
      burst_take[issue_client] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (issue) begin
      aw_valid_q <= 1'b1;
    end else if (m_axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      aw_client_q <= issue_client;
      aw_beat_addr_q <= issue_burst.beat_addr;
      aw_len_q <= AxiLenW'(issue_burst.beats - 1'b1);
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid = AxiIdW'(aw_client_q);
  assign m_axi_awaddr = {aw_beat_addr_q, 4'h0};
  assign m_axi_awlen = aw_len_q;

  // data follows the address order, one client per burst
  assign order_in.client = issue_client;
  assign order_in.beats = issue_burst.beats;

  gal_fifo #(
      .Width($bits(order_t)),
      .Depth(OrderDepth)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(order_push_ready),
      .push_data (order_in),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_head),
      .count     (unused_order_count)
  );

  assign w_in_valid = order_valid && beat_valid[order_head.client];
  assign w_in.data  = beat[order_head.client].data;
  assign w_in.strb  = beat[order_head.client].strb;
  assign w_in.last  = (w_count_q + 1'b1) == order_head.beats;
  assign w_fire_in  = w_in_valid && w_in_ready;
  assign order_pop  = w_fire_in && w_in.last;

  always_comb begin
    beat_ready = '0;
    if (order_valid && w_in_ready) begin
      beat_ready[order_head.client] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_count_q <= '0;
    end else if (w_fire_in) begin
      w_count_q <= w_in.last ? '0 : w_count_q + 1'b1;
    end
  end

  gal_reg_slice #(
      .Width($bits(w_beat_t))
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  // the slice's data has no reset, so last is held at 0 while no beat is offered
  assign m_axi_wlast = m_axi_wvalid && w_out.last;

  // write responses, in order per id
  assign m_axi_bready = run;
  assign b_fire = m_axi_bvalid && run;
  assign b_client = m_axi_bid[DmaWrClientW-1:0];

  logic unused_b_fields;
  assign unused_b_fields = ^{m_axi_bid[AxiIdW-1:DmaWrClientW], m_axi_bresp[0]};

  always_comb begin
    track_pop = '0;
    rsp_push = '0;
    rsp_push_err = '0;
    for (int client = 0; client < DmaWrClients; client++) begin
      if (b_fire && b_client == DmaWrClientW'(client) && track_valid[client] &&
          (b_count_q[client] + 1'b1) == track_bursts[client]) begin
        track_pop[client] = 1'b1;
        rsp_push[client] = 1'b1;
        rsp_push_err[client] = b_err_q[client] || m_axi_bresp[1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_count_q <= '0;
      b_err_q   <= '0;
    end else begin
      for (int client = 0; client < DmaWrClients; client++) begin
        if (b_fire && b_client == DmaWrClientW'(client) && track_valid[client]) begin
          if (track_pop[client]) begin
            b_count_q[client] <= '0;
            b_err_q[client]   <= 1'b0;
          end else begin
            b_count_q[client] <= b_count_q[client] + 1'b1;
            b_err_q[client]   <= b_err_q[client] || m_axi_bresp[1];
          end
        end
      end
    end
  end

endmodule
