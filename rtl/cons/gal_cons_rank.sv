module gal_cons_rank
  import gal_pkg::*;
#(
    localparam int unsigned PosW = EncLogNMax,
    localparam int unsigned CountW = PosW + 2,
    localparam int unsigned BeatW = EncLogNMax - $clog2(EncMaskBeat),
    localparam int unsigned InfoChunks = EncNMax / (1 << NodeLogMax)
) (
    input logic clk,
    input logic rst_n,

    input  logic                      start_valid,
    output logic                      idle,
    input  logic         [ LogNW-1:0] start_n_log2,
    input  gal_rm_mode_e              start_mode,
    input  logic         [    EW-1:0] start_e,
    input  logic         [CountW-1:0] start_k,
    input  logic         [       1:0] start_pc_count,
    input  logic                      start_pc_wm,

    input  logic                   beat_ready,
    output logic                   beat_valid,
    output logic [      BeatW-1:0] beat_index,
    output logic                   beat_last,
    output logic [EncMaskBeat-1:0] beat_frozen,
    output logic [EncMaskBeat-1:0] beat_pc,

    output logic [InfoChunks-1:0] info_chunks
);

  localparam int unsigned WalkLanes = 16;
  localparam int unsigned WalkLaneW = $clog2(WalkLanes);
  localparam int unsigned WalkRows = EncNMax / WalkLanes;
  localparam int unsigned WalkRowW = $clog2(WalkRows);
  localparam int unsigned WalkStages = 9;
  localparam int unsigned PassLanes = EncMaskBeat;
  localparam int unsigned PassLaneW = $clog2(PassLanes);
  localparam int unsigned LenW = (PosW + 5 > EW) ? PosW + 5 : EW;
  localparam int unsigned WeightW = $clog2(PosW + 1);
  localparam int unsigned PrefixW = WalkLaneW + 1;
  localparam int unsigned GroupLanes = 4;
  localparam int unsigned Groups = WalkLanes / GroupLanes;
  localparam int unsigned GroupPrefixW = $clog2(GroupLanes + 1);
  localparam int unsigned ChunkW = PosW - NodeLogMax;

  typedef enum logic [2:0] {
    RANK_IDLE,
    RANK_SETUP,
    RANK_LIMIT,
    RANK_WALK,
    RANK_PASS
  } rank_state_e;

  typedef struct packed {
    logic valid;
    logic [WeightW-1:0] weight;
    logic [PosW-1:0] pos;
  } weight_cand_t;

  // sub-block interleaver pattern, inverted
  localparam logic [4:0] SubBlockInv[32] = '{
      5'd0,
      5'd1,
      5'd2,
      5'd4,
      5'd3,
      5'd5,
      5'd6,
      5'd7,
      5'd8,
      5'd10,
      5'd12,
      5'd14,
      5'd16,
      5'd18,
      5'd20,
      5'd22,
      5'd9,
      5'd11,
      5'd13,
      5'd15,
      5'd17,
      5'd19,
      5'd21,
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

  rank_state_e state_q;
  logic [LogNW-1:0] n_log2_q;
  gal_rm_mode_e mode_q;
  logic [EW-1:0] e_q;
  logic [CountW-1:0] k_q;
  logic [1:0] pc_count_q;
  logic pc_wm_q;
  logic [LenW-1:0] code_len_q;
  logic [PosW:0] punct_len_q;
  logic [PosW:0] pos_low_q;
  logic [PosW:0] pos_high_q;
  logic [PosW:0] index_low_q;
  logic [PosW:0] index_high_q;
  logic [LenW-1:0] limit_wide_q;
  logic [LenW-1:0] limit_narrow_q;
  logic limit_is_wide_q;
  logic [BeatW-1:0] beat_last_idx_q;

  logic signed [CountW:0] rem_info_q;
  logic signed [CountW:0] rem_pc_q;
  logic signed [CountW:0] rem_best_q;
  logic [PosW-1:0] thresh_q;
  logic [PosW-1:0] pc_thresh_q;
  logic thresh_found_q;
  weight_cand_t best_q;

  // walk pipeline, stage s holds the row issued s cycles earlier
  logic [WalkRowW-1:0] walk_row_q;
  logic walk_issue_q;
  logic [WalkStages:1] walk_valid;
  logic [WalkRowW-1:0] walk_row_s1;
  logic [WalkLanes-1:0][PosW-1:0] walk_pos_s1;
  logic [WalkRowW-1:0] walk_row_s2;
  logic [WalkLanes-1:0][PosW-1:0] walk_pos_s2;
  logic [WalkLanes-1:0][PosW-1:0] walk_m_s2;
  logic [WalkLanes-1:0][WeightW-1:0] walk_weight_s2;
  logic [WalkLanes-1:0] walk_pos_ok_s2;
  logic [WalkRowW-1:0] walk_row_s3;
  logic [WalkLanes-1:0][PosW-1:0] walk_pos_s3;
  logic [WalkLanes-1:0][WeightW-1:0] walk_weight_s3;
  logic [WalkLanes-1:0] walk_elig_s3;
  logic [WalkRowW-1:0] walk_row_s4;
  logic [WalkLanes-1:0][PosW-1:0] walk_pos_s4;
  logic [WalkLanes-1:0][WeightW-1:0] walk_weight_s4;
  logic [WalkLanes-1:0] walk_elig_s4;
  logic [WalkLanes-1:0][GroupPrefixW-1:0] walk_local_s4;
  logic [Groups-1:0][GroupPrefixW-1:0] walk_group_total_s4;
  logic [WalkRowW-1:0] walk_row_s5;
  logic [WalkLanes-1:0][PosW-1:0] walk_pos_s5;
  logic [WalkLanes-1:0][WeightW-1:0] walk_weight_s5;
  logic [WalkLanes-1:0] walk_elig_s5;
  logic [WalkLanes-1:0][PrefixW-1:0] walk_prefix_s5;
  logic [PrefixW-1:0] walk_total_s5;
  logic [WalkRowW-1:0] walk_row_s6;
  logic [WalkLanes-1:0][PosW-1:0] walk_pos_s6;
  logic [WalkLanes-1:0][WeightW-1:0] walk_weight_s6;
  logic [WalkLanes-1:0] walk_info_hit_s6;
  logic [WalkLanes-1:0] walk_pc_hit_s6;
  logic [WalkLanes-1:0] walk_best_s6;
  logic [WalkLanes-1:0] walk_info_s6;
  logic [InfoChunks-1:0] info_chunks_q;
  weight_cand_t [Groups-1:0] walk_group_s7;
  weight_cand_t walk_row_best_s8;

  // pass pipeline
  logic [BeatW-1:0] pass_beat_q;
  logic pass_issue_q;
  logic pass_valid_s1;
  logic pass_last_s1;
  logic [BeatW-1:0] pass_beat_s1;
  logic [PassLanes-1:0][PosW-1:0] pass_rank_s1;
  logic [PassLanes-1:0][PosW-1:0] pass_m_s1;
  logic [PassLanes-1:0] pass_pos_ok_s1;
  logic pass_valid_s2;
  logic pass_last_s2;
  logic [BeatW-1:0] pass_beat_s2;
  logic [PassLanes-1:0][PosW-1:0] pass_rank_s2;
  logic [PassLanes-1:0] pass_elig_s2;
  logic pass_valid_s3;
  logic pass_last_s3;
  logic [BeatW-1:0] pass_beat_s3;
  logic [PassLanes-1:0] pass_frozen_s3;
  logic [PassLanes-1:0] pass_pc_s3;

  logic [WalkLanes-1:0][PosW-1:0] rom_walk_pos;
  logic [PassLanes-1:0][PosW-1:0] rom_rank;
  logic walk_busy;
  logic pass_advance;
  logic [WalkLanes-1:0][GroupPrefixW-1:0] local_prefix;
  logic [Groups-1:0][GroupPrefixW-1:0] group_total;
  logic [WalkLanes-1:0][PrefixW-1:0] prefix;
  logic signed [CountW:0] prefix_signed[WalkLanes];
  weight_cand_t [Groups-1:0] group_best;
  weight_cand_t row_best;
  logic [PosW-1:0] hit_rank;
  logic [PosW-1:0] pc_rank;
  logic [PassLanes-1:0] pass_info;
  logic beat_above_low;
  logic beat_at_low;
  logic beat_below_high;
  logic beat_at_high;
  logic [PassLaneW-1:0] low_lane;
  logic [PassLaneW-1:0] high_lane;
  logic [PassLanes-1:0] pass_pc;

  // bit index m of the sub-block interleaver output that carries position pos
  function automatic logic [PosW-1:0] deinterleave(input logic [PosW-1:0] pos,
                                                   input logic [LogNW-1:0] n_log2);
    logic [PosW-1:0] offset_mask;
    logic [LogNW-1:0] block_log2;
    logic [4:0] block;
    block_log2 = n_log2 - LogNW'(5);
    block = 5'(pos >> block_log2);
    offset_mask = (PosW'(1) << block_log2) - PosW'(1);
    return (PosW'(SubBlockInv[block]) << block_log2) | (pos & offset_mask);
  endfunction

  // inside the code and clear of the puncturing limit
  function automatic logic position_ok(input logic [PosW-1:0] pos);
    return ({1'b0, pos} >= pos_low_q) && ({1'b0, pos} < pos_high_q);
  endfunction

  // interleaver index m of a position that is neither punctured nor shortened
  function automatic logic index_ok(input logic [PosW-1:0] m);
    return ({1'b0, m} >= index_low_q) && ({1'b0, m} < index_high_q);
  endfunction

  function automatic logic [WeightW-1:0] weight_of(input logic [PosW-1:0] pos);
    weight_of = '0;
    for (int i = 0; i < PosW; i++) begin
      weight_of = weight_of + WeightW'(pos[i]);
    end
  endfunction

  // lower weight wins, ties to the more reliable
  function automatic weight_cand_t pick(input weight_cand_t first, input weight_cand_t second);
    if (!first.valid) begin
      return second;
    end
    if (second.valid && second.weight < first.weight) begin
      return second;
    end
    return first;
  endfunction

  gal_cons_rel_rom u_rom (
      .walk_row  (walk_row_q),
      .walk_pos  (rom_walk_pos),
      .rank_row  (pass_beat_q),
      .rank_index(rom_rank)
  );

  assign walk_busy = walk_issue_q || (walk_valid != '0);
  assign pass_advance = !pass_valid_s3 || beat_ready;
  assign idle = (state_q == RANK_IDLE);

  // job control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RANK_IDLE;
      n_log2_q <= '0;
      mode_q <= RM_REPETITION;
      e_q <= '0;
      k_q <= '0;
      pc_count_q <= '0;
      pc_wm_q <= 1'b0;
      code_len_q <= '0;
      punct_len_q <= '0;
      pos_low_q <= '0;
      pos_high_q <= '0;
      index_low_q <= '0;
      index_high_q <= '0;
      limit_wide_q <= '0;
      limit_narrow_q <= '0;
      limit_is_wide_q <= 1'b0;
      beat_last_idx_q <= '0;
      walk_issue_q <= 1'b0;
      walk_row_q <= '0;
      pass_issue_q <= 1'b0;
      pass_beat_q <= '0;
    end else begin
      unique case (state_q)
        RANK_IDLE: begin
          if (start_valid) begin
            n_log2_q <= start_n_log2;
            mode_q <= start_mode;
            e_q <= start_e;
            k_q <= start_k;
            pc_count_q <= start_pc_count;
            pc_wm_q <= start_pc_wm;
            code_len_q <= LenW'(1) << start_n_log2;
            state_q <= RANK_SETUP;
          end
        end

        // puncturing limit T, ceil(3N/4 - E/2) or ceil(9N/16 - E/4)
        RANK_SETUP: begin
          punct_len_q <= (PosW + 1)'(code_len_q - LenW'(e_q));
          limit_is_wide_q <= (LenW'(e_q) << 2) >= (code_len_q << 1) + code_len_q;
          limit_wide_q <= (code_len_q << 1) + code_len_q - (LenW'(e_q) << 1) + LenW'(3);
          limit_narrow_q <= (code_len_q << 3) + code_len_q - (LenW'(e_q) << 2) + LenW'(15);
          if (n_log2_q > LogNW'(PassLaneW)) begin
            beat_last_idx_q <= BeatW'((code_len_q >> PassLaneW) - LenW'(1));
          end else begin
            beat_last_idx_q <= '0;
          end
          state_q <= RANK_LIMIT;
        end

        // eligible positions lie in [pos_low, pos_high) with m in [index_low, index_high)
        RANK_LIMIT: begin
          pos_high_q <= (PosW + 1)'(code_len_q);
          index_low_q <= '0;
          index_high_q <= (PosW + 1)'(code_len_q);
          pos_low_q <= '0;
          if (mode_q == RM_PUNCTURING) begin
            index_low_q <= punct_len_q;
            pos_low_q <= limit_is_wide_q ? (PosW + 1)'(limit_wide_q >> 2) :
                (PosW + 1)'(limit_narrow_q >> 4);
          end else if (mode_q == RM_SHORTENING) begin
            index_high_q <= (PosW + 1)'(e_q);
          end
          walk_row_q <= '0;
          walk_issue_q <= 1'b1;
          state_q <= RANK_WALK;
        end

        RANK_WALK: begin
          if (walk_issue_q) begin
            walk_row_q <= walk_row_q + WalkRowW'(1);
            if (thresh_found_q || walk_row_q == WalkRowW'(WalkRows - 1)) begin
              walk_issue_q <= 1'b0;
            end
          end
          if (!walk_busy) begin
            pass_beat_q <= '0;
            pass_issue_q <= 1'b1;
            state_q <= RANK_PASS;
          end
        end

        RANK_PASS: begin
          if (pass_advance && pass_issue_q) begin
            pass_beat_q <= pass_beat_q + BeatW'(1);
            if (pass_beat_q == beat_last_idx_q) begin
              pass_issue_q <= 1'b0;
            end
          end
          if (!pass_issue_q && !pass_valid_s1 && !pass_valid_s2 && !pass_valid_s3) begin
            state_q <= RANK_IDLE;
          end
        end

        default: state_q <= RANK_IDLE;
      endcase
    end
  end

  // walk over the reliability sequence, most reliable first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid <= '0;
    end else begin
      walk_valid <= {walk_valid[WalkStages-1:1], walk_issue_q};
    end
  end

  always_ff @(posedge clk) begin
    if (walk_issue_q) begin
      walk_row_s1 <= walk_row_q;
      walk_pos_s1 <= rom_walk_pos;
    end
    if (walk_valid[1]) begin
      walk_row_s2 <= walk_row_s1;
      walk_pos_s2 <= walk_pos_s1;
      for (int l = 0; l < WalkLanes; l++) begin
        walk_m_s2[l] <= deinterleave(walk_pos_s1[l], n_log2_q);
        walk_pos_ok_s2[l] <= position_ok(walk_pos_s1[l]);
        walk_weight_s2[l] <= weight_of(walk_pos_s1[l]);
      end
    end
    if (walk_valid[2]) begin
      walk_row_s3 <= walk_row_s2;
      walk_pos_s3 <= walk_pos_s2;
      walk_weight_s3 <= walk_weight_s2;
      for (int l = 0; l < WalkLanes; l++) begin
        walk_elig_s3[l] <= walk_pos_ok_s2[l] && index_ok(walk_m_s2[l]);
      end
    end
  end

  // count of eligible lanes up to each lane, in two steps
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      logic [GroupPrefixW-1:0] running;
      running = '0;
      for (int l = 0; l < GroupLanes; l++) begin
        running = running + GroupPrefixW'(walk_elig_s3[g*GroupLanes+l]);
        local_prefix[g*GroupLanes+l] = running;
      end
      group_total[g] = running;
    end
  end

  always_comb begin
    logic [PrefixW-1:0] base;
    base = '0;
    for (int g = 0; g < Groups; g++) begin
      for (int l = 0; l < GroupLanes; l++) begin
        prefix[g*GroupLanes+l] = base + PrefixW'(walk_local_s4[g*GroupLanes+l]);
      end
      base = base + PrefixW'(walk_group_total_s4[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid[3]) begin
      walk_row_s4 <= walk_row_s3;
      walk_pos_s4 <= walk_pos_s3;
      walk_weight_s4 <= walk_weight_s3;
      walk_elig_s4 <= walk_elig_s3;
      walk_local_s4 <= local_prefix;
      walk_group_total_s4 <= group_total;
    end
    if (walk_valid[4]) begin
      walk_row_s5 <= walk_row_s4;
      walk_pos_s5 <= walk_pos_s4;
      walk_weight_s5 <= walk_weight_s4;
      walk_elig_s5 <= walk_elig_s4;
      walk_prefix_s5 <= prefix;
    end
  end

  assign walk_total_s5 = walk_prefix_s5[WalkLanes-1];

  always_comb begin
    for (int l = 0; l < WalkLanes; l++) begin
      prefix_signed[l] = signed'((CountW + 1)'(walk_prefix_s5[l]));
    end
  end

  // remaining counts to the last information bit, the last low parity bit and the last data bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_info_q <= '0;
      rem_pc_q   <= '0;
      rem_best_q <= '0;
    end else if (state_q == RANK_SETUP) begin
      rem_info_q <= (CountW + 1)'(k_q);
      rem_pc_q <= (CountW + 1)'(k_q) - (CountW + 1)'(pc_count_q) + (CountW + 1)'(pc_wm_q)
          + (CountW + 1)'(1);
      rem_best_q <= (CountW + 1)'(k_q) - (CountW + 1)'(pc_count_q);
    end else if (walk_valid[5]) begin
      rem_info_q <= rem_info_q - (CountW + 1)'(walk_total_s5);
      rem_pc_q   <= rem_pc_q - (CountW + 1)'(walk_total_s5);
      rem_best_q <= rem_best_q - (CountW + 1)'(walk_total_s5);
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid[5]) begin
      walk_row_s6 <= walk_row_s5;
      walk_pos_s6 <= walk_pos_s5;
      walk_weight_s6 <= walk_weight_s5;
      for (int l = 0; l < WalkLanes; l++) begin
        walk_info_hit_s6[l] <= walk_elig_s5[l] && (rem_info_q == prefix_signed[l]);
        walk_pc_hit_s6[l] <= walk_elig_s5[l] && (rem_pc_q == prefix_signed[l]);
        walk_best_s6[l] <= walk_elig_s5[l] && (rem_best_q >= prefix_signed[l]);
        walk_info_s6[l] <= walk_elig_s5[l] && (rem_info_q >= prefix_signed[l]);
      end
    end
  end

  // threshold ranks
  always_comb begin
    hit_rank = '0;
    pc_rank  = '0;
    for (int l = 0; l < WalkLanes; l++) begin
      if (walk_info_hit_s6[l]) begin
        hit_rank = ~{walk_row_s6, WalkLaneW'(l)};
      end
      if (walk_pc_hit_s6[l]) begin
        pc_rank = ~{walk_row_s6, WalkLaneW'(l)};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thresh_q <= '0;
      pc_thresh_q <= '0;
      thresh_found_q <= 1'b0;
    end else if (state_q == RANK_SETUP) begin
      thresh_q <= '0;
      pc_thresh_q <= '0;
      thresh_found_q <= 1'b0;
    end else if (walk_valid[6]) begin
      if (walk_info_hit_s6 != '0) begin
        thresh_q <= hit_rank;
        thresh_found_q <= 1'b1;
      end
      if (walk_pc_hit_s6 != '0) begin
        pc_thresh_q <= pc_rank;
      end
    end
  end

  // chunks that hold an information position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_chunks_q <= '0;
    end else if (state_q == RANK_SETUP) begin
      info_chunks_q <= '0;
    end else if (walk_valid[6]) begin
      for (int c = 0; c < InfoChunks; c++) begin
        for (int l = 0; l < WalkLanes; l++) begin
          if (walk_info_s6[l] && walk_pos_s6[l][PosW-1:NodeLogMax] == ChunkW'(c)) begin
            info_chunks_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  assign info_chunks = info_chunks_q;

  // lowest row weight among the data bits
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_best[g] = '0;
      for (int l = GroupLanes - 1; l >= 0; l--) begin
        weight_cand_t lane;
        lane.valid = walk_best_s6[g*GroupLanes+l];
        lane.weight = walk_weight_s6[g*GroupLanes+l];
        lane.pos = walk_pos_s6[g*GroupLanes+l];
        group_best[g] = pick(lane, group_best[g]);
      end
    end
  end

  always_comb begin
    row_best = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      row_best = pick(walk_group_s7[g], row_best);
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid[6]) begin
      walk_group_s7 <= group_best;
    end
    if (walk_valid[7]) begin
      walk_row_best_s8 <= row_best;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_q <= '0;
    end else if (state_q == RANK_SETUP) begin
      best_q <= '0;
    end else if (walk_valid[8]) begin
      best_q <= pick(best_q, walk_row_best_s8);
    end
  end

  // pass over the positions, one mask beat per cycle
  // compare the beat once and the lane offset per lane, to keep the range check shallow
  assign beat_above_low = {1'b0, pass_beat_q} > pos_low_q[PosW:PassLaneW];
  assign beat_at_low = {1'b0, pass_beat_q} == pos_low_q[PosW:PassLaneW];
  assign beat_below_high = {1'b0, pass_beat_q} < pos_high_q[PosW:PassLaneW];
  assign beat_at_high = {1'b0, pass_beat_q} == pos_high_q[PosW:PassLaneW];
  assign low_lane = pos_low_q[PassLaneW-1:0];
  assign high_lane = pos_high_q[PassLaneW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_s1 <= 1'b0;
      pass_valid_s2 <= 1'b0;
      pass_valid_s3 <= 1'b0;
    end else if (pass_advance) begin
      pass_valid_s1 <= pass_issue_q;
      pass_valid_s2 <= pass_valid_s1;
      pass_valid_s3 <= pass_valid_s2;
    end
  end

  always_comb begin
    for (int l = 0; l < PassLanes; l++) begin
      pass_info[l] = pass_elig_s2[l] && (pass_rank_s2[l] >= thresh_q);
      pass_pc[l] = pass_info[l] && (((pc_count_q > 2'(pc_wm_q)) && (pass_rank_s2[l] <= pc_thresh_q))
          || (pc_wm_q && best_q.valid && {pass_beat_s2, PassLaneW'(l)} == best_q.pos));
    end
  end

  always_ff @(posedge clk) begin
    if (pass_advance && pass_issue_q) begin
      pass_beat_s1 <= pass_beat_q;
      pass_last_s1 <= (pass_beat_q == beat_last_idx_q);
      pass_rank_s1 <= rom_rank;
      for (int l = 0; l < PassLanes; l++) begin
        pass_m_s1[l] <= deinterleave({pass_beat_q, PassLaneW'(l)}, n_log2_q);
        pass_pos_ok_s1[l] <= (beat_above_low || (beat_at_low && PassLaneW'(l) >= low_lane))
            && (beat_below_high || (beat_at_high && PassLaneW'(l) < high_lane));
      end
    end
    if (pass_advance && pass_valid_s1) begin
      pass_beat_s2 <= pass_beat_s1;
      pass_last_s2 <= pass_last_s1;
      pass_rank_s2 <= pass_rank_s1;
      for (int l = 0; l < PassLanes; l++) begin
        pass_elig_s2[l] <= pass_pos_ok_s1[l] && index_ok(pass_m_s1[l]);
      end
    end
    if (pass_advance && pass_valid_s2) begin
      pass_beat_s3 <= pass_beat_s2;
      pass_last_s3 <= pass_last_s2;
      pass_frozen_s3 <= ~pass_info;
      pass_pc_s3 <= pass_pc;
    end
  end

  assign beat_valid  = pass_valid_s3;
  assign beat_index  = pass_beat_s3;
  assign beat_last   = pass_last_s3;
  assign beat_frozen = pass_frozen_s3;
  assign beat_pc     = pass_pc_s3;

endmodule
