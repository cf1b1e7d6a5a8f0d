module gal_cons_sched
  import gal_pkg::*;
#(
    parameter logic [8:0] ClassEnable = ConsClassEnable,
    localparam int unsigned InfoBeatW = (DecNMax > EncMaskBeat) ? $clog2(DecNMax / EncMaskBeat) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                start_valid,
    input logic [PairIdxW-1:0] start_buffer,
    input logic [   LogNW-1:0] start_n_log2,

    input logic                   info_valid,
    input logic [  InfoBeatW-1:0] info_index,
    input logic                   info_last,
    input logic [EncMaskBeat-1:0] info_word,

    output logic                                     sched_wr_en,
    output logic           [SchedAddrW+PairIdxW-1:0] sched_wr_addr,
    output gal_sched_rec_t                           sched_wr_data,
    output logic                                     done,
    output logic           [        SchedCountW-1:0] node_count
);

  localparam int unsigned ChunkLog2 = NodeLogMax;
  localparam int unsigned Chunk = 1 << ChunkLog2;
  localparam int unsigned Chunks = DecNMax / Chunk;
  localparam int unsigned ChunkIdxW = $clog2(Chunks);
  localparam int unsigned LocalLevels = ChunkLog2 + 1;
  localparam int unsigned UpperLevels = DecLogNMax - ChunkLog2;

  typedef enum logic [2:0] {
    SCHED_IDLE,
    SCHED_COLLECT,
    SCHED_UPPER,
    SCHED_LOAD,
    SCHED_FLAGS,
    SCHED_STARTS,
    SCHED_SCAN,
    SCHED_FINISH
  } sched_state_e;

  typedef logic [Chunk-1:0] level_bits_t[LocalLevels];
  typedef gal_node_class_e [Chunk-1:0] level_class_t[LocalLevels];

  sched_state_e state_q;
  logic [PairIdxW-1:0] buffer_q;
  logic [LogNW-1:0] n_log2_q;
  logic [DecNMax-1:0] info_q;
  logic [ChunkIdxW-1:0] chunk_q;
  logic [ChunkIdxW-1:0] chunk_last_q;
  logic [Chunks-1:0] upper_cover_q;
  logic [Chunks-1:0] upper_start_q;
  logic [Chunks-1:0][LogNW-1:0] upper_level_q;
  logic [Chunk-1:0] word_q;
  logic [LocalLevels-1:0][Chunk-1:0] match_q;
  gal_node_class_e [LocalLevels-1:0][Chunk-1:0] class_q;
  logic [Chunk-1:0] start_q;
  logic [Chunk-1:0][LogNW-1:0] start_level_q;
  gal_node_class_e [Chunk-1:0] start_class_q;
  logic [SchedCountW-1:0] count_q;
  logic wr_en_q;
  logic [SchedAddrW+PairIdxW-1:0] wr_addr_q;
  gal_sched_rec_t wr_data_q;
  logic done_q;

  logic [Chunks-1:0] chunk_zero;
  logic [UpperLevels:0][Chunks-1:0] upper_zero;
  logic [Chunks-1:0] upper_cover;
  logic [Chunks-1:0] upper_start;
  logic [Chunks-1:0][LogNW-1:0] upper_level;
  level_bits_t zero;
  level_bits_t one;
  level_bits_t rep;
  level_bits_t spc;
  level_bits_t type1;
  level_bits_t type2;
  level_bits_t type3;
  level_bits_t type4;
  level_bits_t type5;
  logic [LocalLevels-1:0][Chunk-1:0] match;
  level_class_t node_class;
  logic [LocalLevels-1:0][Chunk-1:0] covered;
  logic [Chunk-1:0] start;
  logic [Chunk-1:0][LogNW-1:0] start_level;
  gal_node_class_e [Chunk-1:0] start_class;
  logic [ChunkLog2-1:0] first;
  logic [Chunk-1:0] start_rest;
  logic emit_upper;
  gal_sched_rec_t upper_rec;
  gal_sched_rec_t scan_rec;

  function automatic logic class_on(input gal_node_class_e node_class_code);
    return ClassEnable[node_class_code];
  endfunction

  // upper levels hold only rate-0 nodes
  always_comb begin
    for (int c = 0; c < Chunks; c++) begin
      chunk_zero[c] = (info_q[c*Chunk+:Chunk] == '0);
    end
    upper_zero[0] = chunk_zero;
    for (int u = 1; u <= UpperLevels; u++) begin
      upper_zero[u] = '0;
      for (int i = 0; i < (Chunks >> u); i++) begin
        upper_zero[u][i] = upper_zero[u-1][2*i] && upper_zero[u-1][2*i+1];
      end
    end
    for (int c = 0; c < Chunks; c++) begin
      upper_cover[c] = 1'b0;
      upper_start[c] = 1'b0;
      upper_level[c] = '0;
      for (int u = UpperLevels; u >= 1; u--) begin
        if (!upper_cover[c] && class_on(
                NODE_RATE0
            ) && (u + ChunkLog2 <= int'(n_log2_q)) && upper_zero[u][c>>u]) begin
          upper_cover[c] = 1'b1;
          upper_level[c] = LogNW'(u + ChunkLog2);
          upper_start[c] = (c % (1 << u)) == 0;
        end
      end
    end
  end

  // class flags of the chunk subtree
  always_comb begin
    zero[0]  = ~word_q;
    one[0]   = word_q;
    rep[0]   = word_q;
    spc[0]   = ~word_q;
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
      match[t] = '0;
      node_class[t] = '{default: NODE_RATE0};
      for (int i = 0; i < (Chunk >> t); i++) begin
        if (t == 0) begin
          match[t][i] = 1'b1;
          node_class[t][i] = word_q[i] ? NODE_RATE1 : NODE_RATE0;
        end else if (zero[t][i] && class_on(NODE_RATE0)) begin
          match[t][i] = 1'b1;
          node_class[t][i] = NODE_RATE0;
        end else if (one[t][i] && class_on(NODE_RATE1)) begin
          match[t][i] = 1'b1;
          node_class[t][i] = NODE_RATE1;
        end else if (rep[t][i] && class_on(NODE_REP)) begin
          match[t][i] = 1'b1;
          node_class[t][i] = NODE_REP;
        end else if (t >= 2 && spc[t][i] && class_on(NODE_SPC)) begin
          match[t][i] = 1'b1;
          node_class[t][i] = NODE_SPC;
        end else if (t >= 2 && type1[t][i] && class_on(NODE_TYPE1)) begin
          match[t][i] = 1'b1;
          node_class[t][i] = NODE_TYPE1;
        end else if (t >= 3 && type2[t][i] && class_on(NODE_TYPE2)) begin
          match[t][i] = 1'b1;
          node_class[t][i] = NODE_TYPE2;
        end else if (t >= 3 && type3[t][i] && class_on(NODE_TYPE3)) begin
          match[t][i] = 1'b1;
          node_class[t][i] = NODE_TYPE3;
        end else if (t >= 3 && type4[t][i] && class_on(NODE_TYPE4)) begin
          match[t][i] = 1'b1;
          node_class[t][i] = NODE_TYPE4;
        end else if (t >= 3 && type5[t][i] && class_on(NODE_TYPE5)) begin
          match[t][i] = 1'b1;
          node_class[t][i] = NODE_TYPE5;
        end
      end
    end
  end

  // highest match on each path from the chunk root, and where it starts
  always_comb begin
    covered[LocalLevels-1] = '0;
    for (int t = LocalLevels - 2; t >= 0; t--) begin
      covered[t] = '0;
      for (int i = 0; i < (Chunk >> t); i++) begin
        covered[t][i] = covered[t+1][i>>1] || match_q[t+1][i>>1];
      end
    end
    for (int l = 0; l < Chunk; l++) begin
      start[l] = 1'b0;
      start_level[l] = '0;
      start_class[l] = NODE_RATE0;
      for (int t = 0; t < LocalLevels; t++) begin
        if ((l % (1 << t)) == 0 && match_q[t][l>>t] && !covered[t][l>>t]) begin
          start[l] = 1'b1;
          start_level[l] = LogNW'(t);
          start_class[l] = class_q[t][l>>t];
        end
      end
    end
  end

  // next node of the chunk
  always_comb begin
    first = '0;
    for (int l = Chunk - 1; l >= 0; l--) begin
      if (start_q[l]) begin
        first = ChunkLog2'(l);
      end
    end
    start_rest = start_q;
    start_rest[first] = 1'b0;
  end

  assign scan_rec.level = start_level_q[first];
  assign scan_rec.index = DecLogNMax'({chunk_q, first} >> start_level_q[first]);
  assign scan_rec.node_class = start_class_q[first];
  assign upper_rec.level = upper_level_q[chunk_q];
  assign upper_rec.index = DecLogNMax'({chunk_q, ChunkLog2'(0)} >> upper_level_q[chunk_q]);
  assign upper_rec.node_class = NODE_RATE0;
  assign emit_upper = (state_q == SCHED_LOAD) && upper_start_q[chunk_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SCHED_IDLE;
      buffer_q <= '0;
      n_log2_q <= LogNW'(DecLogNMin);
      chunk_q <= '0;
      chunk_last_q <= '0;
      count_q <= '0;
      wr_en_q <= 1'b0;
      wr_addr_q <= '0;
      done_q <= 1'b0;
    end else begin
      wr_en_q <= 1'b0;
      done_q  <= 1'b0;
      unique case (state_q)
        SCHED_IDLE: begin
          if (start_valid) begin
            buffer_q <= start_buffer;
            n_log2_q <= start_n_log2;
            chunk_last_q <= ChunkIdxW'(((1 << start_n_log2) >> ChunkLog2) - 1);
            count_q <= '0;
            state_q <= SCHED_COLLECT;
          end
        end

        SCHED_COLLECT: begin
          if (info_valid && info_last) begin
            state_q <= SCHED_UPPER;
          end
        end

        SCHED_UPPER: begin
          chunk_q <= '0;
          state_q <= SCHED_LOAD;
        end

        SCHED_LOAD: begin
          if (upper_cover_q[chunk_q]) begin
            if (emit_upper) begin
              wr_en_q   <= 1'b1;
              wr_addr_q <= {buffer_q, SchedAddrW'(count_q)};
              count_q   <= count_q + SchedCountW'(1);
            end
            if (chunk_q == chunk_last_q) begin
              state_q <= SCHED_FINISH;
            end
            chunk_q <= chunk_q + ChunkIdxW'(1);
          end else begin
            state_q <= SCHED_FLAGS;
          end
        end

        SCHED_FLAGS: begin
          state_q <= SCHED_STARTS;
        end

        SCHED_STARTS: begin
          state_q <= SCHED_SCAN;
        end

        SCHED_SCAN: begin
          wr_en_q   <= 1'b1;
          wr_addr_q <= {buffer_q, SchedAddrW'(count_q)};
          count_q   <= count_q + SchedCountW'(1);
          if (start_rest == '0) begin
            chunk_q <= chunk_q + ChunkIdxW'(1);
            state_q <= (chunk_q == chunk_last_q) ? SCHED_FINISH : SCHED_LOAD;
          end
        end

        // the last record is written at the end of this cycle
        SCHED_FINISH: begin
          done_q  <= 1'b1;
          state_q <= SCHED_IDLE;
        end

        default: state_q <= SCHED_IDLE;
      endcase
    end
  end

  // words past the code are never cleared because no emitted node reads them
  if (DecNMax > EncMaskBeat) begin : g_info_beats
    always_ff @(posedge clk) begin
      if (info_valid && state_q == SCHED_COLLECT) begin
        info_q[info_index*EncMaskBeat+:EncMaskBeat] <= info_word;
      end
    end
  end else begin : g_info_beat
    logic unused_info_index;

    assign unused_info_index = ^info_index;

    always_ff @(posedge clk) begin
      if (info_valid && state_q == SCHED_COLLECT) begin
        info_q <= info_word[DecNMax-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SCHED_UPPER) begin
      upper_cover_q <= upper_cover;
      upper_start_q <= upper_start;
      upper_level_q <= upper_level;
    end
    if (state_q == SCHED_LOAD) begin
      word_q <= info_q[chunk_q*Chunk+:Chunk];
    end
    if (state_q == SCHED_FLAGS) begin
      match_q <= match;
      for (int t = 0; t < LocalLevels; t++) begin
        class_q[t] <= node_class[t];
      end
    end
    if (state_q == SCHED_STARTS) begin
      start_q <= start;
      start_level_q <= start_level;
      start_class_q <= start_class;
    end
    if (state_q == SCHED_SCAN) begin
      start_q   <= start_rest;
      wr_data_q <= scan_rec;
    end else if (emit_upper) begin
      wr_data_q <= upper_rec;
    end
  end

  assign sched_wr_en = wr_en_q;
  assign sched_wr_addr = wr_addr_q;
  assign sched_wr_data = wr_data_q;
  assign done = done_q;
  assign node_count = count_q;

endmodule
