module gal_cons_chk
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          srch_cons_code_req_valid,
    input logic          cons_srch_code_req_ready,
    input gal_code_req_t srch_cons_code_req,
    input logic          cons_srch_code_rsp_valid,
    input logic          srch_cons_code_rsp_ready,
    input gal_code_rsp_t cons_srch_code_rsp,

    input logic           srch_cons_build_valid,
    input logic           cons_srch_build_ready,
    input gal_build_req_t srch_cons_build,
    input logic           cons_srch_built_valid,
    input logic           srch_cons_built_ready,
    input gal_buf_done_t  cons_srch_built,

    input gal_sched_rec_t [EngineCount-1:0][1:0] cons_tree_sched_first,
    input gal_hyp_ctx_t [EngineCount-1:0][1:0] cons_eng_ctx,
    input logic [EngineCount-1:0][1:0][DciKMax-1:0][DciKW-1:0] cons_crc_pi,

    input logic               enc_cons_req_valid,
    input logic               cons_enc_req_ready,
    input gal_enc_cons_req_t  enc_cons_req,
    input logic               cons_enc_mask_valid,
    input logic               enc_cons_mask_ready,
    input gal_enc_mask_beat_t cons_enc_mask,

    input logic                                     sched_wr_en,
    input logic           [SchedAddrW+PairIdxW-1:0] sched_wr_addr,
    input logic                                     build_valid,
    input logic                                     build_ready,
    input gal_build_req_t                           build_req,
    input logic                                     build_reuse,
    input logic                                     build_active_q,
    input logic                                     build_reuse_q,
    input gal_build_req_t                           build_job_q
);

  localparam int unsigned OutstandingW = 4;

  logic code_req_take;
  logic code_rsp_take;
  logic build_take;
  logic built_take;
  logic enc_take;
  logic mask_take;
  logic [OutstandingW-1:0] code_open_q;
  logic [OutstandingW-1:0] build_open_q;
  logic [OutstandingW-1:0] enc_open_q;
  logic [PairCount-1:0] ctx_live_q;
  logic [PairCount-1:0] held_valid_q;
  logic [PairCount-1:0][LogNW+$bits(gal_rm_mode_e)+DciKW+EW-1:0] held_code_q;
  logic [LogNW+$bits(gal_rm_mode_e)+DciKW+EW-1:0] build_code;
  logic build_start;
  logic [SchedCountW-1:0] code_len;

  assign code_req_take = srch_cons_code_req_valid && cons_srch_code_req_ready;
  assign code_rsp_take = cons_srch_code_rsp_valid && srch_cons_code_rsp_ready;
  assign build_take = srch_cons_build_valid && cons_srch_build_ready;
  assign built_take = cons_srch_built_valid && srch_cons_built_ready;
  assign enc_take = enc_cons_req_valid && cons_enc_req_ready;
  assign mask_take = cons_enc_mask_valid && enc_cons_mask_ready && cons_enc_mask.last;
  assign code_len = SchedCountW'(1) << build_job_q.ctx.n_log2;
  assign build_start = build_valid && build_ready;
  assign build_code = {build_req.ctx.n_log2, build_req.ctx.mode, build_req.ctx.k, build_req.ctx.e};

  // handshakes
  gal_stream_chk #(
      .Width($bits(gal_code_req_t))
  ) u_code_req (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(srch_cons_code_req_valid),
      .ready(cons_srch_code_req_ready),
      .data (srch_cons_code_req)
  );

  gal_stream_chk #(
      .Width($bits(gal_code_rsp_t))
  ) u_code_rsp (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cons_srch_code_rsp_valid),
      .ready(srch_cons_code_rsp_ready),
      .data (cons_srch_code_rsp)
  );

  gal_stream_chk #(
      .Width($bits(gal_build_req_t))
  ) u_build (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(srch_cons_build_valid),
      .ready(cons_srch_build_ready),
      .data (srch_cons_build)
  );

  gal_stream_chk #(
      .Width($bits(gal_buf_done_t))
  ) u_built (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cons_srch_built_valid),
      .ready(srch_cons_built_ready),
      .data (cons_srch_built)
  );

  gal_stream_chk #(
      .Width($bits(gal_enc_cons_req_t))
  ) u_enc_req (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(enc_cons_req_valid),
      .ready(cons_enc_req_ready),
      .data (enc_cons_req)
  );

  gal_stream_chk #(
      .Width($bits(gal_enc_mask_beat_t))
  ) u_mask (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cons_enc_mask_valid),
      .ready(enc_cons_mask_ready),
      .data (cons_enc_mask)
  );

  // open requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_open_q  <= '0;
      build_open_q <= '0;
      enc_open_q   <= '0;
    end else begin
      code_open_q  <= code_open_q + OutstandingW'(code_req_take) - OutstandingW'(code_rsp_take);
      build_open_q <= build_open_q + OutstandingW'(build_take) - OutstandingW'(built_take);
      enc_open_q   <= enc_open_q + OutstandingW'(enc_take) - OutstandingW'(mask_take);
    end
  end

  code_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      cons_srch_code_rsp_valid |-> code_open_q != '0)
  else $error("%m: code response without a request");

  built_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cons_srch_built_valid |-> build_open_q != '0)
  else $error("%m: built response without a build");

  mask_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cons_enc_mask_valid |-> enc_open_q != '0)
  else $error("%m: mask beat without an encoder request");

  // build requests carry a valid code
  build_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_take |-> EW'(srch_cons_build.ctx.k) <= srch_cons_build.ctx.e)
  else $error("%m: build with K above E");

  build_length :
  assert property (@(posedge clk) disable iff (!rst_n) build_take |->
      srch_cons_build.ctx.n_log2 >= LogNW'(DecLogNMin)
      && srch_cons_build.ctx.n_log2 <= LogNW'(DecLogNMax))
  else $error("%m: build with N outside the decoder range");

  enc_length :
  assert property (@(posedge clk) disable iff (!rst_n) enc_take |->
      enc_cons_req.n_log2 >= LogNW'(DecLogNMin) && enc_cons_req.n_log2 <= LogNW'(EncLogNMax)
      && (!enc_cons_req.pc_wm || enc_cons_req.pc_count != 2'd0))
  else $error("%m: encoder request outside the supported range");

  // schedule writes stay in the pair being built and inside the code
  sched_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) sched_wr_en |->
      build_active_q && sched_wr_addr[SchedAddrW+:PairIdxW] == build_job_q.buffer
      && SchedCountW'(sched_wr_addr[SchedAddrW-1:0]) < code_len)
  else $error("%m: schedule write outside the pair being built");

  // a build that takes the schedule its pair holds writes none
  reuse_writes_no_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) sched_wr_en |-> !build_reuse_q)
  else $error("%m: schedule write during a build that keeps the held schedule");

  reuse_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_start && build_reuse |=> cons_srch_built_valid && cons_srch_built.buffer == $past(
      build_req.buffer
  ))
  else $error("%m: build of a held code not answered in the next cycle");

  // code each pair holds, from the completed builds: a build keeps the schedule exactly when
  // its pair has finished a build of the same code since the reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
      held_code_q  <= '0;
    end else begin
      if (build_start && !build_reuse) begin
        held_valid_q[build_req.buffer] <= 1'b0;
        held_code_q[build_req.buffer]  <= build_code;
      end
      if (built_take && !build_reuse_q) begin
        held_valid_q[cons_srch_built.buffer] <= 1'b1;
      end
    end
  end

  reuse_of_held_code :
  assert property (@(posedge clk) disable iff (!rst_n) build_start |->
      build_reuse == (held_valid_q[build_req.buffer] && held_code_q[build_req.buffer] == build_code))
  else
    $error("%m: pair %0d held-code decision differs from its completed builds", build_req.buffer);

  // a built context holds until the next build request for its pair
  for (genvar p = 0; p < PairCount; p++) begin : g_pair
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_live_q[p] <= 1'b0;
      end else if (build_take && srch_cons_build.buffer == PairIdxW'(p)) begin
        ctx_live_q[p] <= 1'b0;
      end else if (built_take && cons_srch_built.buffer == PairIdxW'(p)) begin
        ctx_live_q[p] <= 1'b1;
      end
    end

    ctx_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_live_q[p] && !(srch_cons_build_valid && srch_cons_build.buffer == PairIdxW'(p))
        |=> $stable(
        cons_eng_ctx[p/2][p%2]
    ) && $stable(
        cons_crc_pi[p/2][p%2]
    ) && $stable(
        cons_tree_sched_first[p/2][p%2]
    ))
    else $error("%m: context of pair %0d changed while built", p);
  end

endmodule

bind gal_cons gal_cons_chk u_chk (.*);
