module gal_rrec
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          srch_rrec_fill_valid,
    output logic          rrec_srch_fill_ready,
    input  gal_fill_req_t srch_rrec_fill,

    output logic           rrec_srch_filled_valid,
    input  logic           srch_rrec_filled_ready,
    output gal_fill_done_t rrec_srch_filled,

    input  logic          dma_rrec_llr_valid,
    output logic          rrec_dma_llr_ready,
    input  gal_llr_beat_t dma_rrec_llr,

    input  logic [EngineCount-1:0]                            tree_rrec_root_rd_en,
    input  logic [EngineCount-1:0][EnginePairW-1:0]           tree_rrec_root_rd_buffer,
    input  logic [EngineCount-1:0][   RootRowW-1:0]           tree_rrec_root_rd_row_a,
    input  logic [EngineCount-1:0][   RootRowW-1:0]           tree_rrec_root_rd_row_b,
    output logic [EngineCount-1:0][    FgWidth-1:0][LlrW-1:0] rrec_tree_root_rd_data_a,
    output logic [EngineCount-1:0][    FgWidth-1:0][LlrW-1:0] rrec_tree_root_rd_data_b
);

  localparam int unsigned Lanes = GatherLanes;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned BeatIdxW = DecLogNMax - LaneW;
  localparam int unsigned LogNCount = DecLogNMax - DecLogNMin + 1;
  localparam int unsigned BeatCount = DecNMax / GatherLanes;
  localparam int unsigned Segments = DecNMax / Lanes;
  localparam int unsigned SegW = $clog2(Segments);
  localparam logic signed [LlrW-1:0] LlrPosMax = LlrW'(LlrMaxVal);
  localparam logic signed [LlrW:0] SumPosMax = (LlrW + 1)'(LlrMaxVal);
  localparam logic signed [LlrW:0] SumNegMax = -(LlrW + 1)'(LlrMaxVal);

  typedef enum logic [2:0] {
    FILL_IDLE,
    FILL_CLEAR,
    FILL_STREAM,
    FILL_FLUSH,
    FILL_DRAIN,
    FILL_DONE
  } fill_state_e;

  // TS 38.212 Table 5.4.1.1-1
  localparam logic [4:0] SubBlock[32] = '{
      5'd0,
      5'd1,
      5'd2,
      5'd4,
      5'd3,
      5'd5,
      5'd6,
      5'd7,
      5'd8,
      5'd16,
      5'd9,
      5'd17,
      5'd10,
      5'd18,
      5'd11,
      5'd19,
      5'd12,
      5'd20,
      5'd13,
      5'd21,
      5'd14,
      5'd22,
      5'd15,
      5'd23,
      5'd24,
      5'd25,
      5'd26,
      5'd28,
      5'd27,
      5'd29,
      5'd30,
      5'd31
  };

  // The root buffer is DecNMax / 16 segments of 16 entries, and entry 16 * g + (j ^
  // SlotSwizzle[g]) is slot j of segment g. Slot j is fed by one write lane only. The swizzle
  // is printed by gal_rrec_slot_gen.py for N = 1,024, which searches for one under which no
  // aligned beat of any code length puts two lanes into the same slot. A build with a smaller
  // DecNMax uses the first entries, as segment g only holds codes of N above 16 * g.
  localparam logic [LaneW-1:0] SlotSwizzle[64] = '{
      4'd0,
      4'd12,
      4'd0,
      4'd0,
      4'd8,
      4'd8,
      4'd0,
      4'd12,
      4'd0,
      4'd0,
      4'd8,
      4'd0,
      4'd0,
      4'd0,
      4'd8,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0,
      4'd0
  };

  // tree position J(m) of interleaved index m = 16 * beat + lane
  function automatic int unsigned position(int unsigned n_log2, int unsigned beat,
                                           int unsigned lane);
    int unsigned block_log2;
    int unsigned m;
    block_log2 = n_log2 - 5;
    m = ((beat % ((1 << n_log2) / Lanes)) * Lanes) + lane;
    return (int'(SubBlock[m>>block_log2]) << block_log2) | (m & ((1 << block_log2) - 1));
  endfunction

  // per code length and aligned beat, the lane and segment of every slot
  function automatic logic [LogNCount-1:0][BeatCount-1:0][Lanes-1:0][LaneW-1:0] source_lane_table();
    for (int n = 0; n < LogNCount; n++) begin
      for (int b = 0; b < BeatCount; b++) begin
        for (int l = 0; l < Lanes; l++) begin
          int unsigned p;
          p = position(n + DecLogNMin, b, l);
          source_lane_table[n][b][(p%Lanes)^int'(SlotSwizzle[p/Lanes])] = LaneW'(l);
        end
      end
    end
  endfunction

  function automatic logic [LogNCount-1:0][BeatCount-1:0][Lanes-1:0][SegW-1:0] source_seg_table();
    for (int n = 0; n < LogNCount; n++) begin
      for (int b = 0; b < BeatCount; b++) begin
        for (int l = 0; l < Lanes; l++) begin
          int unsigned p;
          p = position(n + DecLogNMin, b, l);
          source_seg_table[n][b][(p%Lanes)^int'(SlotSwizzle[p/Lanes])] = SegW'(p / Lanes);
        end
      end
    end
  endfunction

  // per code length and aligned beat, the lowest and highest row it writes, and for every
  // slot whether its row is the highest one
  function automatic logic [LogNCount-1:0][BeatCount-1:0][1:0][RootRowW-1:0] beat_row_table();
    for (int n = 0; n < LogNCount; n++) begin
      for (int b = 0; b < BeatCount; b++) begin
        beat_row_table[n][b][0] = RootRowW'(RootRows - 1);
        beat_row_table[n][b][1] = '0;
        for (int l = 0; l < Lanes; l++) begin
          int unsigned row;
          row = position(n + DecLogNMin, b, l) / FgWidth;
          if (row < beat_row_table[n][b][0]) beat_row_table[n][b][0] = RootRowW'(row);
          if (row > beat_row_table[n][b][1]) beat_row_table[n][b][1] = RootRowW'(row);
        end
      end
    end
  endfunction

  localparam logic [LogNCount-1:0][BeatCount-1:0][1:0][RootRowW-1:0] BeatRows = beat_row_table();

  function automatic logic [LogNCount-1:0][BeatCount-1:0][Lanes-1:0] source_port_table();
    for (int n = 0; n < LogNCount; n++) begin
      for (int b = 0; b < BeatCount; b++) begin
        for (int l = 0; l < Lanes; l++) begin
          int unsigned p;
          p = position(n + DecLogNMin, b, l);
          source_port_table[n][b][(p%Lanes)^int'(SlotSwizzle[p/Lanes])] =
              (p / FgWidth) != int'(BeatRows[n][b][0]);
        end
      end
    end
  endfunction

  localparam logic [LogNCount-1:0][BeatCount-1:0][Lanes-1:0][LaneW-1:0] SourceLane =
      source_lane_table();
  localparam logic [LogNCount-1:0][BeatCount-1:0][Lanes-1:0] SourcePort = source_port_table();
  localparam logic [LogNCount-1:0][BeatCount-1:0][Lanes-1:0][SegW-1:0] SourceSeg =
      source_seg_table();

  fill_state_e state_q;
  gal_fill_req_t job_q;
  logic fill_ready_q;
  logic llr_ready_q;
  logic filled_valid_q;
  logic err_q;
  logic preset_q;
  logic [LaneW-1:0] shift_q;
  logic [LogNCount-1:0] code_hot_q;
  logic [Segments-1:0] code_segs_q;
  logic [BeatIdxW-1:0] beat_q;
  logic [BeatIdxW-1:0] beat_wrap_q;
  logic [Lanes-1:0] carry_valid_q;
  logic [Lanes-1:0][LlrW-1:0] carry_llr_q;
  logic wr_valid_s1;
  logic [Lanes-1:0] slot_valid_s1;
  logic [Lanes-1:0][SegW-1:0] slot_seg_s1;
  logic [Lanes-1:0][LlrW-1:0] slot_llr_s1;
  logic [Lanes-1:0][LlrW-1:0] slot_old_s1;

  logic fill_take;
  logic beat_take;
  logic filled_take;
  logic root_clear;
  logic wr_load;
  logic [EW:0] code_len;
  logic [EW:0] punct_offset;
  logic [Lanes-1:0] beat_mask;
  logic [Lanes-1:0] rot_valid;
  logic [Lanes-1:0][LlrW-1:0] rot_llr;
  logic [Lanes-1:0] lane_high;
  logic [Lanes-1:0] aligned_valid;
  logic [Lanes-1:0][LlrW-1:0] aligned_llr;
  logic [BeatCount-1:0] beat_hot;
  logic [Lanes-1:0][Lanes-1:0] slot_lane_hot;
  logic [Lanes-1:0] slot_valid;
  logic [Lanes-1:0][SegW-1:0] slot_seg;
  logic [Lanes-1:0][LlrW-1:0] slot_llr;
  logic [Lanes-1:0] slot_port;
  logic [1:0][RootRowW-1:0] beat_rows;
  logic [BeatIdxW-1:0] beat_next;
  logic stream_rows;
  logic [PairCount-1:0][1:0][FgWidth-1:0][LlrW-1:0] row_data;
  logic [1:0][FgWidth-1:0][LlrW-1:0] fill_row_data;
  logic [Lanes-1:0][FgWidth-1:0] slot_row_lane;
  logic [Lanes-1:0][LlrW-1:0] slot_old;
  logic [Lanes-1:0][LlrW-1:0] slot_wr_data;
  logic [Lanes-1:0][Segments-1:0] slot_seg_en;

  assign fill_take = srch_rrec_fill_valid && fill_ready_q;
  assign beat_take = dma_rrec_llr_valid && llr_ready_q;
  assign filled_take = filled_valid_q && srch_rrec_filled_ready;
  assign root_clear = (state_q == FILL_CLEAR);
  assign wr_load = beat_take || (state_q == FILL_FLUSH);
  assign stream_rows = (state_q == FILL_STREAM) || (state_q == FILL_FLUSH);

  assign code_len = (EW + 1)'(1) << job_q.n_log2;
  assign punct_offset = code_len - (EW + 1)'(job_q.e);
  assign beat_next = (beat_q == beat_wrap_q) ? '0 : beat_q + BeatIdxW'(1);

  // lane mask of the incoming beat
  always_comb begin
    beat_mask = '0;
    for (int l = 0; l < Lanes; l++) begin
      beat_mask[l] = (l < dma_rrec_llr.count);
    end
  end

  // rotate by the puncturing offset
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      rot_valid[l] = beat_mask[(l+Lanes-int'(shift_q))%Lanes];
      rot_llr[l]   = LlrW'(signed'(dma_rrec_llr.llr[(l+Lanes-int'(shift_q))%Lanes]));
      lane_high[l] = (l >= int'(shift_q));
    end
  end

  // aligned beat, lane l at interleaved index 16 * beat + l
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      if (state_q != FILL_FLUSH && lane_high[l]) begin
        aligned_valid[l] = rot_valid[l];
        aligned_llr[l]   = rot_llr[l];
      end else begin
        aligned_valid[l] = carry_valid_q[l];
        aligned_llr[l]   = carry_llr_q[l];
      end
    end
  end

  // Route lanes to slots. The tables are read as and-or terms of one-hot selects, because a
  // plain index makes synthesis infer a ROM larger than the flow accepts.
  assign beat_hot = BeatCount'(1) << beat_q;

  // one block per slot, to keep each loop nest under the unroll limit of the synthesis front
  // end at N = 1,024
  for (genvar j = 0; j < Lanes; j++) begin : g_slot_route
    logic [Lanes-1:0] lane_hot;
    logic [SegW-1:0] seg;

    always_comb begin
      lane_hot = '0;
      seg = '0;
      for (int n = 0; n < LogNCount; n++) begin
        for (int b = 0; b < BeatCount; b++) begin
          lane_hot |= {Lanes{code_hot_q[n] & beat_hot[b]}} & (Lanes'(1) << SourceLane[n][b][j]);
          seg |= {SegW{code_hot_q[n] & beat_hot[b]}} & SourceSeg[n][b][j];
        end
      end
    end

    assign slot_lane_hot[j] = lane_hot;
    assign slot_seg[j] = seg;
  end

  always_comb begin
    slot_port = '0;
    beat_rows = '0;
    for (int n = 0; n < LogNCount; n++) begin
      for (int b = 0; b < BeatCount; b++) begin
        slot_port |= {Lanes{code_hot_q[n] & beat_hot[b]}} & SourcePort[n][b];
        for (int r = 0; r < 2; r++) begin
          beat_rows[r] |= {RootRowW{code_hot_q[n] & beat_hot[b]}} & BeatRows[n][b][r];
        end
      end
    end
  end

  always_comb begin
    slot_valid = '0;
    slot_llr   = '0;
    for (int j = 0; j < Lanes; j++) begin
      for (int l = 0; l < Lanes; l++) begin
        slot_valid[j] |= slot_lane_hot[j][l] & aligned_valid[l];
        slot_llr[j] |= {LlrW{slot_lane_hot[j][l]}} & aligned_llr[l];
      end
    end
  end

  // fill control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FILL_IDLE;
      fill_ready_q <= 1'b0;
      llr_ready_q <= 1'b0;
      filled_valid_q <= 1'b0;
      err_q <= 1'b0;
      preset_q <= 1'b0;
      job_q <= '0;
      shift_q <= '0;
      code_hot_q <= '0;
      code_segs_q <= '0;
      beat_q <= '0;
      beat_wrap_q <= '0;
      carry_valid_q <= '0;
    end else begin
      unique case (state_q)
        FILL_IDLE: begin
          fill_ready_q <= !fill_take;
          if (fill_take) begin
            job_q <= srch_rrec_fill;
            code_hot_q <= LogNCount'(1) << (srch_rrec_fill.n_log2 - LogNW'(DecLogNMin));
            for (int g = 0; g < Segments; g++) begin
              code_segs_q[g] <= ((g * Lanes) >> srch_rrec_fill.n_log2) == 0;
            end
            state_q <= FILL_CLEAR;
          end
        end

        FILL_CLEAR: begin
          err_q <= 1'b0;
          preset_q <= (job_q.mode == RM_SHORTENING);
          carry_valid_q <= '0;
          beat_wrap_q <= BeatIdxW'((code_len >> LaneW) - (EW + 1)'(1));
          if (job_q.mode == RM_PUNCTURING) begin
            shift_q <= punct_offset[LaneW-1:0];
            beat_q  <= BeatIdxW'(punct_offset >> LaneW);
          end else begin
            shift_q <= '0;
            beat_q  <= '0;
          end
          llr_ready_q <= 1'b1;
          state_q <= FILL_STREAM;
        end

        FILL_STREAM: begin
          preset_q <= 1'b0;
          if (beat_take) begin
            err_q <= err_q || dma_rrec_llr.err;
            carry_valid_q <= rot_valid & ~lane_high;
            beat_q <= beat_next;
            if (dma_rrec_llr.last) begin
              llr_ready_q <= 1'b0;
              state_q <= FILL_FLUSH;
            end
          end
        end

        FILL_FLUSH: begin
          state_q <= FILL_DRAIN;
        end

        // the last write lands at the end of this cycle
        FILL_DRAIN: begin
          filled_valid_q <= 1'b1;
          state_q <= FILL_DONE;
        end

        FILL_DONE: begin
          if (filled_take) begin
            filled_valid_q <= 1'b0;
            fill_ready_q <= 1'b1;
            state_q <= FILL_IDLE;
          end
        end

        default: state_q <= FILL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      carry_llr_q <= rot_llr;
    end
  end

  // routed write beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s1 <= 1'b0;
    end else begin
      wr_valid_s1 <= beat_take || (state_q == FILL_FLUSH && carry_valid_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_load) begin
      slot_valid_s1 <= slot_valid;
      slot_seg_s1   <= slot_seg;
      slot_llr_s1   <= slot_llr;
    end
  end

  // root buffer of each pair. the tree never reads the pair being filled, so during the stream
  // the row selects of that pair read the rows of the incoming beat for combining.
  for (genvar p = 0; p < PairCount; p++) begin : g_pair
    localparam int unsigned Engine = p / PairsPerEngine;

    logic filling;
    logic [1:0][RootRowW-1:0] row_sel;
    logic [RootRows-1:0][FgWidth-1:0][LlrW-1:0] root_q;

    assign filling = (job_q.buffer == PairIdxW'(p));

    always_comb begin
      if (stream_rows && filling) begin
        row_sel = beat_rows;
      end else begin
        row_sel[0] = tree_rrec_root_rd_row_a[Engine];
        row_sel[1] = tree_rrec_root_rd_row_b[Engine];
      end
    end

    assign row_data[p][0] = root_q[row_sel[0]];
    assign row_data[p][1] = root_q[row_sel[1]];

    always_ff @(posedge clk) begin
      for (int j = 0; j < Lanes; j++) begin
        for (int g = 0; g < Segments; g++) begin
          int unsigned entry;
          entry = g * Lanes + (j ^ int'(SlotSwizzle[g]));
          if (filling && slot_seg_en[j][g]) begin
            root_q[entry/FgWidth][entry%FgWidth] <= slot_wr_data[j];
          end
        end
      end
    end
  end

  assign fill_row_data = row_data[job_q.buffer];

  // row lane of every slot
  always_comb begin
    slot_row_lane = '0;
    for (int j = 0; j < Lanes; j++) begin
      for (int g = 0; g < Segments; g++) begin
        slot_row_lane[j][(g*Lanes+(j^int'(SlotSwizzle[g])))%FgWidth] |= (slot_seg[j] == SegW'(g));
      end
    end
  end

  // A beat reads its old sums while the beat before it is written. This needs no forwarding,
  // because consecutive beats of one code never share an entry when N is 32 or more.
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      slot_old[j] = '0;
      for (int k = 0; k < FgWidth; k++) begin
        slot_old[j] |= {LlrW{slot_row_lane[j][k]}} & fill_row_data[slot_port[j]][k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_load) begin
      slot_old_s1 <= slot_old;
    end
  end

  // combine or write
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      logic signed [LlrW:0] sum;
      sum = {slot_old_s1[j][LlrW-1], slot_old_s1[j]} + {slot_llr_s1[j][LlrW-1], slot_llr_s1[j]};
      if (root_clear) begin
        slot_wr_data[j] = '0;
      end else if (preset_q) begin
        slot_wr_data[j] = LlrPosMax;
      end else if (job_q.mode != RM_REPETITION) begin
        slot_wr_data[j] = slot_llr_s1[j];
      end else if (sum > SumPosMax) begin
        slot_wr_data[j] = SumPosMax[LlrW-1:0];
      end else if (sum < SumNegMax) begin
        slot_wr_data[j] = SumNegMax[LlrW-1:0];
      end else begin
        slot_wr_data[j] = sum[LlrW-1:0];
      end
    end
  end

  // segment enables per slot: every segment on clear, the code on preset, else the routed one
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      for (int g = 0; g < Segments; g++) begin
        slot_seg_en[j][g] = root_clear || (preset_q && code_segs_q[g])
            || (wr_valid_s1 && slot_valid_s1[j] && slot_seg_s1[j] == SegW'(g));
      end
    end
  end

  // root read port of each engine. it selects between the engine's own two pairs only, to keep
  // the wide read mux at two inputs whatever the engine count.
  for (genvar e = 0; e < EngineCount; e++) begin : g_engine
    logic [PairsPerEngine-1:0][1:0][FgWidth-1:0][LlrW-1:0] own_rows;
    logic [FgWidth-1:0][LlrW-1:0] rd_data_a_q;
    logic [FgWidth-1:0][LlrW-1:0] rd_data_b_q;

    assign own_rows = row_data[PairsPerEngine*e+:PairsPerEngine];

    always_ff @(posedge clk) begin
      if (tree_rrec_root_rd_en[e]) begin
        rd_data_a_q <= own_rows[tree_rrec_root_rd_buffer[e]][0];
        rd_data_b_q <= own_rows[tree_rrec_root_rd_buffer[e]][1];
      end
    end

    assign rrec_tree_root_rd_data_a[e] = rd_data_a_q;
    assign rrec_tree_root_rd_data_b[e] = rd_data_b_q;
  end

  assign rrec_srch_fill_ready = fill_ready_q;
  assign rrec_dma_llr_ready = llr_ready_q;
  assign rrec_srch_filled_valid = filled_valid_q;
  assign rrec_srch_filled.buffer = job_q.buffer;
  assign rrec_srch_filled.tag = job_q.tag;
  assign rrec_srch_filled.err = err_q;

endmodule
