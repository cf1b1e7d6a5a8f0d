module gal_dma_chk
  import gal_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic             [DmaRdChannels-2:0] rd_req_valid,
    input logic             [DmaRdChannels-2:0] rd_req_ready,
    input gal_dma_req_t     [DmaRdChannels-2:0] rd_req,
    input logic                                 gather_req_valid,
    input logic                                 gather_req_ready,
    input gal_gather_req_t                      gather_req,
    input logic             [ DmaWrClients-1:0] wr_req_valid,
    input logic             [ DmaWrClients-1:0] wr_req_ready,
    input gal_dma_req_t     [ DmaWrClients-1:0] wr_req,
    input logic             [ DmaWrClients-1:0] wr_beat_valid,
    input logic             [ DmaWrClients-1:0] wr_beat_ready,
    input gal_dma_wr_beat_t [ DmaWrClients-1:0] wr_beat
);

  localparam int unsigned CceBlocksMax = 16;

  // client requests
  for (genvar client = 0; client < DmaRdChannels - 1; client++) begin : g_rd
    rd_req_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid[client] |-> rd_req[client].beats != '0 && rd_req[client].addr[3:0] == '0)
    else $error("%m: read request of client %0d with no beats or unaligned", client);
  end

  for (genvar client = 0; client < DmaWrClients; client++) begin : g_wr
    wr_req_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[client] |-> wr_req[client].beats != '0 && wr_req[client].addr[3:0] == '0)
    else $error("%m: write request of client %0d with no beats or unaligned", client);
  end

  gather_req_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_req_valid |-> gather_req.llr_count != '0 && gather_req.addr[3:0] == '0 &&
      (gather_req.cce_mode ?
          gather_req.addr[6:0] == '0 && gather_req.llr_count <= EW'(CceLlrs * CceBlocksMax) :
          gather_req.llr_count <= EW'(EMax)))
  else $error("%m: gather request out of range");

  // nothing accepted in reset
  // from the first clock edge on, because the asynchronous reset has no edge to act on when
  // rst_n is already low at time zero
  logic ready_in_reset_armed_q = 1'b0;

  always @(posedge clk) ready_in_reset_armed_q <= 1'b1;

  ready_in_reset :
  assert property (@(posedge clk) ready_in_reset_armed_q && !rst_n |->
      !(|rd_req_ready) && !gather_req_ready && !(|wr_req_ready) && !(|wr_beat_ready))
  else $error("%m: ready high during reset");

  // write beats mark the end of their request
  int unsigned request_beats_q[DmaWrClients][$];
  int unsigned beat_count_q[DmaWrClients];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int client = 0; client < DmaWrClients; client++) begin
        request_beats_q[client].delete();
        beat_count_q[client] <= 0;
      end
    end else begin
      for (int client = 0; client < DmaWrClients; client++) begin
        if (wr_req_valid[client] && wr_req_ready[client]) begin
          request_beats_q[client].push_back(int'(wr_req[client].beats));
        end
        if (wr_beat_valid[client] && wr_beat_ready[client]) begin
          if (request_beats_q[client].size() == 0) begin
            $error("%m: write beat of client %0d taken with no request", client);
          end else if (wr_beat[client].last !=
                       (beat_count_q[client] + 1 == request_beats_q[client][0])) begin
            $error("%m: write beat %0d of client %0d has last %0b for a %0d-beat request",
                   beat_count_q[client], client, wr_beat[client].last, request_beats_q[client][0]);
          end
          if (request_beats_q[client].size() != 0 &&
              beat_count_q[client] + 1 == request_beats_q[client][0]) begin
            void'(request_beats_q[client].pop_front());
            beat_count_q[client] <= 0;
          end else begin
            beat_count_q[client] <= beat_count_q[client] + 1;
          end
        end
      end
    end
  end

endmodule

// attached to every gal_dma that is compiled with this file
bind gal_dma gal_dma_chk u_dma_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_req_valid    (rd_req_valid),
    .rd_req_ready    (rd_req_ready),
    .rd_req          (rd_req),
    .gather_req_valid(srch_dma_gather_req_valid),
    .gather_req_ready(dma_srch_gather_req_ready),
    .gather_req      (srch_dma_gather_req),
    .wr_req_valid    (wr_req_valid),
    .wr_req_ready    (wr_req_ready),
    .wr_req          (wr_req),
    .wr_beat_valid   (wr_beat_valid),
    .wr_beat_ready   (wr_beat_ready),
    .wr_beat         (wr_beat)
);
