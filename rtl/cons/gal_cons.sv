module gal_cons
  import gal_pkg::*;
#(
    parameter logic [8:0] ClassEnable = ConsClassEnable
) (
    input logic clk,
    input logic rst_n,

    input  logic          srch_cons_code_req_valid,
    output logic          cons_srch_code_req_ready,
    input  gal_code_req_t srch_cons_code_req,

    output logic          cons_srch_code_rsp_valid,
    input  logic          srch_cons_code_rsp_ready,
    output gal_code_rsp_t cons_srch_code_rsp,

    input  logic           srch_cons_build_valid,
    output logic           cons_srch_build_ready,
    input  gal_build_req_t srch_cons_build,

    output logic          cons_srch_built_valid,
    input  logic          srch_cons_built_ready,
    output gal_buf_done_t cons_srch_built,

    input  logic           [EngineCount-1:0]                     tree_cons_sched_rd_en,
    input  logic           [EngineCount-1:0][   EnginePairW-1:0] tree_cons_sched_rd_buffer,
    input  logic           [EngineCount-1:0][    SchedAddrW-1:0] tree_cons_sched_rd_addr,
    output gal_sched_rec_t [EngineCount-1:0]                     cons_tree_sched_rd_data,
    output gal_sched_rec_t [EngineCount-1:0][PairsPerEngine-1:0] cons_tree_sched_first,

    output gal_hyp_ctx_t [EngineCount-1:0][PairsPerEngine-1:0] cons_eng_ctx,
    output logic [EngineCount-1:0][PairsPerEngine-1:0][DciKMax-1:0][DciKW-1:0] cons_crc_pi,

    input  logic              enc_cons_req_valid,
    output logic              cons_enc_req_ready,
    input  gal_enc_cons_req_t enc_cons_req,

    output logic               cons_enc_mask_valid,
    input  logic               enc_cons_mask_ready,
    output gal_enc_mask_beat_t cons_enc_mask
);

  localparam int unsigned RankCountW = EncLogNMax + 2;
  localparam int unsigned RankBeatW = EncLogNMax - $clog2(EncMaskBeat);
  localparam int unsigned InfoBeatW = (DecNMax > EncMaskBeat) ? $clog2(DecNMax / EncMaskBeat) : 1;
  localparam int unsigned InfoChunks = EncNMax / (1 << NodeLogMax);
  localparam int unsigned Chunks = DecNMax / (1 << NodeLogMax);
  localparam int unsigned RecW = $bits(gal_sched_rec_t);
  localparam int unsigned SchedBanks = 4;
  localparam int unsigned BankW = $clog2(SchedBanks);
  localparam int unsigned BankRowW = SchedAddrW - BankW;
  localparam int unsigned BankDepth = PairsPerEngine * (SchedDepth / SchedBanks);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned EntryW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  // code of the schedule and interleaver table that each pair holds
  typedef struct packed {
    logic [LogNW-1:0] n_log2;
    gal_rm_mode_e mode;
    logic [DciKW-1:0] k;
    logic [EW-1:0] e;
  } code_key_t;

  // builds in the order they were taken, until answered
  typedef struct packed {
    logic [PairIdxW-1:0] buffer;
    logic [HypTagW-1:0] tag;
    logic reuse;
    logic sched_done;
    logic pi_done;
  } build_entry_t;

  // list engine and buffer of a pair, from constant tables
  function automatic logic [EngineIdxW-1:0] pair_engine(input logic [PairIdxW-1:0] pair);
    pair_engine = '0;
    for (int p = 0; p < PairCount; p++) begin
      if (pair == PairIdxW'(p)) begin
        pair_engine = EngineIdxW'(p / PairsPerEngine);
      end
    end
  endfunction

  function automatic logic [EnginePairW-1:0] pair_buffer(input logic [PairIdxW-1:0] pair);
    pair_buffer = '0;
    for (int p = 0; p < PairCount; p++) begin
      if (pair == PairIdxW'(p)) begin
        pair_buffer = EnginePairW'(p % PairsPerEngine);
      end
    end
  endfunction

  logic enc_valid;
  logic enc_ready;
  gal_enc_cons_req_t enc_req;

  // build queue and the build waiting for the rank engine
  logic build_open_q;
  build_entry_t [QueueDepth-1:0] entry_q;
  logic [QueueDepth-1:0] entry_valid_q;
  logic [EntryW-1:0] entry_wr_q;
  logic [EntryW-1:0] entry_rd_q;
  logic [QueueCountW-1:0] entry_count_q;
  logic pending_valid_q;
  gal_build_req_t pending_q;
  logic [EntryW-1:0] pending_entry_q;
  logic pi_run_q;
  logic [EntryW-1:0] pi_entry_q;
  logic built_valid_q;
  gal_buf_done_t built_q;
  gal_hyp_ctx_t [PairCount-1:0] ctx_q;
  code_key_t [PairCount-1:0] held_key_q;
  logic [PairCount-1:0] held_valid_q;
  logic owner_enc_q;
  logic build_passed_q;
  logic rank_drain_q;

  logic build_take;
  logic build_reuse;
  logic build_fresh;
  logic built_take;
  logic built_load;
  logic head_sched_done;
  logic build_go;
  logic build_start;
  logic pi_end;
  logic rank_last_take;
  logic rank_free;
  logic [QueueCountW-1:0] entry_count_next;
  logic pending_next;
  code_key_t build_key;
  build_entry_t entry_head;

  logic rank_idle;
  logic rank_start;
  logic rank_start_enc;
  logic [LogNW-1:0] rank_n_log2;
  gal_rm_mode_e rank_mode;
  logic [EW-1:0] rank_e;
  logic [RankCountW-1:0] rank_k;
  logic [1:0] rank_pc_count;
  logic rank_pc_wm;
  logic rank_beat_ready;
  logic rank_beat_valid;
  // decoder codes have at most eight mask beats, so a build never uses the top index bit
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RankBeatW-1:0] rank_beat_index;
  // chunks past the decoder size hold encoder codes only
  logic [InfoChunks-1:0] rank_info_chunks;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rank_beat_last;
  logic [EncMaskBeat-1:0] rank_beat_frozen;
  logic [EncMaskBeat-1:0] rank_beat_pc;
  logic mask_in_ready;
  gal_enc_mask_beat_t mask_beat;
  gal_enc_mask_beat_t mask_out;

  logic pi_busy;
  logic sched_info_valid;
  logic sched_info_ready;
  logic [SchedBanks-1:0] sched_wr_en;
  logic [PairIdxW-1:0] sched_wr_buffer;
  logic [SchedBanks-1:0][BankRowW-1:0] sched_wr_row;
  gal_sched_rec_t [SchedBanks-1:0] sched_wr_data;
  logic sched_done;
  logic [EntryW-1:0] sched_done_entry;
  logic [PairIdxW-1:0] sched_done_buffer;
  logic [SchedCountW-1:0] sched_count;
  logic [EngineIdxW-1:0] sched_wr_engine;
  logic [EnginePairW-1:0] sched_wr_within;
  logic [PairCount-1:0][DciKMax-1:0][DciKW-1:0] pair_crc_pi;
  gal_sched_rec_t [PairCount-1:0] first_rec_q;

  gal_cons_params u_params (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .srch_cons_code_req_valid(srch_cons_code_req_valid),
      .cons_srch_code_req_ready(cons_srch_code_req_ready),
      .srch_cons_code_req      (srch_cons_code_req),
      .cons_srch_code_rsp_valid(cons_srch_code_rsp_valid),
      .srch_cons_code_rsp_ready(srch_cons_code_rsp_ready),
      .cons_srch_code_rsp      (cons_srch_code_rsp)
  );

  // request slice keeps the ready output registered
  gal_reg_slice #(
      .Width($bits(gal_enc_cons_req_t))
  ) u_enc_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_cons_req_valid),
      .in_ready (cons_enc_req_ready),
      .in_data  (enc_cons_req),
      .out_valid(enc_valid),
      .out_ready(enc_ready),
      .out_data (enc_req)
  );

  // the build port opens with the last beat of the rank engine's job, so that the next build
  // starts as the engine goes idle but never waits behind a whole pass
  assign cons_srch_build_ready = build_open_q;
  assign build_take = srch_cons_build_valid && build_open_q;
  assign built_take = built_valid_q && srch_cons_built_ready;

  // a build for the code that its pair already holds keeps the schedule, the interleaver
  // table and the node count, and writes only the rest of the context
  assign build_key.n_log2 = srch_cons_build.ctx.n_log2;
  assign build_key.mode = srch_cons_build.ctx.mode;
  assign build_key.k = srch_cons_build.ctx.k;
  assign build_key.e = srch_cons_build.ctx.e;
  assign build_reuse = held_valid_q[srch_cons_build.buffer] &&
      (held_key_q[srch_cons_build.buffer] == build_key);
  assign build_fresh = build_take && !build_reuse;

  // the head is answered in the cycle its schedule completes
  assign entry_head = entry_q[entry_rd_q];
  assign head_sched_done = entry_head.sched_done || (sched_done && (sched_done_entry == entry_rd_q));
  assign built_load = entry_valid_q[entry_rd_q] && head_sched_done && entry_head.pi_done &&
      (!built_valid_q || built_take);

  assign rank_last_take = rank_beat_valid && rank_beat_ready && rank_beat_last;
  assign rank_free = !rank_start && (rank_idle || rank_drain_q || rank_last_take);
  assign entry_count_next = entry_count_q + QueueCountW'(build_take) - QueueCountW'(built_load);
  assign pending_next = (pending_valid_q && !build_start) || build_fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_open_q <= 1'b0;
      rank_drain_q <= 1'b0;
    end else begin
      build_open_q <= rank_free && !pending_next && (entry_count_next < QueueCountW'(QueueDepth));
      if (rank_start) begin
        rank_drain_q <= 1'b0;
      end else if (rank_last_take) begin
        rank_drain_q <= 1'b1;
      end
    end
  end

  // build queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      entry_valid_q <= '0;
      entry_wr_q <= '0;
      entry_rd_q <= '0;
      entry_count_q <= '0;
      pending_valid_q <= 1'b0;
      pending_q <= '0;
      pending_entry_q <= '0;
      pi_run_q <= 1'b0;
      pi_entry_q <= '0;
      built_valid_q <= 1'b0;
      built_q <= '0;
      ctx_q <= '0;
      held_key_q <= '0;
      held_valid_q <= '0;
    end else begin
      entry_count_q <= entry_count_next;

      if (build_take) begin
        entry_valid_q[entry_wr_q] <= 1'b1;
        entry_q[entry_wr_q].buffer <= srch_cons_build.buffer;
        entry_q[entry_wr_q].tag <= srch_cons_build.ctx.tag;
        entry_q[entry_wr_q].reuse <= build_reuse;
        entry_q[entry_wr_q].sched_done <= build_reuse;
        entry_q[entry_wr_q].pi_done <= build_reuse;
        entry_wr_q <= entry_wr_q + EntryW'(1);
        ctx_q[srch_cons_build.buffer] <= srch_cons_build.ctx;
        ctx_q[srch_cons_build.buffer].node_count <= build_reuse ?
            ctx_q[srch_cons_build.buffer].node_count : '0;
      end
      if (build_fresh) begin
        pending_valid_q <= 1'b1;
        pending_q <= srch_cons_build;
        pending_entry_q <= entry_wr_q;
        held_valid_q[srch_cons_build.buffer] <= 1'b0;
        held_key_q[srch_cons_build.buffer] <= build_key;
      end else if (build_start) begin
        pending_valid_q <= 1'b0;
      end

      // a table can end in the cycle that the next one starts
      if (pi_end) begin
        entry_q[pi_entry_q].pi_done <= 1'b1;
      end
      if (build_start) begin
        pi_run_q   <= 1'b1;
        pi_entry_q <= pending_entry_q;
      end else if (pi_end) begin
        pi_run_q <= 1'b0;
      end

      if (sched_done) begin
        entry_q[sched_done_entry].sched_done <= 1'b1;
        ctx_q[sched_done_buffer].node_count  <= sched_count;
      end

      if (built_take) begin
        built_valid_q <= 1'b0;
      end
      if (built_load) begin
        built_valid_q <= 1'b1;
        built_q.buffer <= entry_head.buffer;
        built_q.tag <= entry_head.tag;
        entry_valid_q[entry_rd_q] <= 1'b0;
        entry_rd_q <= entry_rd_q + EntryW'(1);
        if (!entry_head.reuse) begin
          held_valid_q[entry_head.buffer] <= 1'b1;
        end
      end
    end
  end

  // encoder requests win the rank engine, but a waiting build is passed over only once so that
  // a stream of encoder requests cannot hold it past the front-end budget
  assign build_go = pending_valid_q && !pi_busy;
  assign rank_start = rank_idle && (enc_valid || build_go);
  assign rank_start_enc = enc_valid && !(build_go && build_passed_q);
  assign enc_ready = rank_idle && rank_start_enc;
  assign build_start = rank_start && !rank_start_enc;
  assign pi_end = pi_run_q && !pi_busy;

  always_comb begin
    if (rank_start_enc) begin
      rank_n_log2 = enc_req.n_log2;
      rank_mode = enc_req.mode;
      rank_e = enc_req.e;
      rank_k = RankCountW'(enc_req.k) + RankCountW'(enc_req.pc_count);
      rank_pc_count = enc_req.pc_count;
      rank_pc_wm = enc_req.pc_wm;
    end else begin
      rank_n_log2 = pending_q.ctx.n_log2;
      rank_mode = pending_q.ctx.mode;
      rank_e = pending_q.ctx.e;
      rank_k = RankCountW'(pending_q.ctx.k);
      rank_pc_count = '0;
      rank_pc_wm = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_enc_q <= 1'b0;
      build_passed_q <= 1'b0;
    end else if (rank_start) begin
      owner_enc_q <= rank_start_enc;
      build_passed_q <= rank_start_enc && build_go;
    end
  end

  gal_cons_rank u_rank (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (rank_start),
      .idle          (rank_idle),
      .start_n_log2  (rank_n_log2),
      .start_mode    (rank_mode),
      .start_e       (rank_e),
      .start_k       (rank_k),
      .start_pc_count(rank_pc_count),
      .start_pc_wm   (rank_pc_wm),
      .beat_ready    (rank_beat_ready),
      .beat_valid    (rank_beat_valid),
      .beat_index    (rank_beat_index),
      .beat_last     (rank_beat_last),
      .beat_frozen   (rank_beat_frozen),
      .beat_pc       (rank_beat_pc),
      .info_chunks   (rank_info_chunks)
  );

  assign rank_beat_ready = owner_enc_q ? mask_in_ready : sched_info_ready;

  // encoder masks
  assign mask_beat.frozen = rank_beat_frozen;
  assign mask_beat.pc = rank_beat_pc;
  assign mask_beat.last = rank_beat_last;

  gal_reg_slice #(
      .Width($bits(gal_enc_mask_beat_t))
  ) u_mask_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rank_beat_valid && owner_enc_q),
      .in_ready (mask_in_ready),
      .in_data  (mask_beat),
      .out_valid(cons_enc_mask_valid),
      .out_ready(enc_cons_mask_ready),
      .out_data (mask_out)
  );

  // the slice keeps last without reset, so it is gated with the valid
  always_comb begin
    cons_enc_mask      = mask_out;
    cons_enc_mask.last = cons_enc_mask_valid && mask_out.last;
  end

  // interleaver table and schedule of the build leaving for the rank engine
  gal_cons_pi u_pi (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (build_start),
      .start_buffer(pending_q.buffer),
      .start_k     (pending_q.ctx.k),
      .busy        (pi_busy),
      .cons_crc_pi (pair_crc_pi)
  );

  assign sched_info_valid = rank_beat_valid && !owner_enc_q;

  gal_cons_sched #(
      .ClassEnable(ClassEnable),
      .Banks      (SchedBanks),
      .EntryW     (EntryW)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (build_start),
      .start_buffer   (pending_q.buffer),
      .start_n_log2   (pending_q.ctx.n_log2),
      .start_entry    (pending_entry_q),
      .info_valid     (sched_info_valid),
      .info_ready     (sched_info_ready),
      .info_index     (InfoBeatW'(rank_beat_index)),
      .info_last      (rank_beat_last),
      .info_word      (~rank_beat_frozen),
      .info_chunks    (rank_info_chunks[Chunks-1:0]),
      .sched_wr_en    (sched_wr_en),
      .sched_wr_buffer(sched_wr_buffer),
      .sched_wr_row   (sched_wr_row),
      .sched_wr_data  (sched_wr_data),
      .done           (sched_done),
      .done_entry     (sched_done_entry),
      .done_buffer    (sched_done_buffer),
      .node_count     (sched_count)
  );

  // schedule memory of each list engine, one bank per record address mod 4
  assign sched_wr_engine = pair_engine(sched_wr_buffer);
  assign sched_wr_within = pair_buffer(sched_wr_buffer);

  for (genvar e = 0; e < EngineCount; e++) begin : g_engine
    logic [SchedBanks-1:0] bank_rd_en;
    logic [BankW-1:0] rd_bank;
    logic [BankW-1:0] rd_bank_q;
    logic [SchedBanks-1:0][RecW-1:0] bank_rd_data;

    assign rd_bank = tree_cons_sched_rd_addr[e][BankW-1:0];

    for (genvar b = 0; b < SchedBanks; b++) begin : g_bank
      assign bank_rd_en[b] = tree_cons_sched_rd_en[e] && (rd_bank == BankW'(b));

      gal_ram_1r1w #(
          .Width(RecW),
          .Depth(BankDepth)
      ) u_sched_ram (
          .clk    (clk),
          .wr_en  (sched_wr_en[b] && (sched_wr_engine == EngineIdxW'(e))),
          .wr_addr({sched_wr_within, sched_wr_row[b]}),
          .wr_data(sched_wr_data[b]),
          .rd_en  (bank_rd_en[b]),
          .rd_addr({tree_cons_sched_rd_buffer[e], tree_cons_sched_rd_addr[e][SchedAddrW-1:BankW]}),
          .rd_data(bank_rd_data[b])
      );
    end

    // the bank select follows the read, so the data keeps its one-cycle latency and holds
    // between reads
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_bank_q <= '0;
      end else if (tree_cons_sched_rd_en[e]) begin
        rd_bank_q <= rd_bank;
      end
    end

    assign cons_tree_sched_rd_data[e] = gal_sched_rec_t'(bank_rd_data[rd_bank_q]);

    for (genvar b = 0; b < PairsPerEngine; b++) begin : g_pair
      assign cons_tree_sched_first[e][b] = first_rec_q[PairsPerEngine*e+b];
      assign cons_eng_ctx[e][b] = ctx_q[PairsPerEngine*e+b];
      assign cons_crc_pi[e][b] = pair_crc_pi[PairsPerEngine*e+b];
    end
  end

  // the first record of each pair is kept in a register, so a decode starts without a read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_rec_q <= '0;
    end else if (sched_wr_en[0] && (sched_wr_row[0] == '0)) begin
      first_rec_q[sched_wr_buffer] <= sched_wr_data[0];
    end
  end

  assign cons_srch_built_valid = built_valid_q;
  assign cons_srch_built = built_q;

endmodule
