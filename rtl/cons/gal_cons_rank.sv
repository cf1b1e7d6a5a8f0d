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

  localparam int unsigned WalkLanes = 64;
  localparam int unsigned WalkRows = EncNMax / 32;
  localparam int unsigned WalkRowW = $clog2(WalkRows);
  localparam int unsigned WalkStages = 4;
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned Groups = WalkLanes / GroupLanes;
  localparam int unsigned LocalW = $clog2(GroupLanes + 1);
  localparam int unsigned PrefixW = $clog2(WalkLanes + 1);
  localparam int unsigned PassLanes = EncMaskBeat;
  localparam int unsigned PassLaneW = $clog2(PassLanes);
  localparam int unsigned LenW = (PosW + 5 > EW) ? PosW + 5 : EW;
  localparam int unsigned WeightW = $clog2(PosW + 1);
  localparam int unsigned ChunkW = PosW - NodeLogMax;
  localparam int unsigned LogNMin = 5;

  typedef enum logic [1:0] {
    RANK_IDLE,
    RANK_WALK,
    RANK_PASS
  } rank_state_e;

  typedef struct packed {
    logic valid;
    logic [WeightW-1:0] weight;
    logic [PosW-1:0] pos;
  } weight_cand_t;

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
  logic setup_q;
  logic [PosW:0] pos_low_q;
  logic [PosW:0] pos_high_q;
  logic [PosW:0] index_low_q;
  logic [PosW:0] index_high_q;
  logic [BeatW-1:0] beat_last_idx_q;

  logic signed [CountW:0] rem_info_q;
  logic signed [CountW:0] rem_pc_q;
  logic signed [CountW:0] rem_best_q;
  logic [PosW-1:0] thresh_q;
  logic [PosW-1:0] pc_thresh_q;
  weight_cand_t best_q;
  logic [InfoChunks-1:0] info_chunks_q;

  // walk pipeline, stage s holds the row issued s cycles earlier
  logic [WalkRowW-1:0] walk_row_q;
  logic [WalkRowW-1:0] walk_last_q;
  logic walk_issue_q;
  logic [WalkStages:1] walk_valid;
  logic [WalkLanes-1:0][PosW-1:0] walk_pos_s1;
  logic [WalkLanes-1:0][PosW-1:0] walk_index_s1;
  logic [WalkLanes-1:0][PosW-1:0] walk_pos_s2;
  logic [WalkLanes-1:0][WeightW-1:0] walk_weight_s2;
  logic [WalkLanes-1:0] walk_elig_s2;
  logic [WalkLanes-1:0][LocalW-1:0] walk_local_s2;
  logic [WalkLanes-1:0][PosW-1:0] walk_pos_s3;
  logic [WalkLanes-1:0][WeightW-1:0] walk_weight_s3;
  logic [WalkLanes-1:0] walk_info_hit_s3;
  logic [WalkLanes-1:0] walk_pc_hit_s3;
  logic [WalkLanes-1:0] walk_info_s3;
  logic [WalkLanes-1:0] walk_best_s3;
  weight_cand_t [Groups-1:0] walk_group_s4;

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

  logic start_take;
  logic walk_hit;
  logic [LenW-1:0] code_len;
  logic limit_is_wide;
  logic [LenW-1:0] limit_wide;
  logic [LenW-1:0] limit_narrow;
  logic [WalkRowW-1:0] walk_base;
  logic [WalkRowW-1:0] walk_last;
  logic [WalkLanes-1:0][PosW-1:0] rom_walk_pos;
  logic [WalkLanes-1:0][PosW-1:0] rom_walk_index;
  logic [PassLanes-1:0][PosW-1:0] rom_rank;
  logic [1:0][PosW-1:0] lookup_pos;
  logic [1:0][PosW-1:0] lookup_rank;
  logic [WalkLanes-1:0] walk_elig;
  logic [WalkLanes-1:0][WeightW-1:0] walk_weight;
  logic [WalkLanes-1:0][LocalW-1:0] local_count;
  logic [WalkLanes-1:0][PrefixW-1:0] prefix;
  logic [PrefixW-1:0] walk_total;
  logic signed [CountW:0] prefix_signed[WalkLanes];
  weight_cand_t [Groups-1:0] group_best;
  weight_cand_t row_best;
  logic pass_advance;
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

  // pairwise, so that eight candidates take three picks in depth
  function automatic weight_cand_t pick_of_eight(input weight_cand_t [7:0] cands);
    weight_cand_t level[8];
    for (int i = 0; i < 8; i++) begin
      level[i] = cands[i];
    end
    for (int width = 4; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        level[i] = pick(level[2*i], level[2*i+1]);
      end
    end
    return level[0];
  endfunction

  // table of N starts at row N / 64, and N = 32 at row 0. the walk counts table rows from the
  // start, so the table select comes straight from a flop
  always_comb begin
    walk_base = '0;
    walk_last = '0;
    if (start_n_log2 > LogNW'(LogNMin)) begin
      walk_base = WalkRowW'(1) << (start_n_log2 - LogNW'(LogNMin + 1));
      walk_last = (walk_base << 1) - WalkRowW'(1);
    end
  end

  gal_cons_rel_rom u_rom (
      .walk_row   (walk_row_q),
      .walk_pos   (rom_walk_pos),
      .walk_index (rom_walk_index),
      .rank_row   (pass_beat_q),
      .rank_index (rom_rank),
      .lookup_pos (lookup_pos),
      .lookup_rank(lookup_rank)
  );

  assign start_take = start_valid && idle;
  assign walk_hit = walk_valid[3] && (walk_info_hit_s3 != '0);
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
      setup_q <= 1'b0;
      walk_issue_q <= 1'b0;
      walk_row_q <= '0;
      walk_last_q <= '0;
      pass_issue_q <= 1'b0;
      pass_beat_q <= '0;
    end else begin
      unique case (state_q)
        RANK_IDLE: begin
          if (start_take) begin
            n_log2_q <= start_n_log2;
            mode_q <= start_mode;
            e_q <= start_e;
            k_q <= start_k;
            pc_count_q <= start_pc_count;
            pc_wm_q <= start_pc_wm;
            setup_q <= 1'b1;
            walk_row_q <= walk_base;
            walk_last_q <= walk_last;
            walk_issue_q <= 1'b1;
            state_q <= RANK_WALK;
          end
        end

        // a row's thresholds are written 4 cycles after it is issued and its weight pick 5, and the
        // pass compares a beat 2 cycles after issuing it. the pass therefore starts when the row
        // that holds the K-th eligible position leaves stage 3, or 2 cycles after the last row
        // (3 with a lowest-weight parity bit) if that is sooner. rows issued behind the one that
        // hits change nothing
        RANK_WALK: begin
          setup_q <= 1'b0;
          if (walk_issue_q) begin
            walk_row_q <= walk_row_q + WalkRowW'(1);
            if (walk_row_q == walk_last_q) begin
              walk_issue_q <= 1'b0;
            end
          end
          if (walk_hit || (!walk_issue_q && !(pc_wm_q && walk_valid[1]))) begin
            walk_issue_q <= 1'b0;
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
          // the last beat is the only one left in the pass when it is taken
          if (pass_valid_s3 && beat_ready && pass_last_s3) begin
            state_q <= RANK_IDLE;
          end
        end

        default: state_q <= RANK_IDLE;
      endcase
    end
  end

  // puncturing limit T, ceil(3N/4 - E/2) or ceil(9N/16 - E/4)
  always_comb begin
    code_len = LenW'(1) << n_log2_q;
    limit_is_wide = (LenW'(e_q) << 2) >= (code_len << 1) + code_len;
    limit_wide = (code_len << 1) + code_len - (LenW'(e_q) << 1) + LenW'(3);
    limit_narrow = (code_len << 3) + code_len - (LenW'(e_q) << 2) + LenW'(15);
  end

  // eligible positions lie in [pos_low, pos_high) with m in [index_low, index_high)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_low_q <= '0;
      pos_high_q <= '0;
      index_low_q <= '0;
      index_high_q <= '0;
      beat_last_idx_q <= '0;
    end else if (setup_q) begin
      pos_high_q <= (PosW + 1)'(code_len);
      index_low_q <= '0;
      index_high_q <= (PosW + 1)'(code_len);
      pos_low_q <= '0;
      if (mode_q == RM_PUNCTURING) begin
        index_low_q <= (PosW + 1)'(code_len - LenW'(e_q));
        pos_low_q <= limit_is_wide ? (PosW + 1)'(limit_wide >> 2) : (PosW + 1)'(limit_narrow >> 4);
      end else if (mode_q == RM_SHORTENING) begin
        index_high_q <= (PosW + 1)'(e_q);
      end
      if (n_log2_q > LogNW'(PassLaneW)) begin
        beat_last_idx_q <= BeatW'((code_len >> PassLaneW) - LenW'(1));
      end else begin
        beat_last_idx_q <= '0;
      end
    end
  end

  // walk over the positions of the code, most reliable first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid <= '0;
    end else begin
      walk_valid <= {walk_valid[WalkStages-1:1], walk_issue_q};
    end
  end

  // eligible lanes and their count within each group of eight, summed as a prefix tree
  always_comb begin
    logic [LocalW-1:0] counts[WalkLanes];
    for (int l = 0; l < WalkLanes; l++) begin
      walk_elig[l] = position_ok(walk_pos_s1[l]) && index_ok(walk_index_s1[l]);
      walk_weight[l] = weight_of(walk_pos_s1[l]);
      counts[l] = LocalW'(walk_elig[l]);
    end
    for (int span = 1; span < GroupLanes; span = span << 1) begin
      for (int l = WalkLanes - 1; l >= 0; l--) begin
        if (l % GroupLanes >= span) begin
          counts[l] = counts[l] + counts[l-span];
        end
      end
    end
    for (int l = 0; l < WalkLanes; l++) begin
      local_count[l] = counts[l];
    end
  end

  always_ff @(posedge clk) begin
    if (walk_issue_q) begin
      walk_pos_s1   <= rom_walk_pos;
      walk_index_s1 <= rom_walk_index;
    end
    if (walk_valid[1]) begin
      walk_pos_s2 <= walk_pos_s1;
      walk_weight_s2 <= walk_weight;
      walk_elig_s2 <= walk_elig;
      walk_local_s2 <= local_count;
    end
  end

  // count of eligible lanes up to each lane, group totals summed as a prefix tree
  always_comb begin
    logic [PrefixW-1:0] sums[Groups];
    for (int g = 0; g < Groups; g++) begin
      sums[g] = PrefixW'(walk_local_s2[g*GroupLanes+GroupLanes-1]);
    end
    for (int span = 1; span < Groups; span = span << 1) begin
      for (int g = Groups - 1; g >= span; g--) begin
        sums[g] = sums[g] + sums[g-span];
      end
    end
    for (int g = 0; g < Groups; g++) begin
      for (int l = 0; l < GroupLanes; l++) begin
        prefix[g*GroupLanes+l] = ((g == 0) ? '0 : sums[(g+Groups-1)%Groups])
            + PrefixW'(walk_local_s2[g*GroupLanes+l]);
      end
    end
    walk_total = sums[Groups-1];
    for (int l = 0; l < WalkLanes; l++) begin
      prefix_signed[l] = signed'((CountW + 1)'(prefix[l]));
    end
  end

  // remaining counts to the last information bit, the last low parity bit and the last data bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_info_q <= '0;
      rem_pc_q   <= '0;
      rem_best_q <= '0;
    end else if (setup_q) begin
      rem_info_q <= (CountW + 1)'(k_q);
      rem_pc_q <= (CountW + 1)'(k_q) - (CountW + 1)'(pc_count_q) + (CountW + 1)'(pc_wm_q)
          + (CountW + 1)'(1);
      rem_best_q <= (CountW + 1)'(k_q) - (CountW + 1)'(pc_count_q);
    end else if (walk_valid[2]) begin
      rem_info_q <= rem_info_q - (CountW + 1)'(walk_total);
      rem_pc_q   <= rem_pc_q - (CountW + 1)'(walk_total);
      rem_best_q <= rem_best_q - (CountW + 1)'(walk_total);
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid[2]) begin
      walk_pos_s3 <= walk_pos_s2;
      walk_weight_s3 <= walk_weight_s2;
      for (int l = 0; l < WalkLanes; l++) begin
        walk_info_hit_s3[l] <= walk_elig_s2[l] && (rem_info_q == prefix_signed[l]);
        walk_pc_hit_s3[l] <= walk_elig_s2[l] && (rem_pc_q == prefix_signed[l]);
        walk_info_s3[l] <= walk_elig_s2[l] && (rem_info_q >= prefix_signed[l]);
        walk_best_s3[l] <= walk_elig_s2[l] && (rem_best_q >= prefix_signed[l]);
      end
    end
  end

  // threshold ranks, at most one lane of a row hits
  always_comb begin
    lookup_pos = '0;
    for (int l = 0; l < WalkLanes; l++) begin
      lookup_pos[0] = lookup_pos[0] | (walk_pos_s3[l] & {PosW{walk_info_hit_s3[l]}});
      lookup_pos[1] = lookup_pos[1] | (walk_pos_s3[l] & {PosW{walk_pc_hit_s3[l]}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thresh_q <= '0;
      pc_thresh_q <= '0;
    end else if (start_take) begin
      thresh_q <= '0;
      pc_thresh_q <= '0;
    end else if (walk_valid[3]) begin
      if (walk_info_hit_s3 != '0) begin
        thresh_q <= lookup_rank[0];
      end
      if (walk_pc_hit_s3 != '0) begin
        pc_thresh_q <= lookup_rank[1];
      end
    end
  end

  // chunks that hold an information position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_chunks_q <= '0;
    end else if (start_take) begin
      info_chunks_q <= '0;
    end else if (walk_valid[3]) begin
      for (int c = 0; c < InfoChunks; c++) begin
        for (int l = 0; l < WalkLanes; l++) begin
          if (walk_info_s3[l] && walk_pos_s3[l][PosW-1:NodeLogMax] == ChunkW'(c)) begin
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
      weight_cand_t [GroupLanes-1:0] lanes;
      for (int l = 0; l < GroupLanes; l++) begin
        lanes[l].valid = walk_best_s3[g*GroupLanes+l];
        lanes[l].weight = walk_weight_s3[g*GroupLanes+l];
        lanes[l].pos = walk_pos_s3[g*GroupLanes+l];
      end
      group_best[g] = pick_of_eight(lanes);
    end
    row_best = pick_of_eight(walk_group_s4);
  end

  always_ff @(posedge clk) begin
    if (walk_valid[3]) begin
      walk_group_s4 <= group_best;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_q <= '0;
    end else if (start_take) begin
      best_q <= '0;
    end else if (walk_valid[4]) begin
      best_q <= pick(best_q, row_best);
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

  // the beat number and last flag go out beside beat_valid, so they are reset with it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_beat_s1 <= '0;
      pass_last_s1 <= 1'b0;
      pass_beat_s2 <= '0;
      pass_last_s2 <= 1'b0;
      pass_beat_s3 <= '0;
      pass_last_s3 <= 1'b0;
    end else if (pass_advance) begin
      if (pass_issue_q) begin
        pass_beat_s1 <= pass_beat_q;
        pass_last_s1 <= (pass_beat_q == beat_last_idx_q);
      end
      if (pass_valid_s1) begin
        pass_beat_s2 <= pass_beat_s1;
        pass_last_s2 <= pass_last_s1;
      end
      if (pass_valid_s2) begin
        pass_beat_s3 <= pass_beat_s2;
        pass_last_s3 <= pass_last_s2;
      end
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
      pass_rank_s1 <= rom_rank;
      for (int l = 0; l < PassLanes; l++) begin
        pass_m_s1[l] <= deinterleave({pass_beat_q, PassLaneW'(l)}, n_log2_q);
        pass_pos_ok_s1[l] <= (beat_above_low || (beat_at_low && PassLaneW'(l) >= low_lane))
            && (beat_below_high || (beat_at_high && PassLaneW'(l) < high_lane));
      end
    end
    if (pass_advance && pass_valid_s1) begin
      pass_rank_s2 <= pass_rank_s1;
      for (int l = 0; l < PassLanes; l++) begin
        pass_elig_s2[l] <= pass_pos_ok_s1[l] && index_ok(pass_m_s1[l]);
      end
    end
    if (pass_advance && pass_valid_s2) begin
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
