module gal_dma_gather_split
  import gal_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            accept_enable,
    input  logic            req_valid,
    output logic            req_ready,
    input  gal_gather_req_t req,
    output logic            burst_valid,
    output gal_dma_burst_t  burst,
    input  logic            burst_take,
    input  logic            burst_part
);

  localparam int unsigned BlockBeats = CceBytes / AxiBeatBytes;
  localparam int unsigned BlockLlrBeats = (CceLlrs + GatherLanes - 1) / GatherLanes;
  localparam int unsigned BlockTailLanes = CceLlrs - (BlockLlrBeats - 1) * GatherLanes;

  logic                      active_q;
  logic                      cce_mode_q;
  logic [  DmaBeatAddrW-1:0] beat_addr_q;
  logic [            EW-1:0] remaining_q;
  logic [GatherLaneIdxW-1:0] final_lanes_q;
  logic [     DmaBurstW-1:0] beats_q;
  logic [GatherLaneIdxW-1:0] tail_q;
  logic                      last_q;
  logic                      accept;

  // next burst
  logic [            EW-1:0] line_beats;
  logic [     DmaBurstW-1:0] first_room;
  logic [            EW-1:0] next_remaining;
  logic [            EW-1:0] block_count;
  logic [     DmaBurstW-1:0] block_beats;
  logic [GatherLaneIdxW-1:0] block_tail;
  logic                      block_last;
  logic [     DmaBurstW-1:0] line_first_beats;
  logic                      line_first_last;
  logic                      line_next_last;

  function automatic logic [GatherLaneIdxW-1:0] lanes_of(input logic [3:0] count);
    if (count == 4'd0) begin
      return GatherLaneIdxW'(GatherLanes);
    end
    return GatherLaneIdxW'(count);
  endfunction

  // contiguous bursts
  assign line_beats = (req.llr_count + EW'(GatherLanes - 1)) >> 4;
  assign first_room = DmaBurstW'(DmaWindowBeats) - DmaBurstW'(req.addr[7:4]);
  assign line_first_last = line_beats <= EW'(first_room);
  assign line_first_beats = line_first_last ? DmaBurstW'(line_beats) : first_room;
  assign line_next_last = next_remaining <= EW'(DmaWindowBeats);

  // cce bursts, one per block
  assign block_count = accept ? req.llr_count : next_remaining;
  assign block_last = block_count <= EW'(CceLlrs);

  // a part block is under 108 llrs, so seven bits of the count are enough
  always_comb begin
    if (block_count < EW'(CceLlrs)) begin
      block_beats = DmaBurstW'((block_count[6:0] + 7'(GatherLanes - 1)) >> 4);
      block_tail  = lanes_of(block_count[3:0]);
    end else begin
      block_beats = DmaBurstW'(BlockLlrBeats);
      block_tail  = GatherLaneIdxW'(BlockTailLanes);
    end
  end

  assign next_remaining = cce_mode_q ? remaining_q - EW'(CceLlrs) : remaining_q - EW'(beats_q);

  assign burst_valid = active_q;
  assign burst.beat_addr = beat_addr_q;
  assign burst.beats = beats_q;
  assign burst.tail_lanes = tail_q;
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

  always_ff @(posedge clk) begin
    if (accept) begin
      cce_mode_q <= req.cce_mode;
      beat_addr_q <= req.addr[AxiAddrW-1:4];
      final_lanes_q <= lanes_of(req.llr_count[3:0]);
      if (req.cce_mode) begin
        remaining_q <= req.llr_count;
        beats_q <= block_beats;
        tail_q <= block_tail;
        last_q <= block_last;
      end else begin
        remaining_q <= line_beats;
        beats_q <= line_first_beats;
        tail_q <= line_first_last ? lanes_of(req.llr_count[3:0]) : GatherLaneIdxW'(GatherLanes);
        last_q <= line_first_last;
      end
    end else if (burst_take && burst_part) begin
      beat_addr_q <= beat_addr_q + DmaBeatAddrW'(DmaPageBeats);
      remaining_q <= remaining_q - EW'(DmaPageBeats);
      beats_q <= beats_q - DmaBurstW'(DmaPageBeats);
    end else if (burst_take) begin
      remaining_q <= next_remaining;
      if (cce_mode_q) begin
        beat_addr_q <= beat_addr_q + DmaBeatAddrW'(BlockBeats);
        beats_q <= block_beats;
        tail_q <= block_tail;
        last_q <= block_last;
      end else begin
        beat_addr_q <= {beat_addr_q[DmaBeatAddrW-1:DmaBeatIdxW] + 1'b1, DmaBeatIdxW'(0)};
        beats_q <= line_next_last ? DmaBurstW'(next_remaining) : DmaBurstW'(DmaWindowBeats);
        tail_q <= line_next_last ? final_lanes_q : GatherLaneIdxW'(GatherLanes);
        last_q <= line_next_last;
      end
    end
  end

endmodule
