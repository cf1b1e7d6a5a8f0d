module gal_rrec_deint_chk #(
    parameter int unsigned Lanes = 16,
    parameter int unsigned LlrW = 6,
    parameter int unsigned EMax = 8192,
    parameter int unsigned ExcessW = 8,
    localparam int unsigned LaneW = $clog2(Lanes),
    localparam int unsigned CountW = $clog2(Lanes + 1),
    localparam int unsigned SegEW = $clog2(EMax + 1),
    localparam int unsigned InHeldW = $clog2(2 * Lanes + 1),
    localparam int unsigned OutHeldW = $clog2(4 * Lanes + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             seg_valid,
    input logic             seg_ready,
    input logic [SegEW-1:0] seg_e,
    input logic [LaneW-1:0] seg_first,

    input logic                        in_valid,
    input logic                        in_ready,
    input logic [ Lanes-1:0][LlrW-1:0] in_llr,
    input logic [CountW-1:0]           in_count,
    input logic                        in_last,
    input logic                        in_err,

    input logic                        out_valid,
    input logic                        out_ready,
    input logic [ Lanes-1:0][LlrW-1:0] out_llr,
    input logic [CountW-1:0]           out_count,
    input logic                        out_last,
    input logic                        out_err,

    input logic [  CountW-1:0] wr_count,
    input logic [  CountW-1:0] rd_count,
    input logic [ InHeldW-1:0] in_held,
    input logic [OutHeldW-1:0] out_held,
    input logic [OutHeldW-1:0] reserved_q,
    input logic                in_over_q,
    input logic [ ExcessW-1:0] in_excess_q
);

  logic seg_take;
  logic in_take;
  logic out_take;
  logic open_q;
  logic first_q;
  logic [SegEW-1:0] e_q;
  logic [LaneW-1:0] first_lane_q;
  logic [SegEW:0] in_total_q;
  logic [SegEW:0] out_total_q;
  logic [SegEW:0] in_total;
  logic [SegEW:0] out_total;
  logic [CountW-1:0] in_lanes;

  assign seg_take  = seg_valid && seg_ready;
  assign in_take   = in_valid && in_ready;
  assign out_take  = out_valid && out_ready;
  assign in_lanes  = first_q ? in_count - CountW'(first_lane_q) : in_count;
  assign in_total  = in_total_q + (SegEW + 1)'(in_lanes);
  assign out_total = out_total_q + (SegEW + 1)'(out_count);

  // handshakes
  gal_stream_chk #(
      .Width(SegEW + LaneW)
  ) u_seg (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(seg_valid),
      .ready(seg_ready),
      .data ({seg_e, seg_first})
  );

  gal_stream_chk #(
      .Width(Lanes * LlrW + CountW + 2)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data ({in_llr, in_count, in_last, in_err})
  );

  gal_stream_chk #(
      .Width(Lanes * LlrW + CountW + 2)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data ({out_llr, out_count, out_last, out_err})
  );

  // segment bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      first_q <= 1'b0;
      e_q <= '0;
      first_lane_q <= '0;
      in_total_q <= '0;
      out_total_q <= '0;
    end else begin
      if (seg_take) begin
        open_q <= 1'b1;
        first_q <= 1'b1;
        e_q <= seg_e;
        first_lane_q <= seg_first;
        in_total_q <= '0;
        out_total_q <= '0;
      end
      if (in_take) begin
        first_q <= 1'b0;
        in_total_q <= in_total;
      end
      if (out_take) begin
        out_total_q <= out_last ? '0 : out_total;
        if (out_last) open_q <= 1'b0;
      end
    end
  end

  seg_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_take |-> seg_e != '0 && seg_e <= SegEW'(EMax))
  else $error("gal_rrec_deint_chk: segment length outside 1 to %0d", EMax);

  seg_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> !seg_ready)
  else $error("gal_rrec_deint_chk: segment taken before the last one was read out");

  in_beat_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_take |-> in_count <= CountW'(Lanes) && (!first_q || in_count >= CountW'(first_lane_q)))
  else $error("gal_rrec_deint_chk: received beat count outside its lanes");

  in_within_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_take |-> open_q
          && (in_last ? in_total == (SegEW + 1)'(e_q) : in_total < (SegEW + 1)'(e_q)))
  else $error("gal_rrec_deint_chk: received LLRs do not end with the last beat at E");

  out_whole_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_count != '0 && (out_last || out_count == CountW'(Lanes)))
  else $error("gal_rrec_deint_chk: short deinterleaved beat before the last");

  out_within_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take |-> open_q
          && (out_last ? out_total == (SegEW + 1)'(e_q) : out_total < (SegEW + 1)'(e_q)))
  else $error("gal_rrec_deint_chk: deinterleaved LLRs do not end with the last beat at E");

  // staging memory is written and read in separate phases
  phases_apart :
  assert property (@(posedge clk) disable iff (!rst_n) wr_count == '0 || rd_count == '0)
  else $error("gal_rrec_deint_chk: write and read walks active together");

  // in_ready reads a copy of the input window's count beyond one beat
  held_excess_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_over_q == (in_held > InHeldW'(Lanes))
          && (!in_over_q || int'(in_excess_q) == int'(in_held) - int'(Lanes)))
  else $error("gal_rrec_deint_chk: in_ready's held count differs from the input window's");

  windows_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_held <= InHeldW'(2 * Lanes) && out_held <= reserved_q
          && reserved_q <= OutHeldW'(4 * Lanes))
  else $error("gal_rrec_deint_chk: window holds more than its slots");

  pops_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_count <= CountW'(Lanes) && InHeldW'(wr_count) <= in_held && rd_count <= CountW'(Lanes))
  else $error("gal_rrec_deint_chk: walk takes more LLRs than it may");

endmodule

bind gal_rrec_deint gal_rrec_deint_chk #(
    .Lanes(Lanes),
    .LlrW (LlrW),
    .EMax   (EMax),
    .ExcessW(SideW)
) u_chk (.*);
