module gal_dma_split
  import gal_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           accept_enable,
    input  logic           req_valid,
    output logic           req_ready,
    input  gal_dma_req_t   req,
    output logic           burst_valid,
    output gal_dma_burst_t burst,
    input  logic           burst_take,
    input  logic           burst_part
);

  logic                    active_q;
  logic [DmaBeatAddrW-1:0] beat_addr_q;
  logic [DmaReqBeatsW-1:0] remaining_q;
  logic [   DmaBurstW-1:0] beats_q;
  logic                    last_q;
  logic                    accept;
  logic [   DmaBurstW-1:0] first_room;
  logic                    first_fits;
  logic [DmaReqBeatsW-1:0] next_remaining;
  logic                    next_fits;

  // bursts stay inside one 256-byte window, which also keeps them off 4 KB boundaries
  assign first_room = DmaBurstW'(DmaWindowBeats) - DmaBurstW'(req.addr[7:4]);
  assign first_fits = req.beats <= DmaReqBeatsW'(first_room);
  assign next_remaining = remaining_q - DmaReqBeatsW'(beats_q);
  assign next_fits = next_remaining <= DmaReqBeatsW'(DmaWindowBeats);

  assign burst_valid = active_q;
  assign burst.beat_addr = beat_addr_q;
  assign burst.beats = beats_q;
  assign burst.tail_lanes = GatherLaneIdxW'(GatherLanes);
  assign burst.req_last = last_q;

  assign req_ready = !active_q && accept_enable;
  assign accept = req_valid && req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (accept) begin
      active_q <= 1'b1;
    end else if (burst_take && !burst_part && last_q) begin
      active_q <= 1'b0;
    end
  end

  // the next burst is worked out one request or burst ahead, and a part take leaves the rest of it
  always_ff @(posedge clk) begin
    if (accept) begin
      beat_addr_q <= req.addr[AxiAddrW-1:4];
      remaining_q <= req.beats;
      beats_q <= first_fits ? DmaBurstW'(req.beats) : first_room;
      last_q <= first_fits;
    end else if (burst_take && burst_part) begin
      beat_addr_q <= beat_addr_q + DmaBeatAddrW'(DmaPageBeats);
      remaining_q <= remaining_q - DmaReqBeatsW'(DmaPageBeats);
      beats_q <= beats_q - DmaBurstW'(DmaPageBeats);
    end else if (burst_take) begin
      beat_addr_q <= {beat_addr_q[DmaBeatAddrW-1:DmaBeatIdxW] + 1'b1, DmaBeatIdxW'(0)};
      remaining_q <= next_remaining;
      beats_q <= next_fits ? DmaBurstW'(next_remaining) : DmaBurstW'(DmaWindowBeats);
      last_q <= next_fits;
    end
  end

endmodule
