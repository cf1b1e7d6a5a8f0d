module gal_dma_pack
  import gal_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    output logic              in_ready,
    input  gal_dma_buf_beat_t in_beat,
    output logic              out_valid,
    input  logic              out_ready,
    output gal_llr_beat_t     out_beat
);

  localparam int unsigned WideLanes = 2 * GatherLanes;
  localparam int unsigned ByteW = 8;

  typedef logic [GatherLanes-1:0][ChLlrW-1:0] lanes_t;
  typedef logic [WideLanes-1:0][ChLlrW-1:0] wide_lanes_t;

  lanes_t                             hold_q;
  logic          [GatherLaneIdxW-1:0] fill_q;
  logic                               hold_err_q;
  logic                               flush_q;

  lanes_t                             in_llr;
  wide_lanes_t                        shifted;
  wide_lanes_t                        combined;
  logic          [  GatherLaneIdxW:0] total;
  logic                               full;
  logic                               hold_err;
  logic                               emit;
  logic                               consume;
  logic                               slice_ready;
  gal_llr_beat_t                      emit_beat;
  gal_llr_beat_t                      slice_beat;

  // llr lanes
  always_comb begin
    for (int lane = 0; lane < GatherLanes; lane++) begin
      in_llr[lane] = in_beat.data[lane*ByteW+:ChLlrW];
    end
  end

  // append the beat after the held lanes
  assign shifted = wide_lanes_t'({lanes_t'('0), in_llr}) << (ChLlrW * int'(fill_q));

  always_comb begin
    for (int lane = 0; lane < WideLanes; lane++) begin
      if (lane < GatherLanes && GatherLaneIdxW'(lane) < fill_q) begin
        combined[lane] = hold_q[lane];
      end else begin
        combined[lane] = shifted[lane];
      end
    end
  end

  assign total = {1'b0, fill_q} + {1'b0, in_beat.lanes};
  assign full = total >= (GatherLaneIdxW + 1)'(GatherLanes);
  assign hold_err = hold_err_q && (fill_q != '0);

  // output beat
  always_comb begin
    emit_beat.llr = combined[GatherLanes-1:0];
    emit_beat.count = GatherLaneIdxW'(GatherLanes);
    emit_beat.last = 1'b0;
    emit_beat.err = hold_err || in_beat.err;
    emit = 1'b0;
    if (flush_q) begin
      emit_beat.llr = hold_q;
      emit_beat.count = fill_q;
      emit_beat.last = 1'b1;
      emit_beat.err = hold_err;
      emit = 1'b1;
    end else if (in_valid) begin
      if (full) begin
        emit_beat.last = in_beat.last && (total == (GatherLaneIdxW + 1)'(GatherLanes));
        emit = 1'b1;
      end else if (in_beat.last) begin
        emit_beat.count = GatherLaneIdxW'(total);
        emit_beat.last = 1'b1;
        emit = 1'b1;
      end
    end
  end

  assign in_ready = !flush_q && (!emit || slice_ready);
  assign consume  = in_valid && in_ready;

  // held lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q  <= '0;
      flush_q <= 1'b0;
    end else if (flush_q) begin
      if (slice_ready) begin
        fill_q  <= '0;
        flush_q <= 1'b0;
      end
    end else if (consume) begin
      if (full) begin
        fill_q  <= GatherLaneIdxW'(total - (GatherLaneIdxW + 1)'(GatherLanes));
        flush_q <= in_beat.last && (total != (GatherLaneIdxW + 1)'(GatherLanes));
      end else if (in_beat.last) begin
        fill_q <= '0;
      end else begin
        fill_q <= GatherLaneIdxW'(total);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (consume) begin
      if (full) begin
        hold_q <= combined[WideLanes-1:GatherLanes];
        hold_err_q <= in_beat.err;
      end else begin
        hold_q <= combined[GatherLanes-1:0];
        hold_err_q <= hold_err || in_beat.err;
      end
    end
  end

  gal_reg_slice #(
      .Width($bits(gal_llr_beat_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (slice_ready),
      .in_data  (emit_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (slice_beat)
  );

  // the slice keeps last and err without reset, so both are gated with the valid
  always_comb begin
    out_beat      = slice_beat;
    out_beat.last = out_valid && slice_beat.last;
    out_beat.err  = out_valid && slice_beat.err;
  end

endmodule
