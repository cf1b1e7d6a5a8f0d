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

    input  logic           [EngineCount-1:0]                 tree_cons_sched_rd_en,
    input  logic           [EngineCount-1:0]                 tree_cons_sched_rd_buffer,
    input  logic           [EngineCount-1:0][SchedAddrW-1:0] tree_cons_sched_rd_addr,
    output gal_sched_rec_t [EngineCount-1:0]                 cons_tree_sched_rd_data,
    output gal_sched_rec_t [EngineCount-1:0][           1:0] cons_tree_sched_first,

    output gal_hyp_ctx_t [EngineCount-1:0][1:0] cons_eng_ctx,
    output logic [EngineCount-1:0][1:0][DciKMax-1:0][DciKW-1:0] cons_crc_pi,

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
  localparam int unsigned RecW = $bits(gal_sched_rec_t);

  logic build_valid;
  logic build_ready;
  gal_build_req_t build_req;
  logic enc_valid;
  logic enc_ready;
  gal_enc_cons_req_t enc_req;

  // code of the schedule and interleaver table that each pair holds
  typedef struct packed {
    logic [LogNW-1:0] n_log2;
    gal_rm_mode_e mode;
    logic [DciKW-1:0] k;
    logic [EW-1:0] e;
  } code_key_t;

  logic build_active_q;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  logic build_reuse_q;
  // verilator lint_on UNUSEDSIGNAL
  logic build_rank_wait_q;
  logic sched_done_q;
  logic built_valid_q;
  gal_build_req_t build_job_q;
  gal_hyp_ctx_t [PairCount-1:0] ctx_q;
  logic owner_enc_q;
  logic build_passed_q;

  logic build_take;
  logic build_reuse;
  logic build_fresh;
  logic built_take;
  code_key_t build_key;
  code_key_t [PairCount-1:0] held_key_q;
  logic [PairCount-1:0] held_valid_q;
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
  /* verilator lint_on UNUSEDSIGNAL */
  logic rank_beat_last;
  logic [EncMaskBeat-1:0] rank_beat_frozen;
  logic [EncMaskBeat-1:0] rank_beat_pc;
  logic mask_in_ready;
  gal_enc_mask_beat_t mask_beat;
  gal_enc_mask_beat_t mask_out;

  logic pi_busy;
  logic sched_done;
  logic [SchedCountW-1:0] sched_count;
  logic sched_wr_en;
  logic [SchedAddrW+PairIdxW-1:0] sched_wr_addr;
  logic [PairIdxW-1:0] sched_wr_pair;
  logic [EngineIdxW-1:0] sched_wr_engine;
  gal_sched_rec_t sched_wr_data;
  logic [EngineCount-1:0] sched_engine_wr_en;
  logic [EngineCount-1:0][RecW-1:0] sched_rd_data;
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

  // request slices keep the ready outputs registered
  gal_reg_slice #(
      .Width($bits(gal_build_req_t))
  ) u_build_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (srch_cons_build_valid),
      .in_ready (cons_srch_build_ready),
      .in_data  (srch_cons_build),
      .out_valid(build_valid),
      .out_ready(build_ready),
      .out_data (build_req)
  );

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

  // build sequencing
  assign build_ready = !build_active_q;
  assign build_take = build_valid && build_ready;
  assign built_take = built_valid_q && srch_cons_built_ready;

  // a build for the code that its pair already holds keeps the schedule, the interleaver
  // table and the node count, and writes only the rest of the context
  assign build_key.n_log2 = build_req.ctx.n_log2;
  assign build_key.mode = build_req.ctx.mode;
  assign build_key.k = build_req.ctx.k;
  assign build_key.e = build_req.ctx.e;
  assign build_reuse = held_valid_q[build_req.buffer] && (held_key_q[build_req.buffer] == build_key);
  assign build_fresh = build_take && !build_reuse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_active_q <= 1'b0;
      build_reuse_q <= 1'b0;
      build_rank_wait_q <= 1'b0;
      sched_done_q <= 1'b0;
      built_valid_q <= 1'b0;
      build_job_q <= '0;
      ctx_q <= '0;
      held_key_q <= '0;
      held_valid_q <= '0;
    end else begin
      if (build_take) begin
        build_active_q <= 1'b1;
        build_reuse_q <= build_reuse;
        build_rank_wait_q <= !build_reuse;
        build_job_q <= build_req;
        ctx_q[build_req.buffer] <= build_req.ctx;
        ctx_q[build_req.buffer].node_count <= build_reuse ? ctx_q[build_req.buffer].node_count : '0;
        built_valid_q <= build_reuse;
      end
      if (build_fresh) begin
        held_valid_q[build_req.buffer] <= 1'b0;
        held_key_q[build_req.buffer]   <= build_key;
      end
      if (rank_start && !rank_start_enc) begin
        build_rank_wait_q <= 1'b0;
      end
      if (sched_done) begin
        sched_done_q <= 1'b1;
        ctx_q[build_job_q.buffer].node_count <= sched_count;
      end
      if (sched_done_q && !pi_busy && !built_valid_q) begin
        sched_done_q <= 1'b0;
        built_valid_q <= 1'b1;
        held_valid_q[build_job_q.buffer] <= 1'b1;
      end
      if (built_take) begin
        built_valid_q  <= 1'b0;
        build_active_q <= 1'b0;
      end
    end
  end

  // encoder requests win the rank engine, but a waiting build is passed over only once so that
  // a stream of encoder requests cannot hold it past the front-end budget
  assign rank_start = rank_idle && (enc_valid || build_rank_wait_q);
  assign rank_start_enc = enc_valid && !(build_rank_wait_q && build_passed_q);
  assign enc_ready = rank_idle && rank_start_enc;

  always_comb begin
    if (rank_start_enc) begin
      rank_n_log2 = enc_req.n_log2;
      rank_mode = enc_req.mode;
      rank_e = enc_req.e;
      rank_k = RankCountW'(enc_req.k) + RankCountW'(enc_req.pc_count);
      rank_pc_count = enc_req.pc_count;
      rank_pc_wm = enc_req.pc_wm;
    end else begin
      rank_n_log2 = build_job_q.ctx.n_log2;
      rank_mode = build_job_q.ctx.mode;
      rank_e = build_job_q.ctx.e;
      rank_k = RankCountW'(build_job_q.ctx.k);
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
      build_passed_q <= rank_start_enc && build_rank_wait_q;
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
      .beat_pc       (rank_beat_pc)
  );

  assign rank_beat_ready = owner_enc_q ? mask_in_ready : 1'b1;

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

  // interleaver table and schedule of the pair being built
  gal_cons_pi u_pi (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (build_fresh),
      .start_buffer(build_req.buffer),
      .start_k     (build_req.ctx.k),
      .busy        (pi_busy),
      .cons_crc_pi (pair_crc_pi)
  );

  gal_cons_sched #(
      .ClassEnable(ClassEnable)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_valid  (build_fresh),
      .start_buffer (build_req.buffer),
      .start_n_log2 (build_req.ctx.n_log2),
      .info_valid   (rank_beat_valid && !owner_enc_q),
      .info_index   (InfoBeatW'(rank_beat_index)),
      .info_last    (rank_beat_last),
      .info_word    (~rank_beat_frozen),
      .sched_wr_en  (sched_wr_en),
      .sched_wr_addr(sched_wr_addr),
      .sched_wr_data(sched_wr_data),
      .done         (sched_done),
      .node_count   (sched_count)
  );

  // one schedule memory per engine, holding its two pairs
  assign sched_wr_pair = sched_wr_addr[SchedAddrW+:PairIdxW];

  if (EngineCount > 1) begin : g_wr_engine
    assign sched_wr_engine = EngineIdxW'(sched_wr_pair[PairIdxW-1:1]);
  end else begin : g_wr_engine_one
    assign sched_wr_engine = '0;
  end

  for (genvar e = 0; e < EngineCount; e++) begin : g_engine
    assign sched_engine_wr_en[e] = sched_wr_en && (sched_wr_engine == EngineIdxW'(e));

    gal_ram_1r1w #(
        .Width(RecW),
        .Depth(PairsPerEngine * SchedDepth)
    ) u_sched_ram (
        .clk    (clk),
        .wr_en  (sched_engine_wr_en[e]),
        .wr_addr({sched_wr_pair[0], sched_wr_addr[SchedAddrW-1:0]}),
        .wr_data(sched_wr_data),
        .rd_en  (tree_cons_sched_rd_en[e]),
        .rd_addr({tree_cons_sched_rd_buffer[e], tree_cons_sched_rd_addr[e]}),
        .rd_data(sched_rd_data[e])
    );

    assign cons_tree_sched_rd_data[e] = gal_sched_rec_t'(sched_rd_data[e]);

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
    end else if (sched_wr_en && (sched_wr_addr[SchedAddrW-1:0] == '0)) begin
      first_rec_q[sched_wr_pair] <= sched_wr_data;
    end
  end

  assign cons_srch_built_valid = built_valid_q;
  assign cons_srch_built.buffer = build_job_q.buffer;
  assign cons_srch_built.tag = build_job_q.ctx.tag;

endmodule
