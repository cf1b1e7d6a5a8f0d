module gal_rrec_deint #(
    parameter  int unsigned Lanes  = 16,
    parameter  int unsigned LlrW   = 6,
    parameter  int unsigned EMax   = 8192,
    localparam int unsigned LaneW  = $clog2(Lanes),
    localparam int unsigned CountW = $clog2(Lanes + 1),
    localparam int unsigned SegEW  = $clog2(EMax + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             seg_valid,
    output logic             seg_ready,
    input  logic [SegEW-1:0] seg_e,
    input  logic [LaneW-1:0] seg_first,

    input  logic                        in_valid,
    output logic                        in_ready,
    input  logic [ Lanes-1:0][LlrW-1:0] in_llr,
    input  logic [CountW-1:0]           in_count,
    input  logic                        in_last,
    input  logic                        in_err,

    output logic                        out_valid,
    input  logic                        out_ready,
    output logic [ Lanes-1:0][LlrW-1:0] out_llr,
    output logic [CountW-1:0]           out_count,
    output logic                        out_last,
    output logic                        out_err
);

  // triangle side of the largest segment, and the widths that follow from it
  function automatic int unsigned side_of(int unsigned e);
    int unsigned side;
    side = 0;
    while (side * (side + 1) / 2 < e) side++;
    return side;
  endfunction

  localparam int unsigned SideMax = side_of(EMax);
  localparam int unsigned SideW = $clog2(SideMax + 1);
  localparam int unsigned SearchW = $clog2(SideMax);
  localparam int unsigned TriW = $clog2(SideMax * (SideMax + 1) / 2 + 1);
  localparam int unsigned RowBlocks = (SideMax + Lanes - 1) / Lanes;
  localparam int unsigned BlockW = $clog2(RowBlocks + 1);
  localparam int unsigned BankDepth = Lanes * RowBlocks * (RowBlocks + 1) / 2
      - (RowBlocks * Lanes - SideMax) * RowBlocks;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned InSlots = 2 * Lanes;
  localparam int unsigned OutSlots = 4 * Lanes;
  localparam int unsigned InHeldW = $clog2(InSlots + 1);
  localparam int unsigned OutHeldW = $clog2(OutSlots + 1);
  localparam int unsigned DrainCycles = 3;
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);

  typedef enum logic [2:0] {
    DEINT_IDLE,
    DEINT_SIDE,
    DEINT_ROW,
    DEINT_LOAD,
    DEINT_WRITE,
    DEINT_DRAIN,
    DEINT_READ,
    DEINT_DONE
  } deint_state_e;

  function automatic logic [SideMax-1:0][TriW-1:0] triangle_table();
    for (int t = 0; t < SideMax; t++) begin
      triangle_table[t] = TriW'(t * (t + 1) / 2);
    end
  endfunction

  localparam logic [SideMax-1:0][TriW-1:0] Triangle = triangle_table();

  // First bank address of a row of length v + 1. Rows of length 1 to v take
  // ceil(length / Lanes) addresses each, which sums to (q + 1) * (Lanes / 2 * q + r).
  function automatic logic [BankAddrW-1:0] row_base(logic [SideW-1:0] v);
    logic [BlockW-1:0] q;
    logic [ LaneW-1:0] r;
    q = BlockW'(v >> LaneW);
    r = v[LaneW-1:0];
    return BankAddrW'((BankAddrW'(q) + BankAddrW'(1)) * (BankAddrW'(q) * BankAddrW'(Lanes / 2)
                      + BankAddrW'(r)));
  endfunction

  deint_state_e state_q;
  logic seg_ready_q;
  logic [SegEW-1:0] e_q;
  logic [LaneW-1:0] first_q;
  logic first_beat_q;
  logic in_done_q;
  logic err_q;
  logic [SearchW-1:0] step_q;
  logic [SearchW-1:0] found_q;
  logic [TriW-1:0] found_tri_q;
  logic [TriW:0] key_q;
  logic [SideW-1:0] side_q;
  logic [SideW-1:0] last_row_q;
  logic [SideW-1:0] last_len_q;

  logic [SideW-1:0] wr_col_q;
  logic [SideW-1:0] wr_row_q;
  logic [SideW-1:0] wr_left_q;
  logic wr_walk_q;
  logic [DrainW-1:0] drain_q;

  logic rd_walk_q;
  logic [SideW-1:0] rd_row_q;
  logic [SideW-1:0] rd_col_q;
  logic [SideW-1:0] rd_len_q;
  logic [SideW-1:0] rd_span_q;
  logic [BankAddrW-1:0] rd_base_q;
  logic [OutHeldW-1:0] reserved_q;

  logic seg_take;
  logic in_take;
  logic out_take;
  logic [SearchW-1:0] candidate;
  logic candidate_below;
  logic [SearchW-1:0] found_next;
  logic [TriW-1:0] found_tri_next;
  logic [TriW-1:0] null_count;
  logic [SideW-1:0] last_row;
  logic [SideW-1:0] last_len;

  logic [Lanes-1:0][LlrW-1:0] in_aligned;
  logic [CountW-1:0] in_lanes;
  logic [InHeldW-1:0] in_held;
  logic [InHeldW-1:0] in_held_next;
  logic in_over_q;
  logic [SideW-1:0] in_excess_q;
  logic [Lanes-1:0][LlrW-1:0] in_front;
  logic [CountW-1:0] wr_count;
  logic [SideW-1:0] wr_left;
  logic wr_col_end;
  logic [SideW-1:0] wr_col_next;
  logic [SideW-1:0] wr_height_next;

  logic [CountW-1:0] rd_count;
  logic [SideW-1:0] rd_left;
  logic [CountW-1:0] rd_want;
  logic [OutHeldW-1:0] rd_room_kept;
  logic [OutHeldW-1:0] rd_room_taken;
  logic [CountW-1:0] rd_fit_kept;
  logic [CountW-1:0] rd_fit_taken;
  logic rd_end_kept;
  logic rd_end_taken;
  logic rd_row_end;
  logic [OutHeldW-1:0] out_held;
  logic [Lanes-1:0][LlrW-1:0] out_front;
  logic [CountW-1:0] out_pop;
  logic rd_valid;
  logic [CountW-1:0] rd_lanes;
  logic [Lanes-1:0][LlrW-1:0] rd_llr;
  logic out_final;

  assign seg_take = seg_valid && seg_ready_q;
  assign in_take = in_valid && in_ready;
  assign out_take = out_valid && out_ready;

  // side and last row search
  assign candidate = found_q | (SearchW'(1) << step_q);
  assign candidate_below = {1'b0, Triangle[candidate]} < key_q;
  assign found_next = candidate_below ? candidate : found_q;
  assign found_tri_next = candidate_below ? Triangle[candidate] : found_tri_q;

  // the side is one more than the largest t with t(t + 1) / 2 below E
  assign null_count = found_tri_next + TriW'(found_next) + TriW'(1) - TriW'(e_q);
  assign last_row = side_q - SideW'(1) - SideW'(found_q);
  assign last_len = SideW'(found_q) + SideW'(1)
      - SideW'(key_q - (TriW + 1)'(1) - (TriW + 1)'(found_tri_q));

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DEINT_IDLE;
      seg_ready_q <= 1'b0;
      e_q <= '0;
      first_q <= '0;
      step_q <= '0;
      found_q <= '0;
      found_tri_q <= '0;
      key_q <= '0;
      side_q <= '0;
      last_row_q <= '0;
      last_len_q <= '0;
      drain_q <= '0;
    end else begin
      unique case (state_q)
        DEINT_IDLE: begin
          seg_ready_q <= !seg_take;
          if (seg_take) begin
            e_q <= seg_e;
            first_q <= seg_first;
            key_q <= (TriW + 1)'(seg_e);
            step_q <= SearchW'(SearchW - 1);
            found_q <= '0;
            found_tri_q <= '0;
            state_q <= DEINT_SIDE;
          end
        end

        DEINT_SIDE, DEINT_ROW: begin
          found_q <= found_next;
          found_tri_q <= found_tri_next;
          step_q <= step_q - SearchW'(1);
          if (step_q == '0) begin
            state_q <= (state_q == DEINT_SIDE) ? DEINT_ROW : DEINT_LOAD;
          end
        end

        DEINT_LOAD: begin
          last_row_q <= last_row;
          last_len_q <= last_len;
          state_q <= DEINT_WRITE;
        end

        DEINT_WRITE: begin
          if (wr_col_end && wr_col_q == side_q - SideW'(1)) begin
            drain_q <= DrainW'(DrainCycles);
            state_q <= DEINT_DRAIN;
          end
        end

        DEINT_DRAIN: begin
          drain_q <= drain_q - DrainW'(1);
          if (drain_q == DrainW'(1)) begin
            state_q <= DEINT_READ;
          end
        end

        DEINT_READ: begin
          if (rd_row_end && rd_row_q == last_row_q) begin
            state_q <= DEINT_DONE;
          end
        end

        DEINT_DONE: begin
          if (out_take && out_last) begin
            seg_ready_q <= 1'b1;
            state_q <= DEINT_IDLE;
          end
        end

        default: state_q <= DEINT_IDLE;
      endcase

      // the second search starts from the side found by the first
      if (state_q == DEINT_SIDE && step_q == '0) begin
        step_q <= SearchW'(SearchW - 1);
        found_q <= '0;
        found_tri_q <= '0;
        side_q <= SideW'(found_next) + SideW'(1);
        key_q <= (TriW + 1)'(null_count) + (TriW + 1)'(1);
      end
    end
  end

  // received stream, aligned to lane 0 and counted
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      in_aligned[l] = first_beat_q ? in_llr[(l+int'(first_q))%Lanes] : in_llr[l];
    end
  end

  assign in_lanes = first_beat_q ? in_count - CountW'(first_q) : in_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_beat_q <= 1'b0;
      in_done_q <= 1'b1;
      err_q <= 1'b0;
    end else if (seg_take) begin
      first_beat_q <= 1'b1;
      in_done_q <= 1'b0;
      err_q <= 1'b0;
    end else if (in_take) begin
      first_beat_q <= 1'b0;
      in_done_q <= in_last;
      err_q <= err_q || in_err;
    end
  end

  // the test in_held - wr_count <= Lanes, written without wr_count so that in_ready meets its
  // output budget. with more than Lanes held, wr_count is the smaller of Lanes and wr_left. the
  // held count beyond Lanes is kept in registers of its own beside the input window, because
  // the window's count drives its shifters and arrives too late through their buffers
  assign in_held_next = in_held - InHeldW'(wr_count) + (in_take ? InHeldW'(in_lanes) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_over_q   <= 1'b0;
      in_excess_q <= '0;
    end else begin
      in_over_q   <= in_held_next > InHeldW'(Lanes);
      in_excess_q <= SideW'(in_held_next) - SideW'(Lanes);
    end
  end

  assign in_ready = !in_done_q && (!in_over_q || (wr_walk_q && wr_left_q >= in_excess_q));

  gal_rrec_deint_window #(
      .Lanes(Lanes),
      .LlrW (LlrW),
      .Slots(InSlots)
  ) u_in_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(in_take),
      .push_count(in_lanes),
      .push_llr  (in_aligned),
      .pop_valid (wr_count != '0),
      .pop_count (wr_count),
      .held      (in_held),
      .front     (in_front)
  );

  // column walk. a column's height is its triangle height, cut at the last row. the rows left
  // are counted down in a register of their own, because in_ready compares them with no time
  // for a subtraction
  assign wr_left = wr_left_q;
  always_comb begin
    wr_count = '0;
    if (wr_walk_q) begin
      wr_count = CountW'(Lanes);
      if (wr_left < SideW'(wr_count)) wr_count = CountW'(wr_left);
      if (in_held < InHeldW'(wr_count)) wr_count = CountW'(in_held);
    end
  end

  assign wr_col_end  = wr_walk_q && (wr_count != '0) && (SideW'(wr_count) == wr_left);
  assign wr_col_next = (state_q == DEINT_LOAD) ? '0 : wr_col_q + SideW'(1);

  always_comb begin
    logic [SideW-1:0] full_height;
    logic [SideW-1:0] cut_height;
    full_height = side_q - wr_col_next;
    cut_height = last_row + ((wr_col_next < last_len) ? SideW'(1) : '0);
    wr_height_next = (cut_height < full_height) ? cut_height : full_height;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_walk_q <= 1'b0;
      wr_col_q  <= '0;
      wr_row_q  <= '0;
      wr_left_q <= '0;
    end else if (state_q == DEINT_LOAD) begin
      wr_walk_q <= 1'b1;
      wr_col_q  <= '0;
      wr_row_q  <= '0;
      wr_left_q <= wr_height_next;
    end else if (wr_col_end) begin
      wr_walk_q <= wr_col_q != side_q - SideW'(1);
      wr_col_q  <= wr_col_next;
      wr_row_q  <= '0;
      wr_left_q <= wr_height_next;
    end else if (wr_count != '0) begin
      wr_row_q  <= wr_row_q + SideW'(wr_count);
      wr_left_q <= wr_left_q - SideW'(wr_count);
    end
  end

  // row walk
  assign rd_left = rd_len_q - rd_col_q;
  assign rd_want = (rd_left < SideW'(Lanes)) ? CountW'(rd_left) : CountW'(Lanes);

  // a read takes what fits in the output window rather than wait for room for a whole group.
  // after a row that ends off a group boundary the window keeps a part beat, and four whole
  // groups in flight, which the read-out needs at full rate, no longer fit beside it
  assign rd_room_kept = OutHeldW'(OutSlots) - reserved_q;
  assign rd_room_taken = rd_room_kept + OutHeldW'(out_count);
  assign rd_fit_kept = (OutHeldW'(rd_want) <= rd_room_kept) ? rd_want : CountW'(rd_room_kept);
  assign rd_fit_taken = (OutHeldW'(rd_want) <= rd_room_taken) ? rd_want : CountW'(rd_room_taken);
  assign rd_end_kept = (rd_fit_kept != '0) && (SideW'(rd_fit_kept) == rd_left);
  assign rd_end_taken = (rd_fit_taken != '0) && (SideW'(rd_fit_taken) == rd_left);

  // out_ready arrives late in the cycle, so it only selects between counts from registers
  assign rd_count = !rd_walk_q ? '0 : out_take ? rd_fit_taken : rd_fit_kept;
  assign rd_row_end = rd_walk_q && (out_take ? rd_end_taken : rd_end_kept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_walk_q  <= 1'b0;
      rd_row_q   <= '0;
      rd_col_q   <= '0;
      rd_len_q   <= '0;
      rd_span_q  <= '0;
      rd_base_q  <= '0;
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q - OutHeldW'(out_pop) + OutHeldW'(rd_count);
      if (state_q == DEINT_DRAIN && drain_q == DrainW'(1)) begin
        rd_walk_q <= 1'b1;
        rd_row_q  <= '0;
        rd_col_q  <= '0;
        rd_len_q  <= (last_row_q == '0) ? last_len_q : side_q;
        rd_span_q <= side_q - SideW'(1);
        rd_base_q <= row_base(side_q - SideW'(1));
      end else if (rd_row_end) begin
        rd_walk_q <= rd_row_q != last_row_q;
        rd_row_q  <= rd_row_q + SideW'(1);
        rd_col_q  <= '0;
        rd_len_q  <= (rd_row_q + SideW'(1) == last_row_q) ? last_len_q : rd_span_q;
        rd_span_q <= rd_span_q - SideW'(1);
        rd_base_q <= rd_base_q - ((BankAddrW'(rd_span_q) + BankAddrW'(Lanes - 1)) >> LaneW);
      end else if (rd_count != '0) begin
        rd_col_q <= rd_col_q + SideW'(rd_count);
      end
    end
  end

  gal_rrec_deint_banks #(
      .Lanes    (Lanes),
      .LlrW     (LlrW),
      .SideW    (SideW),
      .BankDepth(BankDepth)
  ) u_banks (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_count(wr_count),
      .wr_side (side_q),
      .wr_row  (wr_row_q),
      .wr_col  (wr_col_q),
      .wr_llr  (in_front),
      .rd_count(rd_count),
      .rd_skew (rd_row_q[LaneW-1:0] + rd_col_q[LaneW-1:0]),
      .rd_col  (rd_col_q),
      .rd_base (rd_base_q),
      .rd_valid(rd_valid),
      .rd_lanes(rd_lanes),
      .rd_llr  (rd_llr)
  );

  gal_rrec_deint_window #(
      .Lanes(Lanes),
      .LlrW (LlrW),
      .Slots(OutSlots)
  ) u_out_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_valid),
      .push_count(rd_lanes),
      .push_llr  (rd_llr),
      .pop_valid (out_take),
      .pop_count (out_count),
      .held      (out_held),
      .front     (out_front)
  );

  // deinterleaved stream in whole beats, the last one short
  assign out_final = (state_q == DEINT_DONE) && (reserved_q == out_held);
  assign out_valid = (out_held >= OutHeldW'(Lanes)) || (out_final && out_held != '0);
  assign out_count = (out_held >= OutHeldW'(Lanes)) ? CountW'(Lanes) : CountW'(out_held);
  assign out_last  = out_final && (out_held <= OutHeldW'(Lanes));
  assign out_err   = err_q;
  assign out_pop   = out_take ? out_count : '0;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      out_llr[l] = (CountW'(l) < out_count) ? out_front[l] : '0;
    end
  end

  assign seg_ready = seg_ready_q;

endmodule
