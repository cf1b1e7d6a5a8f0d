module gal_cons_sched
  import gal_pkg::*;
#(
    parameter logic [8:0] ClassEnable = ConsClassEnable,
    parameter int unsigned Banks = 4,
    parameter int unsigned EntryW = 2,
    localparam int unsigned InfoBeatW = (DecNMax > EncMaskBeat) ? $clog2(DecNMax / EncMaskBeat) : 1,
    localparam int unsigned Chunks = DecNMax / (1 << NodeLogMax),
    localparam int unsigned BankRowW = SchedAddrW - $clog2(Banks)
) (
    input logic clk,
    input logic rst_n,

    input logic                start_valid,
    input logic [PairIdxW-1:0] start_buffer,
    input logic [   LogNW-1:0] start_n_log2,
    input logic [  EntryW-1:0] start_entry,

    input  logic                   info_valid,
    output logic                   info_ready,
    input  logic [  InfoBeatW-1:0] info_index,
    input  logic                   info_last,
    input  logic [EncMaskBeat-1:0] info_word,
    input  logic [     Chunks-1:0] info_chunks,

    output logic           [   Banks-1:0]               sched_wr_en,
    output logic           [PairIdxW-1:0]               sched_wr_buffer,
    output logic           [   Banks-1:0][BankRowW-1:0] sched_wr_row,
    output gal_sched_rec_t [   Banks-1:0]               sched_wr_data,

    output logic                   done,
    output logic [     EntryW-1:0] done_entry,
    output logic [   PairIdxW-1:0] done_buffer,
    output logic [SchedCountW-1:0] node_count
);

  localparam int unsigned ChunkLog2 = NodeLogMax;
  localparam int unsigned Chunk = 1 << ChunkLog2;
  localparam int unsigned ChunkIdxW = (Chunks > 1) ? $clog2(Chunks) : 1;
  localparam int unsigned BeatLog2 = $clog2(EncMaskBeat);
  localparam int unsigned BeatChunks = EncMaskBeat / Chunk;
  localparam int unsigned LocalLevels = ChunkLog2 + 1;
  localparam int unsigned UpperLevels = DecLogNMax - ChunkLog2;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned RankW = BeatLog2 + 1;
  localparam int unsigned GroupW = RankW - BankW;
  localparam int unsigned PrefixLanes = 8;
  localparam int unsigned PrefixGroups = EncMaskBeat / PrefixLanes;
  localparam int unsigned PrefixW = $clog2(PrefixLanes + 1);
  localparam int unsigned BeatQueueDepth = 4;

  typedef logic [Chunk-1:0] level_bits_t[LocalLevels];

  typedef struct packed {
    logic [PairIdxW-1:0] buffer;
    logic [LogNW-1:0] n_log2;
    logic [EntryW-1:0] entry;
  } build_ctx_t;

  typedef struct packed {
    logic live;
    logic above;
    logic first;
    logic [LogNW-1:0] level;
  } chunk_upper_t;

  typedef struct packed {
    logic [InfoBeatW-1:0] index;
    logic last;
    build_ctx_t ctx;
  } beat_tag_t;

  typedef struct packed {
    beat_tag_t tag;
    chunk_upper_t [BeatChunks-1:0] upper;
    logic [EncMaskBeat-1:0] word;
  } beat_t;

  // build whose pass is running
  build_ctx_t ctx_q;

  // beats waiting for classification
  beat_t beat_in;
  beat_t beat;
  logic beat_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(BeatQueueDepth + 1)-1:0] unused_beat_count;
  // verilator lint_on UNUSEDSIGNAL

  // beat pipeline
  logic advance;
  logic s1_valid_q;
  beat_tag_t s1_tag_q;
  chunk_upper_t [BeatChunks-1:0] s1_upper_q;
  logic [BeatChunks-1:0][LocalLevels-1:0][Chunk-1:0] s1_match_q;
  gal_node_class_e [BeatChunks-1:0][LocalLevels-1:0][Chunk-1:0] s1_class_q;
  logic s2_valid_q;
  beat_tag_t s2_tag_q;
  logic [EncMaskBeat-1:0] s2_start_q;
  logic [EncMaskBeat-1:0][LogNW-1:0] s2_level_q;
  gal_node_class_e [EncMaskBeat-1:0] s2_class_q;
  logic s3_valid_q;
  beat_tag_t s3_tag_q;
  logic [EncMaskBeat-1:0] s3_start_q;
  logic [EncMaskBeat-1:0][LogNW-1:0] s3_level_q;
  gal_node_class_e [EncMaskBeat-1:0] s3_class_q;
  logic [EncMaskBeat-1:0][RankW-1:0] s3_rank_q;
  logic [RankW-1:0] s3_total_q;

  // emission
  logic [GroupW-1:0] group_q;
  logic [SchedCountW-1:0] count_q;
  logic [Banks-1:0] wr_en_q;
  logic [PairIdxW-1:0] wr_buffer_q;
  logic [Banks-1:0][BankRowW-1:0] wr_row_q;
  gal_sched_rec_t [Banks-1:0] wr_data_q;
  logic done_q;
  logic [EntryW-1:0] done_entry_q;
  logic [PairIdxW-1:0] done_buffer_q;
  logic [SchedCountW-1:0] node_count_q;

  logic [UpperLevels:0][Chunks-1:0] upper_zero;
  chunk_upper_t [Chunks-1:0] upper;
  chunk_upper_t [BeatChunks-1:0] beat_upper;
  logic [BeatChunks-1:0][LocalLevels-1:0][Chunk-1:0] match;
  gal_node_class_e [BeatChunks-1:0][LocalLevels-1:0][Chunk-1:0] node_class;
  logic [EncMaskBeat-1:0] start;
  logic [EncMaskBeat-1:0][LogNW-1:0] start_level;
  gal_node_class_e [EncMaskBeat-1:0] start_class;
  logic [EncMaskBeat-1:0][PrefixW-1:0] local_prefix;
  logic [PrefixGroups-1:0][PrefixW-1:0] group_total;
  logic [EncMaskBeat-1:0][RankW-1:0] rank;
  logic [RankW-1:0] total;
  logic [EncMaskBeat-1:0] group_hit;
  logic [Banks-1:0] slot_valid;
  gal_sched_rec_t [Banks-1:0] slot_rec;
  logic [BankW:0] slot_count;
  logic emit_final;
  logic [SchedCountW-1:0] count_next;

  function automatic logic class_on(input gal_node_class_e node_class_code);
    return ClassEnable[node_class_code];
  endfunction

  // build context, held from the start to the last beat of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= '0;
    end else if (start_valid) begin
      ctx_q.buffer <= start_buffer;
      ctx_q.n_log2 <= start_n_log2;
      ctx_q.entry  <= start_entry;
    end
  end

  // rate-0 nodes above the chunk size, from the chunks that hold information
  always_comb begin
    upper_zero[0] = ~info_chunks;
    for (int u = 1; u <= UpperLevels; u++) begin
      upper_zero[u] = '0;
      for (int i = 0; i < (Chunks >> u); i++) begin
        upper_zero[u][i] = upper_zero[u-1][2*i] && upper_zero[u-1][2*i+1];
      end
    end
    for (int c = 0; c < Chunks; c++) begin
      upper[c] = '0;
      upper[c].live = (c >> (int'(ctx_q.n_log2) - ChunkLog2)) == 0;
      for (int u = UpperLevels; u >= 1; u--) begin
        if (!upper[c].above && class_on(
                NODE_RATE0
            ) && (u + ChunkLog2 <= int'(ctx_q.n_log2)) && upper_zero[u][c>>u]) begin
          upper[c].above = 1'b1;
          upper[c].level = LogNW'(u + ChunkLog2);
          upper[c].first = (c % (1 << u)) == 0;
        end
      end
    end
  end

  // chunks of the beat
  if (Chunks > BeatChunks) begin : g_beat_upper
    always_comb begin
      for (int j = 0; j < BeatChunks; j++) begin
        beat_upper[j] = upper[{info_index, ($clog2(BeatChunks))'(j)}];
      end
    end
  end else begin : g_beat_upper_one
    logic unused_index;

    assign unused_index = ^info_index;

    always_comb begin
      for (int j = 0; j < BeatChunks; j++) begin
        beat_upper[j] = (j < Chunks) ? upper[ChunkIdxW'(j)] : '0;
      end
    end
  end

  // a beat with more records than banks holds the emission for a cycle or more. the beats wait
  // here with their chunk map, so that the pass runs on and the rank engine is free for the
  // next build
  assign beat_in.tag.index = info_index;
  assign beat_in.tag.last = info_last;
  assign beat_in.tag.ctx = ctx_q;
  assign beat_in.upper = beat_upper;
  assign beat_in.word = info_word;

  gal_fifo #(
      .Width($bits(beat_t)),
      .Depth(BeatQueueDepth)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_valid),
      .push_ready(info_ready),
      .push_data (beat_in),
      .pop_valid (beat_valid),
      .pop_ready (advance),
      .pop_data  (beat),
      .count     (unused_beat_count)
  );

  assign advance = !s3_valid_q || emit_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= beat_valid;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  // stage 1, class flags of each chunk subtree
  for (genvar j = 0; j < BeatChunks; j++) begin : g_chunk
    level_bits_t zero;
    level_bits_t one;
    level_bits_t rep;
    level_bits_t spc;
    level_bits_t type1;
    level_bits_t type2;
    level_bits_t type3;
    level_bits_t type4;
    level_bits_t type5;
    logic [Chunk-1:0] word;
    logic [LocalLevels-1:0][Chunk-1:0] covered;

    assign word = beat.word[j*Chunk+:Chunk];

    always_comb begin
      zero[0]  = ~word;
      one[0]   = word;
      rep[0]   = word;
      spc[0]   = ~word;
      type1[0] = '0;
      type2[0] = '0;
      type3[0] = '0;
      type4[0] = '0;
      type5[0] = '0;
      for (int t = 1; t < LocalLevels; t++) begin
        zero[t]  = '0;
        one[t]   = '0;
        rep[t]   = '0;
        spc[t]   = '0;
        type1[t] = '0;
        type2[t] = '0;
        type3[t] = '0;
        type4[t] = '0;
        type5[t] = '0;
        for (int i = 0; i < (Chunk >> t); i++) begin
          zero[t][i] = zero[t-1][2*i] && zero[t-1][2*i+1];
          one[t][i]  = one[t-1][2*i] && one[t-1][2*i+1];
          rep[t][i]  = zero[t-1][2*i] && rep[t-1][2*i+1];
          spc[t][i]  = spc[t-1][2*i] && one[t-1][2*i+1];
          if (t == 1) begin
            type1[t][i] = one[t][i];
          end else begin
            type1[t][i] = zero[t-1][2*i] && type1[t-1][2*i+1];
          end
          if (t == 2) begin
            type2[t][i] = spc[t][i];
            type3[t][i] = zero[t-1][2*i] && one[t-1][2*i+1];
            type4[t][i] = rep[t][i];
          end else if (t > 2) begin
            type2[t][i] = zero[t-1][2*i] && type2[t-1][2*i+1];
            type3[t][i] = type3[t-1][2*i] && one[t-1][2*i+1];
            type4[t][i] = type4[t-1][2*i] && one[t-1][2*i+1];
          end
          if (t == 3) begin
            type5[t][i] = rep[t-1][2*i] && spc[t-1][2*i+1];
          end else if (t > 3) begin
            type5[t][i] = zero[t-1][2*i] && type5[t-1][2*i+1];
          end
        end
      end
    end

    // first matching class, leaves always match
    always_comb begin
      for (int t = 0; t < LocalLevels; t++) begin
        match[j][t] = '0;
        node_class[j][t] = '{default: NODE_RATE0};
        for (int i = 0; i < (Chunk >> t); i++) begin
          if (t == 0) begin
            match[j][t][i] = 1'b1;
            node_class[j][t][i] = word[i] ? NODE_RATE1 : NODE_RATE0;
          end else if (zero[t][i] && class_on(NODE_RATE0)) begin
            match[j][t][i] = 1'b1;
            node_class[j][t][i] = NODE_RATE0;
          end else if (one[t][i] && class_on(NODE_RATE1)) begin
            match[j][t][i] = 1'b1;
            node_class[j][t][i] = NODE_RATE1;
          end else if (rep[t][i] && class_on(NODE_REP)) begin
            match[j][t][i] = 1'b1;
            node_class[j][t][i] = NODE_REP;
          end else if (t >= 2 && spc[t][i] && class_on(NODE_SPC)) begin
            match[j][t][i] = 1'b1;
            node_class[j][t][i] = NODE_SPC;
          end else if (t >= 2 && type1[t][i] && class_on(NODE_TYPE1)) begin
            match[j][t][i] = 1'b1;
            node_class[j][t][i] = NODE_TYPE1;
          end else if (t >= 3 && type2[t][i] && class_on(NODE_TYPE2)) begin
            match[j][t][i] = 1'b1;
            node_class[j][t][i] = NODE_TYPE2;
          end else if (t >= 3 && type3[t][i] && class_on(NODE_TYPE3)) begin
            match[j][t][i] = 1'b1;
            node_class[j][t][i] = NODE_TYPE3;
          end else if (t >= 3 && type4[t][i] && class_on(NODE_TYPE4)) begin
            match[j][t][i] = 1'b1;
            node_class[j][t][i] = NODE_TYPE4;
          end else if (t >= 3 && type5[t][i] && class_on(NODE_TYPE5)) begin
            match[j][t][i] = 1'b1;
            node_class[j][t][i] = NODE_TYPE5;
          end
        end
      end
    end

    // stage 2, highest match on each path from the chunk root, or the rate-0 node above it
    always_comb begin
      covered[LocalLevels-1] = '0;
      for (int t = LocalLevels - 2; t >= 0; t--) begin
        covered[t] = '0;
        for (int i = 0; i < (Chunk >> t); i++) begin
          covered[t][i] = covered[t+1][i>>1] || s1_match_q[j][t+1][i>>1];
        end
      end
      for (int l = 0; l < Chunk; l++) begin
        start[j*Chunk+l] = 1'b0;
        start_level[j*Chunk+l] = '0;
        start_class[j*Chunk+l] = NODE_RATE0;
        if (s1_upper_q[j].above) begin
          if (l == 0) begin
            start[j*Chunk+l] = s1_upper_q[j].first;
            start_level[j*Chunk+l] = s1_upper_q[j].level;
          end
        end else begin
          for (int t = 0; t < LocalLevels; t++) begin
            if ((l % (1 << t)) == 0 && s1_match_q[j][t][l>>t] && !covered[t][l>>t]) begin
              start[j*Chunk+l] = 1'b1;
              start_level[j*Chunk+l] = LogNW'(t);
              start_class[j*Chunk+l] = s1_class_q[j][t][l>>t];
            end
          end
        end
        if (!s1_upper_q[j].live) begin
          start[j*Chunk+l] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && beat_valid) begin
      s1_tag_q   <= beat.tag;
      s1_upper_q <= beat.upper;
      s1_match_q <= match;
      s1_class_q <= node_class;
    end
    if (advance && s1_valid_q) begin
      s2_tag_q   <= s1_tag_q;
      s2_start_q <= start;
      s2_level_q <= start_level;
      s2_class_q <= start_class;
    end
  end

  // stage 3, order of each node start within the beat, in groups of eight lanes
  always_comb begin
    for (int g = 0; g < PrefixGroups; g++) begin
      logic [PrefixW-1:0] running;
      running = '0;
      for (int l = 0; l < PrefixLanes; l++) begin
        local_prefix[g*PrefixLanes+l] = running;
        running = running + PrefixW'(s2_start_q[g*PrefixLanes+l]);
      end
      group_total[g] = running;
    end
  end

  always_comb begin
    logic [RankW-1:0] base;
    base = '0;
    for (int g = 0; g < PrefixGroups; g++) begin
      for (int l = 0; l < PrefixLanes; l++) begin
        rank[g*PrefixLanes+l] = base + RankW'(local_prefix[g*PrefixLanes+l]);
      end
      base = base + RankW'(group_total[g]);
    end
    total = base;
  end

  always_ff @(posedge clk) begin
    if (advance && s2_valid_q) begin
      s3_tag_q   <= s2_tag_q;
      s3_start_q <= s2_start_q;
      s3_level_q <= s2_level_q;
      s3_class_q <= s2_class_q;
      s3_rank_q  <= rank;
      s3_total_q <= total;
    end
  end

  // emission, up to one record per bank each cycle in node order
  always_comb begin
    for (int l = 0; l < EncMaskBeat; l++) begin
      group_hit[l] = s3_start_q[l] && (s3_rank_q[l][RankW-1:BankW] == group_q);
    end
  end

  always_comb begin
    for (int k = 0; k < Banks; k++) begin
      logic [RankW-1:0] order;
      logic [LogNW-1:0] level;
      logic [3:0] class_code;
      logic [BeatLog2-1:0] lane;
      logic [DecLogNMax-1:0] position;
      order = {group_q, BankW'(k)};
      level = '0;
      class_code = '0;
      lane = '0;
      for (int l = 0; l < EncMaskBeat; l++) begin
        if (group_hit[l] && s3_rank_q[l][BankW-1:0] == BankW'(k)) begin
          level = level | s3_level_q[l];
          class_code = class_code | s3_class_q[l];
          lane = lane | BeatLog2'(l);
        end
      end
      position = DecLogNMax'({s3_tag_q.index, lane});
      slot_valid[k] = s3_valid_q && (order < s3_total_q);
      slot_rec[k].level = level;
      slot_rec[k].index = position >> level;
      slot_rec[k].node_class = gal_node_class_e'(class_code);
    end
  end

  always_comb begin
    slot_count = '0;
    for (int k = 0; k < Banks; k++) begin
      slot_count = slot_count + (BankW + 1)'(slot_valid[k]);
    end
  end

  assign emit_final = s3_valid_q && ({group_q, BankW'(0)} + RankW'(Banks) >= s3_total_q);
  assign count_next = count_q + SchedCountW'(slot_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
      count_q <= '0;
      wr_en_q <= '0;
      wr_buffer_q <= '0;
      done_q <= 1'b0;
      done_entry_q <= '0;
      done_buffer_q <= '0;
      node_count_q <= '0;
    end else begin
      done_q <= 1'b0;
      for (int b = 0; b < Banks; b++) begin
        wr_en_q[b] <= slot_valid[BankW'(b)-BankW'(count_q)];
      end
      if (s3_valid_q) begin
        wr_buffer_q <= s3_tag_q.ctx.buffer;
        group_q <= emit_final ? '0 : group_q + GroupW'(1);
        count_q <= count_next;
      end
      if (emit_final && s3_tag_q.last) begin
        count_q <= '0;
        done_q <= 1'b1;
        done_entry_q <= s3_tag_q.ctx.entry;
        done_buffer_q <= s3_tag_q.ctx.buffer;
        node_count_q <= count_next;
      end
    end
  end

  // slot k goes to the bank of record count + k
  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      logic [BankW-1:0] slot;
      slot = BankW'(b) - BankW'(count_q);
      if (slot_valid[slot]) begin
        wr_row_q[b]  <= count_q[SchedAddrW-1:BankW] + BankRowW'(BankW'(b) < BankW'(count_q));
        wr_data_q[b] <= slot_rec[slot];
      end
    end
  end

  assign sched_wr_en = wr_en_q;
  assign sched_wr_buffer = wr_buffer_q;
  assign sched_wr_row = wr_row_q;
  assign sched_wr_data = wr_data_q;
  assign done = done_q;
  assign done_entry = done_entry_q;
  assign done_buffer = done_buffer_q;
  assign node_count = node_count_q;

endmodule
