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

    input logic [EngineCount-1:0] tree_cons_sched_rd_en,
    input logic [EngineCount-1:0][EnginePairW-1:0] tree_cons_sched_rd_buffer,
    input gal_sched_rec_t [EngineCount-1:0][PairsPerEngine-1:0] cons_tree_sched_first,
    input gal_hyp_ctx_t [EngineCount-1:0][PairsPerEngine-1:0] cons_eng_ctx,
    input logic [EngineCount-1:0][PairsPerEngine-1:0][DciKMax-1:0][DciKW-1:0] cons_crc_pi,

    input logic               enc_cons_req_valid,
    input logic               cons_enc_req_ready,
    input gal_enc_cons_req_t  enc_cons_req,
    input logic               cons_enc_mask_valid,
    input logic               enc_cons_mask_ready,
    input gal_enc_mask_beat_t cons_enc_mask,

    input logic build_take,
    input logic build_reuse,
    input logic build_start,
    input logic [$clog2(EncNMax / EncMaskBeat)-1:0] rank_beat_index,
    input logic rank_beat_valid,
    input logic rank_beat_ready,
    input logic rank_beat_last,
    input logic [EncMaskBeat-1:0] rank_beat_frozen,
    input logic [EncNMax/(1<<NodeLogMax)-1:0] rank_info_chunks,
    input logic owner_enc_q,
    input logic pi_busy,
    input logic pi_run_q,
    input logic [3:0] sched_wr_en,
    input logic [PairIdxW-1:0] sched_wr_buffer,
    input logic [3:0][SchedAddrW-3:0] sched_wr_row,
    input logic sched_done,
    input logic [1:0] sched_done_entry,
    input logic [1:0] pending_entry_q,
    input logic [EngineIdxW-1:0] sched_wr_engine,
    input logic [EnginePairW-1:0] sched_wr_within,
    input gal_hyp_ctx_t [PairCount-1:0] ctx_q,
    input gal_build_req_t pending_q
);

  localparam int unsigned OutstandingW = 4;
  localparam int unsigned Banks = 4;
  localparam int unsigned ChunkLog2 = NodeLogMax;
  localparam int unsigned Chunk = 1 << ChunkLog2;
  localparam int unsigned BeatChunks = EncMaskBeat / Chunk;
  localparam int unsigned DecChunks = DecNMax / Chunk;
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OrderW = $clog2(OrderDepth);

  logic code_req_take;
  logic code_rsp_take;
  logic built_take;
  logic enc_take;
  logic mask_take;
  logic build_beat_take;
  logic [OutstandingW-1:0] code_open_q;
  logic [OutstandingW-1:0] build_open_q;
  logic [OutstandingW-1:0] enc_open_q;
  logic [PairCount-1:0] ctx_live_q;
  logic [PairCount-1:0] held_valid_q;
  logic [PairCount-1:0][LogNW+$bits(gal_rm_mode_e)+DciKW+EW-1:0] held_code_q;
  logic [LogNW+$bits(gal_rm_mode_e)+DciKW+EW-1:0] build_code;
  logic [PairCount-1:0] pair_open_q;
  logic [PairCount-1:0] pair_fresh_q;
  gal_buf_done_t [OrderDepth-1:0] order_q;
  logic [OrderW-1:0] order_wr_q;
  logic [OrderW-1:0] order_rd_q;
  logic [OrderDepth-1:0][1:0] started_q;
  logic [OrderW-1:0] started_wr_q;
  logic [OrderW-1:0] started_rd_q;
  logic pass_open_q;
  logic pass_beat_seen_q;
  logic [$bits(rank_beat_index)-1:0] pass_next_index_q;
  logic [LogNW-1:0] pass_n_log2_q;
  logic [EncMaskBeat-1:0] beat_info;

  assign code_req_take = srch_cons_code_req_valid && cons_srch_code_req_ready;
  assign code_rsp_take = cons_srch_code_rsp_valid && srch_cons_code_rsp_ready;
  assign built_take = cons_srch_built_valid && srch_cons_built_ready;
  assign enc_take = enc_cons_req_valid && cons_enc_req_ready;
  assign mask_take = cons_enc_mask_valid && enc_cons_mask_ready && cons_enc_mask.last;
  assign build_code = {
    srch_cons_build.ctx.n_log2,
    srch_cons_build.ctx.mode,
    srch_cons_build.ctx.k,
    srch_cons_build.ctx.e
  };
  assign build_beat_take = rank_beat_valid && rank_beat_ready && !owner_enc_q;
  assign beat_info = ~rank_beat_frozen;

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

  // builds in flight: a pair takes no build before the last one into it is answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open_q  <= '0;
      pair_fresh_q <= '0;
    end else begin
      if (built_take) begin
        pair_open_q[cons_srch_built.buffer]  <= 1'b0;
        pair_fresh_q[cons_srch_built.buffer] <= 1'b0;
      end
      if (build_take) begin
        pair_open_q[srch_cons_build.buffer]  <= 1'b1;
        pair_fresh_q[srch_cons_build.buffer] <= !build_reuse;
      end
    end
  end

  build_pair_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_take |-> !pair_open_q[srch_cons_build.buffer])
  else $error("%m: build into pair %0d while its last build is open", srch_cons_build.buffer);

  // answers in the order the builds were taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q <= '0;
      order_wr_q <= '0;
      order_rd_q <= '0;
    end else begin
      if (build_take) begin
        order_q[order_wr_q].buffer <= srch_cons_build.buffer;
        order_q[order_wr_q].tag <= srch_cons_build.ctx.tag;
        order_wr_q <= order_wr_q + OrderW'(1);
      end
      if (built_take) begin
        order_rd_q <= order_rd_q + OrderW'(1);
      end
    end
  end

  built_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cons_srch_built_valid |-> build_open_q != '0 && cons_srch_built == order_q[order_rd_q])
  else
    $error(
        "%m: built answer pair %0d tag %0h out of take order",
        cons_srch_built.buffer,
        cons_srch_built.tag
    );

  builds_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) build_open_q <= OutstandingW'(OrderDepth - 2))
  else $error("%m: %0d builds open", build_open_q);

  // a build of a held code with none ahead is answered two cycles after it is taken
  reuse_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_take && build_reuse && build_open_q == '0 |-> ##2 cons_srch_built_valid
      && cons_srch_built.buffer == $past(
      srch_cons_build.buffer, 2
  ))
  else $error("%m: build of a held code not answered two cycles after it was taken");

  // stage R to stage S: one build pass at a time, beats in order, and the chunk map agrees
  // with every beat and holds through the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open_q <= 1'b0;
      pass_beat_seen_q <= 1'b0;
      pass_next_index_q <= '0;
      pass_n_log2_q <= '0;
    end else begin
      if (build_start) begin
        pass_open_q <= 1'b1;
        pass_beat_seen_q <= 1'b0;
        pass_next_index_q <= '0;
        pass_n_log2_q <= pending_q.ctx.n_log2;
      end else if (build_beat_take) begin
        pass_beat_seen_q  <= 1'b1;
        pass_next_index_q <= pass_next_index_q + 1'b1;
        if (rank_beat_last) begin
          pass_open_q <= 1'b0;
        end
      end
    end
  end

  pass_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n) build_start |-> !pass_open_q)
  else $error("%m: build started while the last build pass runs");

  pass_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n) build_beat_take |->
      pass_open_q && rank_beat_index == pass_next_index_q)
  else $error("%m: build beat %0d outside its pass or out of order", rank_beat_index);

  pass_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) build_beat_take |-> rank_beat_last ==
      ((32'(rank_beat_index) + 1) * EncMaskBeat >= (32'(1) << pass_n_log2_q)))
  else $error("%m: build pass of N=2^%0d ends at beat %0d", pass_n_log2_q, rank_beat_index);

  info_chunks_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pass_open_q && pass_beat_seen_q |-> $stable(
      rank_info_chunks
  ))
  else $error("%m: info_chunks changed during a build pass");

  info_chunks_past_code :
  assert property (@(posedge clk) disable iff (!rst_n) build_beat_take |->
      (rank_info_chunks >> ((32'(1) << pass_n_log2_q) / Chunk)) == '0)
  else $error("%m: info_chunks marks a chunk past N");

  for (genvar j = 0; j < BeatChunks; j++) begin : g_beat_chunk
    info_chunks_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        build_beat_take && (32'(rank_beat_index) * EncMaskBeat + j * Chunk < (32'(1) << pass_n_log2_q))
        |-> rank_info_chunks[32'(rank_beat_index)*BeatChunks+j] == (beat_info[j*Chunk+:Chunk] != '0))
    else
      $error(
          "%m: info_chunks bit of chunk %0d differs from its beat",
          32'(rank_beat_index) * BeatChunks + j
      );
  end

  // the interleaver table starts only when the last is done, and is busy from the next cycle
  // until it ends
  pi_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) build_start |-> !pi_busy)
  else $error("%m: interleaver table started while busy");

  pi_busy_started :
  assert property (@(posedge clk) disable iff (!rst_n) pi_busy |-> pi_run_q)
  else $error("%m: interleaver table busy without a build");

  pi_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) build_start |=> pi_busy)
  else $error("%m: interleaver table not busy after its start");

  // stage S finishes the builds in the order they left for the rank engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      started_wr_q <= '0;
      started_rd_q <= '0;
    end else begin
      if (build_start) begin
        started_q[started_wr_q] <= pending_entry_q;
        started_wr_q <= started_wr_q + OrderW'(1);
      end
      if (sched_done) begin
        started_rd_q <= started_rd_q + OrderW'(1);
      end
    end
  end

  sched_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) sched_done |->
      started_rd_q != started_wr_q && sched_done_entry == started_q[started_rd_q])
  else $error("%m: schedule of entry %0d done out of order", sched_done_entry);

  sched_builds_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      OrderW'(started_wr_q - started_rd_q) <= OrderW'(2))
  else $error("%m: more than two builds in stage S");

  // schedule writes go only to a pair with a fresh build open, inside its code, and never to
  // the pair that its list engine reads in that cycle
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    sched_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n) sched_wr_en[b] |->
        pair_fresh_q[sched_wr_buffer] && (32'(sched_wr_row[b]) * Banks + b <
        (32'(1) << ctx_q[sched_wr_buffer].n_log2)))
    else $error("%m: schedule write outside the pair being built");

    sched_write_unread :
    assert property (@(posedge clk) disable iff (!rst_n) sched_wr_en[b] |->
        !(tree_cons_sched_rd_en[sched_wr_engine] &&
        tree_cons_sched_rd_buffer[sched_wr_engine] == sched_wr_within))
    else $error("%m: schedule write to pair %0d while its list engine reads it", sched_wr_buffer);
  end

  // a build that takes the schedule its pair holds writes none
  reuse_writes_no_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_wr_en != '0 |-> !(pair_open_q[sched_wr_buffer] && !pair_fresh_q[sched_wr_buffer]))
  else $error("%m: schedule write during a build that keeps the held schedule");

  // code each pair holds, from the completed builds: a build keeps the schedule exactly when
  // its pair has finished a build of the same code since the reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
      held_code_q  <= '0;
    end else begin
      if (built_take && pair_fresh_q[cons_srch_built.buffer]) begin
        held_valid_q[cons_srch_built.buffer] <= 1'b1;
      end
      if (build_take && !build_reuse) begin
        held_valid_q[srch_cons_build.buffer] <= 1'b0;
        held_code_q[srch_cons_build.buffer]  <= build_code;
      end
    end
  end

  reuse_of_held_code :
  assert property (@(posedge clk) disable iff (!rst_n) build_take |-> build_reuse ==
      (held_valid_q[srch_cons_build.buffer] && held_code_q[srch_cons_build.buffer] == build_code))
  else
    $error(
        "%m: pair %0d held-code decision differs from its completed builds", srch_cons_build.buffer
    );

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
        cons_eng_ctx[p/PairsPerEngine][p%PairsPerEngine]
    ) && $stable(
        cons_crc_pi[p/PairsPerEngine][p%PairsPerEngine]
    ) && $stable(
        cons_tree_sched_first[p/PairsPerEngine][p%PairsPerEngine]
    ))
    else $error("%m: context of pair %0d changed while built", p);
  end

endmodule

bind gal_cons gal_cons_chk u_chk (.*);
