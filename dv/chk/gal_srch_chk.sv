module gal_srch_chk
  import gal_pkg::*;
#(
    localparam int unsigned JobCountW = $clog2(SrchJobSlots + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic          host_srch_job_valid,
    input logic          srch_host_job_ready,
    input gal_job_t      host_srch_job,
    input logic          srch_host_done_valid,
    input logic          host_srch_done_ready,
    input gal_job_done_t srch_host_done,

    input logic         srch_dma_rd_req_valid,
    input logic         dma_srch_rd_req_ready,
    input gal_dma_req_t srch_dma_rd_req,

    input logic            srch_dma_gather_req_valid,
    input logic            dma_srch_gather_req_ready,
    input gal_gather_req_t srch_dma_gather_req,

    input logic             srch_dma_wr_req_valid,
    input logic             dma_srch_wr_req_ready,
    input gal_dma_req_t     srch_dma_wr_req,
    input logic             srch_dma_wr_beat_valid,
    input logic             dma_srch_wr_beat_ready,
    input gal_dma_wr_beat_t srch_dma_wr_beat,
    input logic             dma_srch_wr_rsp_valid,
    input logic             srch_dma_wr_rsp_ready,

    input logic           srch_cons_code_req_valid,
    input logic           cons_srch_code_req_ready,
    input gal_code_req_t  srch_cons_code_req,
    input logic           srch_cons_build_valid,
    input logic           cons_srch_build_ready,
    input gal_build_req_t srch_cons_build,
    input logic           cons_srch_built_valid,
    input logic           srch_cons_built_ready,
    input gal_buf_done_t  cons_srch_built,

    input logic           srch_rrec_fill_valid,
    input logic           rrec_srch_fill_ready,
    input gal_fill_req_t  srch_rrec_fill,
    input logic           rrec_srch_filled_valid,
    input logic           srch_rrec_filled_ready,
    input gal_fill_done_t rrec_srch_filled,

    input logic              [EngineCount-1:0] srch_tree_start_valid,
    input logic              [EngineCount-1:0] tree_srch_start_ready,
    input gal_engine_start_t [EngineCount-1:0] srch_tree_start,
    input logic              [EngineCount-1:0] srch_eng_abort,
    input logic              [EngineCount-1:0] tree_srch_end_valid,
    input logic              [EngineCount-1:0] crc_srch_verdict_valid,
    input logic              [EngineCount-1:0] srch_crc_verdict_ready,
    input gal_verdict_t      [EngineCount-1:0] crc_srch_verdict,

    input logic                                         front_store_assign_valid,
    input gal_srch_hyp_t                                front_store_assign_hyp,
    input logic                                         store_front_room,
    input logic          [EngineCount-1:0]              front_store_verdict_valid,
    input logic          [EngineCount-1:0][HypTagW-1:0] front_store_verdict_tag,
    input logic                                         store_hit_valid,
    input logic                                         hit_store_ready,
    input gal_srch_hyp_t                                store_hit_hyp,

    input logic          [SrchJobSlots-1:0] job_valid,
    input logic          [SrchJobSlots-1:0] job_aborted,
    input logic          [ SrchJobIdxW-1:0] job_tail,
    input logic          [ SrchJobIdxW-1:0] job_head,
    input logic          [   JobCountW-1:0] job_count,
    input logic          [   SrchPairs-1:0] pair_busy,
    input logic                             code_full,
    input logic                             ready_full,
    input logic          [SrchJobSlots-1:0] store_job_busy,
    input logic          [ SrchJobIdxW-1:0] hit_job,
    input gal_srch_hyp_t                    pair_hyp      [  SrchPairs],
    input logic          [ EngineCount-1:0] held_valid,
    input gal_srch_hyp_t                    held_hyp      [EngineCount],
    input logic          [SrchJobSlots-1:0] job_stop,
    input gal_srch_hyp_t                    ready_hyp,
    input gal_code_rsp_t                    ready_rsp,

    input logic           [   SrchPairs-1:0]                  pair_filled,
    input logic           [   SrchPairs-1:0]                  pair_built,
    input logic           [   SrchPairs-1:0]                  pair_running,
    input logic           [   SrchPairs-1:0]                  pair_ended,
    input logic           [ EngineCount-1:0][EnginePairW-1:0] held_buffer,
    input logic           [ EngineCount-1:0]                  park_valid,
    input gal_build_req_t                                     park_build    [EngineCount],
    input logic           [ EngineCount-1:0][EnginePairW-1:0] run_buffer,
    input logic           [ EngineCount-1:0]                  engine_busy,
    input logic           [ EngineCount-1:0]                  engine_started,
    input gal_srch_hyp_t                                      code_hyp,
    input logic           [             2:0]                  gen_state,
    input logic           [ SrchJobIdxW-1:0]                  job_issue,
    input logic           [SrchJobSlots-1:0]                  job_issued
);

  localparam int unsigned OrderDepth = SrchJobSlots + 2;
  localparam int unsigned DueDepth = PairsPerEngine + 1;
  localparam int unsigned TagCount = 1 << HypTagW;
  localparam int unsigned TagHalf = TagCount / 2;

  typedef struct packed {
    gal_engine_start_t      start;
    logic [SrchJobIdxW-1:0] job;
  } due_t;

  logic              [  SrchPairs-1:0] engine_hold_q;
  logic              [EngineCount-1:0] engine_running_q;
  gal_engine_start_t                   engine_start_q   [EngineCount];
  logic              [SrchJobIdxW-1:0] engine_job_q     [EngineCount];
  due_t                                verdict_due_q    [EngineCount] [DueDepth];
  int unsigned                         verdict_count_q  [EngineCount];
  logic              [EngineCount-1:0] started_once_q;
  logic              [    HypTagW-1:0] last_start_tag_q [EngineCount];
  logic              [ EngineIdxW-1:0] tag_engine_q     [   TagCount];
  logic              [   TagCount-1:0] tag_open_q;
  logic              [  SrchPairs-1:0] fill_out_q;
  logic              [  SrchPairs-1:0] build_out_q;
  logic              [    HypTagW-1:0] fill_tag_q       [  SrchPairs];
  logic              [    HypTagW-1:0] build_tag_q      [  SrchPairs];
  logic              [   RingIdxW-1:0] order_ring_q     [ OrderDepth];
  logic              [SrchJobIdxW-1:0] order_slot_q     [ OrderDepth];
  int unsigned                         order_count_q;
  logic                                write_out_q;
  logic              [SrchJobIdxW-1:0] write_job_q;
  logic                                job_take;
  logic                                done_take;
  logic              [EngineCount-1:0] start_take;
  logic              [EngineCount-1:0] verdict_take;
  logic                                wr_req_take;
  logic                                wr_rsp_take;
  logic                                wr_req_new;
  logic                                wr_req_held_q;
  logic                                done_new;
  logic                                done_held_q;
  logic              [EngineCount-1:0] start_new;
  logic              [EngineCount-1:0] start_held_q;
  logic                                gather_new;
  logic                                gather_held_q;
  int                                  beats_owed_q;

  function automatic int unsigned pair_of(int unsigned engine, logic [EnginePairW-1:0] buffer);
    return PairsPerEngine * engine + int'(buffer);
  endfunction

  assign job_take    = host_srch_job_valid && srch_host_job_ready;
  assign done_take   = srch_host_done_valid && host_srch_done_ready;
  assign start_take  = srch_tree_start_valid & tree_srch_start_ready;
  assign verdict_take = crc_srch_verdict_valid & srch_crc_verdict_ready;
  assign wr_req_take = srch_dma_wr_req_valid && dma_srch_wr_req_ready;
  assign wr_rsp_take = dma_srch_wr_rsp_valid && srch_dma_wr_rsp_ready;

  // port-side bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_hold_q    <= '0;
      engine_running_q <= '0;
      started_once_q   <= '0;
      tag_open_q       <= '0;
      fill_out_q       <= '0;
      build_out_q      <= '0;
      order_count_q    <= 0;
      write_out_q      <= 1'b0;
      write_job_q      <= '0;
      for (int e = 0; e < EngineCount; e++) begin
        verdict_count_q[e] <= 0;
        engine_start_q[e]  <= '0;
      end
    end else begin
      for (int e = 0; e < EngineCount; e++) begin
        int unsigned count;
        count = verdict_count_q[e];
        if (start_take[e]) begin
          engine_hold_q[pair_of(e, srch_tree_start[e].buffer)] <= 1'b1;
          engine_running_q[e] <= 1'b1;
          engine_start_q[e] <= srch_tree_start[e];
          engine_job_q[e] <= pair_hyp[pair_of(e, srch_tree_start[e].buffer)].job;
          started_once_q[e] <= 1'b1;
          last_start_tag_q[e] <= srch_tree_start[e].tag;
        end
        if (tree_srch_end_valid[e]) begin
          engine_running_q[e] <= 1'b0;
        end
        if (verdict_take[e]) begin
          engine_hold_q[pair_of(e, crc_srch_verdict[e].buffer)] <= 1'b0;
        end
        if (front_store_verdict_valid[e]) begin
          tag_open_q[front_store_verdict_tag[e]] <= 1'b0;
        end

        // verdicts due on this engine, oldest first
        if (verdict_take[e]) begin
          for (int i = 0; i < DueDepth - 1; i++) begin
            verdict_due_q[e][i] <= verdict_due_q[e][i+1];
          end
        end
        if (start_take[e] && (count - (verdict_take[e] ? 1 : 0) < DueDepth)) begin
          verdict_due_q[e][count-(verdict_take[e]?1 : 0)] <= '{
              start: srch_tree_start[e],
              job: pair_hyp[pair_of(e, srch_tree_start[e].buffer)].job
          };
        end
        verdict_count_q[e] <= count + (start_take[e] ? 1 : 0) - (verdict_take[e] ? 1 : 0);
      end

      if (front_store_assign_valid) begin
        tag_open_q[front_store_assign_hyp.tag] <= 1'b1;
      end
      if (srch_rrec_fill_valid && rrec_srch_fill_ready) begin
        fill_out_q[srch_rrec_fill.buffer] <= 1'b1;
        fill_tag_q[srch_rrec_fill.buffer] <= srch_rrec_fill.tag;
        tag_engine_q[srch_rrec_fill.tag]  <= EngineIdxW'(int'(srch_rrec_fill.buffer) / PairsPerEngine);
      end
      if (rrec_srch_filled_valid && srch_rrec_filled_ready) begin
        fill_out_q[rrec_srch_filled.buffer] <= 1'b0;
      end
      if (srch_cons_build_valid && cons_srch_build_ready) begin
        build_out_q[srch_cons_build.buffer] <= 1'b1;
        build_tag_q[srch_cons_build.buffer] <= srch_cons_build.ctx.tag;
      end
      if (cons_srch_built_valid && srch_cons_built_ready) begin
        build_out_q[cons_srch_built.buffer] <= 1'b0;
      end

      if (done_take) begin
        for (int i = 0; i < OrderDepth - 1; i++) begin
          order_ring_q[i] <= order_ring_q[i+1];
          order_slot_q[i] <= order_slot_q[i+1];
        end
      end
      if (job_take) begin
        order_ring_q[order_count_q-(done_take?1 : 0)] <= host_srch_job.ring;
        order_slot_q[order_count_q-(done_take?1 : 0)] <= job_tail;
      end
      order_count_q <= order_count_q + (job_take ? 1 : 0) - (done_take ? 1 : 0);

      if (wr_req_take) begin
        write_out_q <= 1'b1;
        write_job_q <= hit_job;
      end else if (wr_rsp_take) begin
        write_out_q <= 1'b0;
      end
    end
  end

  // the oldest number whose decode has not returned, seen from the verdict ports
  logic [HypTagW-1:0] oldest_open;
  logic               any_open;

  always_comb begin
    oldest_open = front_store_assign_hyp.tag;
    any_open    = 1'b0;
    for (int d = TagCount - 1; d > 0; d--) begin
      logic [HypTagW-1:0] tag;
      tag = front_store_assign_hyp.tag - HypTagW'(d);
      if (!any_open && tag_open_q[tag]) begin
        oldest_open = tag;
        any_open    = 1'b1;
      end
    end
  end

  // a request seen for the first time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_held_q <= 1'b0;
      done_held_q   <= 1'b0;
      start_held_q  <= '0;
      gather_held_q <= 1'b0;
    end else begin
      start_held_q  <= srch_tree_start_valid & ~tree_srch_start_ready;
      gather_held_q <= srch_dma_gather_req_valid;
      wr_req_held_q <= srch_dma_wr_req_valid && !dma_srch_wr_req_ready;
      done_held_q   <= srch_host_done_valid && !host_srch_done_ready;
    end
  end

  assign wr_req_new = srch_dma_wr_req_valid && !wr_req_held_q;
  assign done_new   = srch_host_done_valid && !done_held_q;
  assign start_new  = srch_tree_start_valid & ~start_held_q;
  assign gather_new = srch_dma_gather_req_valid && srch_rrec_fill_valid && !gather_held_q;

  // the job table is a ring of job_count valid slots from job_head
  logic job_ring_ok;

  always_comb begin
    job_ring_ok = (job_tail == job_head + SrchJobIdxW'(job_count));
    for (int j = 0; j < SrchJobSlots; j++) begin
      if (job_valid[j] != (((SrchJobIdxW'(j) - job_head) < SrchJobIdxW'(job_count)) ||
                           (job_count == SrchJobSlots))) begin
        job_ring_ok = 1'b0;
      end
    end
  end

  // output handshakes
  gal_stream_chk #(
      .Width($bits(gal_job_done_t))
  ) u_done_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(srch_host_done_valid),
      .ready(host_srch_done_ready),
      .data (srch_host_done)
  );

  gal_stream_chk #(
      .Width($bits(gal_dma_req_t))
  ) u_rd_req_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(srch_dma_rd_req_valid),
      .ready(dma_srch_rd_req_ready),
      .data (srch_dma_rd_req)
  );

  gal_stream_chk #(
      .Width($bits(gal_gather_req_t))
  ) u_gather_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(srch_dma_gather_req_valid),
      .ready(dma_srch_gather_req_ready),
      .data (srch_dma_gather_req)
  );

  gal_stream_chk #(
      .Width($bits(gal_dma_req_t))
  ) u_wr_req_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(srch_dma_wr_req_valid),
      .ready(dma_srch_wr_req_ready),
      .data (srch_dma_wr_req)
  );

  gal_stream_chk #(
      .Width($bits(gal_dma_wr_beat_t))
  ) u_wr_beat_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(srch_dma_wr_beat_valid),
      .ready(dma_srch_wr_beat_ready),
      .data (srch_dma_wr_beat)
  );

  gal_stream_chk #(
      .Width($bits(gal_code_req_t))
  ) u_code_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(srch_cons_code_req_valid),
      .ready(cons_srch_code_req_ready),
      .data (srch_cons_code_req)
  );

  gal_stream_chk #(
      .Width($bits(gal_build_req_t))
  ) u_build_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(srch_cons_build_valid),
      .ready(cons_srch_build_ready),
      .data (srch_cons_build)
  );

  gal_stream_chk #(
      .Width($bits(gal_fill_req_t))
  ) u_fill_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(srch_rrec_fill_valid),
      .ready(rrec_srch_fill_ready),
      .data (srch_rrec_fill)
  );

  // write beats come only after the request, two per record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_owed_q <= 0;
    end else begin
      beats_owed_q <= beats_owed_q + (wr_req_take ? int'(srch_dma_wr_req.beats) : 0) -
          ((srch_dma_wr_beat_valid && dma_srch_wr_beat_ready) ? 1 : 0);
    end
  end

  write_beats_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   srch_dma_wr_beat_valid |-> (beats_owed_q > 0) &&
                   (srch_dma_wr_beat.last == (beats_owed_q == 1)))
  else $error("%m: write beat without a request, or last on the wrong beat");

  pairs_free_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (job_valid == '0) |-> (pair_busy == '0) && !code_full && !ready_full &&
                   (engine_running_q == '0) && (engine_hold_q == '0) && (held_valid == '0))
  else $error("%m: a buffer pair or hypothesis is held with no job");

  // a pair is free only when neither its engine nor its gal_crc holds it
  pair_free_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) (pair_busy & engine_hold_q) == engine_hold_q)
  else $error("%m: buffer pair released while its engine or gal_crc holds it");

  filled_matches_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rrec_srch_filled_valid |-> fill_out_q[rrec_srch_filled.buffer] &&
                   (fill_tag_q[rrec_srch_filled.buffer] == rrec_srch_filled.tag))
  else $error("%m: fill done with no fill outstanding on that buffer and tag");

  built_matches_build :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cons_srch_built_valid |-> build_out_q[cons_srch_built.buffer] &&
                   (build_tag_q[cons_srch_built.buffer] == cons_srch_built.tag))
  else $error("%m: build done with no build outstanding on that buffer and tag");

  // the llr buffer is free from the end event, the context and schedule only from the verdict
  build_not_engine_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
                   srch_cons_build_valid |-> !engine_hold_q[srch_cons_build.buffer])
  else $error("%m: build into a pair whose verdict is due");

  gather_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gather_new |-> !job_aborted[pair_hyp[srch_rrec_fill.buffer].job])
  else $error("%m: gather offered for an aborted job");

  // numbers go out only with room in the store, and never 8 or more past the oldest decode
  // still to return
  assign_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   front_store_assign_valid |-> store_front_room &&
                   (!any_open || (HypTagW'(front_store_assign_hyp.tag - oldest_open) <
                                  HypTagW'(VerdictSlots))))
  else $error("%m: hypothesis assigned past the 8 numbers the store holds");

  committed_of_live_job :
  assert property (@(posedge clk) disable iff (!rst_n)
                   store_hit_valid |-> !job_aborted[store_hit_hyp.job])
  else $error("%m: verdict of an aborted job offered to the hit writer");

  // a completed job holds no pair, engine, verdict or number
  logic [SrchJobSlots-1:0] job_held_by_pair;

  always_comb begin
    job_held_by_pair = '0;
    for (int p = 0; p < SrchPairs; p++) begin
      if (pair_busy[p]) begin
        job_held_by_pair[pair_hyp[p].job] = 1'b1;
      end
    end
    for (int e = 0; e < EngineCount; e++) begin
      if (held_valid[e]) begin
        job_held_by_pair[held_hyp[e].job] = 1'b1;
      end
      if (engine_running_q[e]) begin
        job_held_by_pair[engine_job_q[e]] = 1'b1;
      end
      for (int i = 0; i < DueDepth; i++) begin
        if (i < verdict_count_q[e]) begin
          job_held_by_pair[verdict_due_q[e][i].job] = 1'b1;
        end
      end
    end
  end

  free_before_done :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_new |-> (order_count_q > 0) && !job_held_by_pair[order_slot_q[0]] &&
                   !store_job_busy[order_slot_q[0]])
  else $error("%m: job completed while a pair, an engine or the store still holds it");

  for (genvar e = 0; e < EngineCount; e++) begin : g_engine
    localparam int unsigned Pair0 = PairsPerEngine * e;
    logic [PairIdxW-1:0] start_pair;
    logic [PairIdxW-1:0] verdict_pair;

    assign start_pair   = PairIdxW'(Pair0 + int'(srch_tree_start[e].buffer));
    assign verdict_pair = PairIdxW'(Pair0 + int'(crc_srch_verdict[e].buffer));

    gal_stream_chk #(
        .Width($bits(gal_engine_start_t))
    ) u_start_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(srch_tree_start_valid[e]),
        .ready(tree_srch_start_ready[e]),
        .data (srch_tree_start[e])
    );

    fill_not_engine_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
                     srch_rrec_fill_valid |->
                     !(engine_running_q[e] &&
                       (PairIdxW'(Pair0 + int'(engine_start_q[e].buffer)) == srch_rrec_fill.buffer)) &&
                     !(srch_tree_start_valid[e] && (start_pair == srch_rrec_fill.buffer)))
    else $error("%m: fill into the pair the engine runs or is offered");

    start_on_loaded_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
                     srch_tree_start_valid[e] |-> !fill_out_q[start_pair] && !build_out_q[start_pair] &&
                     (fill_tag_q[start_pair] == srch_tree_start[e].tag) &&
                     (build_tag_q[start_pair] == srch_tree_start[e].tag))
    else $error("%m: engine start on a pair whose fill or build is not back");

    // a number is decoded on the engine whose pair it was filled into
    start_own_engine :
    assert property (@(posedge clk) disable iff (!rst_n)
                     srch_tree_start_valid[e] |->
                     (tag_engine_q[srch_tree_start[e].tag] == EngineIdxW'(e)))
    else $error("%m: engine started on a hypothesis filled for another engine");

    start_in_number_order :
    assert property (@(posedge clk) disable iff (!rst_n)
                     start_take[e] && started_once_q[e] |->
                     (HypTagW'(srch_tree_start[e].tag - last_start_tag_q[e]) != '0) &&
                     (HypTagW'(srch_tree_start[e].tag - last_start_tag_q[e]) < HypTagW'(TagHalf)))
    else $error("%m: engine started out of number order");

    one_decode_at_a_time :
    assert property (@(posedge clk) disable iff (!rst_n) start_take[e] |-> !engine_running_q[e])
    else $error("%m: engine started while a decode runs");

    end_while_running :
    assert property (@(posedge clk) disable iff (!rst_n)
                     tree_srch_end_valid[e] |-> engine_running_q[e])
    else $error("%m: engine end with no decode running");

    // gal_crc may still hold the other pair for the previous verdict, never the started one
    start_beside_one_verdict :
    assert property (@(posedge clk) disable iff (!rst_n)
                     start_take[e] |-> (verdict_count_q[e] - (verdict_take[e] ? 1 : 0) <= 1) &&
                     (!engine_hold_q[start_pair] ||
                      (verdict_take[e] && (crc_srch_verdict[e].buffer == srch_tree_start[e].buffer))))
    else $error("%m: engine start on a pair that gal_crc still holds, or two verdicts due");

    verdict_matches_start :
    assert property (@(posedge clk) disable iff (!rst_n)
                     verdict_take[e] |-> (verdict_count_q[e] > 0) &&
                     (crc_srch_verdict[e].buffer == verdict_due_q[e][0].start.buffer) &&
                     (crc_srch_verdict[e].tag == verdict_due_q[e][0].start.tag))
    else $error("%m: verdict taken out of the engine's start order");

    verdict_after_end :
    assert property (@(posedge clk) disable iff (!rst_n)
                     crc_srch_verdict_valid[e] |-> !(engine_running_q[e] && (verdict_count_q[e] == 1)))
    else $error("%m: verdict of a decode before its engine end");

    verdict_releases_busy_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
                     verdict_take[e] |-> pair_busy[verdict_pair])
    else $error("%m: verdict for a pair that is already released");

    engine_abort_while_running :
    assert property (@(posedge clk) disable iff (!rst_n) srch_eng_abort[e] |-> engine_running_q[e])
    else $error("%m: engine abort with no decode running");

    start_not_aborted :
    assert property (@(posedge clk) disable iff (!rst_n)
                     start_new[e] |-> !job_aborted[pair_hyp[start_pair].job])
    else $error("%m: engine start offered for an aborted job");
  end

  // pair choice, recomputed from the pair, engine and build events on the ports
  typedef struct packed {
    logic [LogNW-1:0] n_log2;
    gal_rm_mode_e     mode;
    logic [DciKW-1:0] k;
    logic [EW-1:0]    e;
  } code_t;

  logic        [  SrchPairs-1:0] rule_busy_q;
  logic        [  SrchPairs-1:0] rule_ended_q;
  logic        [  SrchPairs-1:0] rule_refill_q;
  logic        [  SrchPairs-1:0] rule_code_valid_q;
  code_t                         rule_code_q       [  SrchPairs];
  logic        [    HypTagW-1:0] rule_tag_q        [  SrchPairs];
  logic        [EngineCount-1:0] rule_park_q;
  logic        [   PairIdxW-1:0] rule_park_pair_q  [EngineCount];
  logic        [    HypTagW-1:0] rule_park_tag_q   [EngineCount];
  int unsigned                   rule_load_q       [EngineCount];

  code_t                         hyp_code;
  logic        [  SrchPairs-1:0] pair_verdict;
  logic        [  SrchPairs-1:0] pair_match;
  logic        [  SrchPairs-1:0] run_pair;
  logic        [EngineCount-1:0] engine_refilled;
  logic        [EngineCount-1:0] engine_parked;
  logic        [EngineCount-1:0] engine_can_take;
  logic        [   PairIdxW-1:0] engine_pair       [EngineCount];
  logic        [ EngineIdxW-1:0] expect_engine;
  logic                          expect_found;
  logic                          park_leaving;
  logic                          hyp_ready;

  logic                          assign_seen_q;
  logic        [    HypTagW-1:0] assign_tag_q;
  logic        [EngineCount-1:0] assign_can_take_q;
  logic        [ EngineIdxW-1:0] assign_engine_q;
  logic        [   PairIdxW-1:0] assign_pair_q     [EngineCount];
  logic        [  SrchPairs-1:0] assign_held_q;
  logic        [ EngineIdxW-1:0] fill_engine;

  assign hyp_code = '{
          n_log2: ready_rsp.n_log2,
          mode: ready_rsp.mode,
          k: DciKW'(ready_hyp.a) + DciKW'(DciCrcW),
          e: ready_hyp.e
      };

  always_comb begin
    for (int p = 0; p < SrchPairs; p++) begin
      int unsigned e;
      e = p / PairsPerEngine;
      run_pair[p] = (pair_of(e, engine_start_q[e].buffer) == p);
      pair_verdict[p] = verdict_take[e] && (int'(crc_srch_verdict[e].buffer) == p % PairsPerEngine);
      pair_match[p] = rule_code_valid_q[p] && (rule_code_q[p] == hyp_code);
    end
  end

  // a parked build counts as left from the cycle it shows on the build port
  always_comb begin
    park_leaving = 1'b0;
    for (int e = 0; e < EngineCount; e++) begin
      int unsigned first;
      logic [PairsPerEngine-1:0] free;
      logic [PairsPerEngine-1:0] ended;
      logic [PairsPerEngine-1:0] match;
      first = PairsPerEngine * e;
      engine_refilled[e] = 1'b0;
      for (int b = 0; b < PairsPerEngine; b++) begin
        free[b] = !rule_busy_q[first+b];
        ended[b] = rule_busy_q[first+b] && rule_ended_q[first+b];
        match[b] = pair_match[first+b];
        engine_refilled[e] = engine_refilled[e] || rule_refill_q[first+b];
      end
      engine_parked[e] = rule_park_q[e] &&
          !(srch_cons_build_valid && (srch_cons_build.buffer == rule_park_pair_q[e]) &&
            (srch_cons_build.ctx.tag == rule_park_tag_q[e]));
      if (engine_refilled[e] || engine_parked[e]) begin
        ended = '0;
      end
      engine_can_take[e] = (free != '0) || (ended != '0);

      // matching free pair, lower free pair, matching ended pair, lower ended pair
      engine_pair[e] = PairIdxW'(first);
      if ((free & match) != '0) begin
        engine_pair[e] = PairIdxW'(first + ((free[0] && match[0]) ? 0 : 1));
      end else if (free != '0) begin
        engine_pair[e] = PairIdxW'(first + (free[0] ? 0 : 1));
      end else if ((ended & match) != '0) begin
        engine_pair[e] = PairIdxW'(first + ((ended[0] && match[0]) ? 0 : 1));
      end else if (ended != '0) begin
        engine_pair[e] = PairIdxW'(first + (ended[0] ? 0 : 1));
      end

      // a parked build whose verdict is in takes the free build port in this cycle
      if (engine_parked[e] && !srch_cons_build_valid) begin
        logic resolved;
        resolved = !engine_refilled[e];
        for (int b = 0; b < PairsPerEngine; b++) begin
          if (rule_refill_q[first+b] && pair_verdict[first+b]) begin
            resolved = 1'b1;
          end
        end
        park_leaving = park_leaving || resolved;
      end
    end
  end

  // fewest hypotheses loaded or running, engine 0 on a tie
  always_comb begin
    expect_engine = '0;
    expect_found  = 1'b0;
    for (int e = 0; e < EngineCount; e++) begin
      if (engine_can_take[e] &&
          (!expect_found || (rule_load_q[e] < rule_load_q[int'(expect_engine)]))) begin
        expect_engine = EngineIdxW'(e);
        expect_found  = 1'b1;
      end
    end
  end

  assign hyp_ready   = ready_full && !job_stop[ready_hyp.job] && ready_rsp.valid_code;

  // the pair of an assignment shows on the fill port in the next cycle
  assign fill_engine = EngineIdxW'(int'(srch_rrec_fill.buffer) / PairsPerEngine);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assign_seen_q     <= 1'b0;
      assign_tag_q      <= '0;
      assign_can_take_q <= '0;
      assign_engine_q   <= '0;
      assign_held_q     <= '0;
      for (int e = 0; e < EngineCount; e++) begin
        assign_pair_q[e] <= '0;
      end
    end else begin
      assign_seen_q     <= front_store_assign_valid;
      assign_tag_q      <= front_store_assign_hyp.tag;
      assign_can_take_q <= engine_can_take;
      assign_engine_q   <= expect_engine;
      assign_held_q     <= rule_busy_q & rule_ended_q & ~pair_verdict;
      for (int e = 0; e < EngineCount; e++) begin
        assign_pair_q[e] <= engine_pair[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_busy_q       <= '0;
      rule_ended_q      <= '0;
      rule_refill_q     <= '0;
      rule_code_valid_q <= '0;
      rule_park_q       <= '0;
      for (int e = 0; e < EngineCount; e++) begin
        rule_load_q[e] <= 0;
      end
    end else begin
      for (int p = 0; p < SrchPairs; p++) begin
        int unsigned e;
        logic assigned;
        logic held;
        logic refill;
        logic dropped;
        e = p / PairsPerEngine;
        assigned = assign_seen_q && (int'(srch_rrec_fill.buffer) == p);
        held = assigned && assign_held_q[p];
        refill = rule_refill_q[p] || held;
        dropped  = front_store_verdict_valid[e] && !verdict_take[e] && rule_busy_q[p] &&
            (rule_tag_q[p] == front_store_verdict_tag[e]);

        if (assigned) begin
          rule_busy_q[p]       <= 1'b1;
          rule_tag_q[p]        <= srch_rrec_fill.tag;
          rule_code_valid_q[p] <= 1'b0;
        end else if ((pair_verdict[p] && !refill) || dropped) begin
          rule_busy_q[p] <= 1'b0;
        end
        rule_refill_q[p] <= refill && !pair_verdict[p];

        if (pair_verdict[p]) begin
          rule_ended_q[p] <= 1'b0;
        end else if (tree_srch_end_valid[e] && engine_running_q[e] && run_pair[p]) begin
          rule_ended_q[p] <= 1'b1;
        end

        if (cons_srch_built_valid && srch_cons_built_ready &&
            (int'(cons_srch_built.buffer) == p)) begin
          rule_code_valid_q[p] <= 1'b1;
        end
        if (srch_cons_build_valid && cons_srch_build_ready && (int'(srch_cons_build.buffer) == p)) begin
          rule_code_q[p] <= '{
              n_log2: srch_cons_build.ctx.n_log2,
              mode: srch_cons_build.ctx.mode,
              k: srch_cons_build.ctx.k,
              e: srch_cons_build.ctx.e
          };
        end

        if (held) begin
          rule_park_q[e]      <= 1'b1;
          rule_park_pair_q[e] <= PairIdxW'(p);
          rule_park_tag_q[e]  <= srch_rrec_fill.tag;
        end
      end

      for (int e = 0; e < EngineCount; e++) begin
        if (rule_park_q[e] && !engine_parked[e]) begin
          rule_park_q[e] <= 1'b0;
        end
        rule_load_q[e] <= rule_load_q[e] +
            ((assign_seen_q && (int'(fill_engine) == e)) ? 1 : 0) -
            ((tree_srch_end_valid[e] && engine_running_q[e]) ? 1 : 0) -
            ((front_store_verdict_valid[e] && !verdict_take[e]) ? 1 : 0);
      end
    end
  end

  assign_engine_can_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   assign_seen_q |-> srch_rrec_fill_valid && (srch_rrec_fill.tag == assign_tag_q) &&
                   assign_can_take_q[fill_engine])
  else $error("%m: hypothesis assigned to a list engine that cannot take it");

  assign_engine_least_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   assign_seen_q |-> (fill_engine == assign_engine_q))
  else $error("%m: hypothesis not assigned to the least loaded list engine, engine 0 on a tie");

  assign_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   assign_seen_q |-> (srch_rrec_fill.buffer == assign_pair_q[fill_engine]))
  else $error("%m: hypothesis assigned a pair out of the order of choice");

  // the gather, fill and build of an assignment each go out through one request register, so
  // an assignment waits while the previous ones are still offered. a parked build that leaves
  // in this cycle takes the build port, and the assignment waits that cycle for it
  assign_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hyp_ready && (engine_can_take != '0) && store_front_room &&
                   !srch_dma_gather_req_valid && !srch_rrec_fill_valid && !srch_cons_build_valid &&
                   !park_leaving |-> front_store_assign_valid)
  else $error("%m: hypothesis ready for assignment waits while a list engine can take it");

  // helper invariants of the buffer proof, which closes by induction with them
  logic fill_state_ok;
  logic build_state_ok;
  logic decode_state_ok;
  logic engine_state_ok;
  logic refill_state_ok;
  logic hyp_jobs_ok;

  always_comb begin
    fill_state_ok   = 1'b1;
    build_state_ok  = 1'b1;
    decode_state_ok = 1'b1;
    hyp_jobs_ok     = 1'b1;
    for (int p = 0; p < SrchPairs; p++) begin
      int unsigned e;
      logic tag_ok;
      logic held;
      logic fill_offered;
      logic build_offered;
      logic parked;
      e = p / PairsPerEngine;
      held = held_valid[e] && (pair_of(e, held_buffer[e]) == p);
      fill_offered = srch_rrec_fill_valid && (int'(srch_rrec_fill.buffer) == p);
      build_offered = srch_cons_build_valid && (int'(srch_cons_build.buffer) == p);
      parked = park_valid[e] && (int'(park_build[e].buffer) == p);

      // fill
      tag_ok = !fill_out_q[p] || (pair_busy[p] && !pair_filled[p] &&
                                  (fill_tag_q[p] == pair_hyp[p].tag));
      tag_ok = tag_ok && (!fill_offered || (pair_busy[p] && !pair_filled[p] &&
                                            (srch_rrec_fill.tag == pair_hyp[p].tag)));
      tag_ok = tag_ok && (!(pair_busy[p] && pair_filled[p]) || (fill_tag_q[p] == pair_hyp[p].tag));
      tag_ok = tag_ok && (!(pair_busy[p] && !pair_filled[p]) || (fill_offered != fill_out_q[p]));
      fill_state_ok = fill_state_ok && tag_ok;

      // build
      tag_ok = !build_out_q[p] || (pair_busy[p] && !pair_built[p] &&
                                   (build_tag_q[p] == pair_hyp[p].tag));
      tag_ok = tag_ok && (!build_offered || (pair_busy[p] && !pair_built[p] && !pair_running[p] &&
                                             (srch_cons_build.ctx.tag == pair_hyp[p].tag)));
      tag_ok = tag_ok && (!parked || (pair_busy[p] && !pair_built[p] &&
                                      (park_build[e].ctx.tag == pair_hyp[p].tag)));
      tag_ok = tag_ok && (!(pair_busy[p] && pair_built[p]) || (build_tag_q[p] == pair_hyp[p].tag));
      tag_ok = tag_ok && (!(pair_busy[p] && !pair_built[p]) ||
                          ((32'(build_offered) + 32'(build_out_q[p]) + 32'(parked)) == 1));
      build_state_ok = build_state_ok && tag_ok;

      // decode
      if ((pair_running[p] && !pair_busy[p]) ||
          (pair_running[p] && !held && !(pair_filled[p] && pair_built[p])) ||
          (pair_ended[p] && !(pair_running[p] && engine_hold_q[p])) ||
          (engine_hold_q[p] && !pair_running[p]) ||
          (engine_hold_q[p] && !pair_ended[p] &&
           !(engine_running_q[e] && (pair_of(
              e, engine_start_q[e].buffer
          ) == p)))) begin
        decode_state_ok = 1'b0;
      end

      if (pair_busy[p] && !job_valid[pair_hyp[p].job]) begin
        hyp_jobs_ok = 1'b0;
      end
    end

    for (int e = 0; e < EngineCount; e++) begin
      if (held_valid[e] && !job_valid[held_hyp[e].job]) begin
        hyp_jobs_ok = 1'b0;
      end
    end
    if ((code_full && !job_valid[code_hyp.job]) || (ready_full && !job_valid[ready_hyp.job])) begin
      hyp_jobs_ok = 1'b0;
    end
    // GEN_IDLE is state 0
    if ((gen_state != '0) && !(job_valid[job_issue] && !job_issued[job_issue])) begin
      hyp_jobs_ok = 1'b0;
    end
  end

  always_comb begin
    engine_state_ok = 1'b1;
    refill_state_ok = 1'b1;
    for (int e = 0; e < EngineCount; e++) begin
      int unsigned run_pair;
      int unsigned start_pair;
      int unsigned held_pair;
      int unsigned park_pair;
      int unsigned holds;
      run_pair   = pair_of(e, run_buffer[e]);
      start_pair = pair_of(e, srch_tree_start[e].buffer);
      held_pair  = pair_of(e, held_buffer[e]);
      park_pair  = int'(park_build[e].buffer);
      holds      = int'(engine_hold_q[pair_of(e, 1'b0)]) + int'(engine_hold_q[pair_of(e, 1'b1)]);

      // engine and verdicts due
      if ((engine_running_q[e] != engine_started[e]) ||
          (engine_busy[e] != (srch_tree_start_valid[e] || engine_started[e])) ||
          (engine_running_q[e] && !((engine_start_q[e].buffer == run_buffer[e]) &&
                                    engine_hold_q[run_pair] && !pair_ended[run_pair])) ||
          (srch_tree_start_valid[e] &&
           !((srch_tree_start[e].buffer == run_buffer[e]) && pair_running[start_pair] &&
             !pair_ended[start_pair] && !engine_hold_q[start_pair] &&
             (srch_tree_start[e].tag == pair_hyp[start_pair].tag))) ||
          (verdict_count_q[e] != holds) ||
          ((verdict_count_q[e] > 0) &&
           !engine_hold_q[pair_of(
              e, verdict_due_q[e][0].start.buffer
          )]) || ((verdict_count_q[e] == 2) &&
                  (verdict_due_q[e][1].start.buffer == verdict_due_q[e][0].start.buffer)) ||
              (engine_running_q[e] && (verdict_count_q[e] > 0) && (verdict_count_q[e] <= 2) &&
               (verdict_due_q[e][verdict_count_q[e]-1].start.buffer != engine_start_q[e].buffer))
              ) begin
        engine_state_ok = 1'b0;
      end

      // refill held for its verdict, and its parked build
      if ((park_valid[e] && ((park_pair / PairsPerEngine) != e)) ||
          (park_valid[e] && !held_valid[e] && pair_running[park_pair]) ||
          (held_valid[e] && !(pair_busy[held_pair] && pair_running[held_pair] &&
                              pair_ended[held_pair] && park_valid[e] &&
                              (park_pair == held_pair)))) begin
        refill_state_ok = 1'b0;
      end
    end
  end

  buffer_fill_state :
  assert property (@(posedge clk) disable iff (!rst_n) fill_state_ok)
  else $error("%m: fill state of a pair differs from its fill and filled handshakes");

  buffer_build_state :
  assert property (@(posedge clk) disable iff (!rst_n) build_state_ok)
  else $error("%m: build state of a pair differs from its build and built handshakes");

  buffer_decode_state :
  assert property (@(posedge clk) disable iff (!rst_n) decode_state_ok)
  else $error("%m: running or ended pair differs from the starts and verdicts on the ports");

  buffer_engine_state :
  assert property (@(posedge clk) disable iff (!rst_n) engine_state_ok)
  else $error("%m: engine state differs from its start, end and verdict handshakes");

  buffer_refill_state :
  assert property (@(posedge clk) disable iff (!rst_n) refill_state_ok)
  else $error("%m: refilled pair or parked build out of step");

  hypotheses_of_valid_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) hyp_jobs_ok)
  else $error("%m: hypothesis held for a job that is not in the job table");

  done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   srch_host_done_valid |-> (order_count_q > 0) &&
                   (srch_host_done.ring == order_ring_q[0]))
  else $error("%m: done with no job outstanding, or out of acceptance order");

  jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q <= SrchJobSlots + 1)
  else $error("%m: more jobs taken than the job table holds");

  // the invariants that close the job count proof by induction
  jobs_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
                   order_count_q == job_count + (srch_host_done_valid ? 1 : 0))
  else $error("%m: open jobs differ from the job table count plus a pending done");

  job_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (job_count <= SrchJobSlots) &&
                   (!srch_host_job_ready || (job_count < SrchJobSlots)))
  else $error("%m: job table count over its slots, or ready with the table full");

  job_ring_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) job_ring_ok)
  else $error("%m: valid job slots are not the ring from head to tail");

  no_write_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_new |-> !job_aborted[hit_job])
  else $error("%m: hit write offered after the abort of its job");

  done_after_write_response :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_new |-> !(write_out_q && (write_job_q == order_slot_q[0])))
  else $error("%m: done before the write response of its job");

endmodule

bind gal_srch gal_srch_chk u_gal_srch_chk (
    .*,
    .job_valid     (job_valid_q),
    .job_aborted   (job_aborted_q),
    .job_tail      (job_tail_q),
    .job_head      (job_head_q),
    .job_count     (job_count_q),
    .pair_busy     (u_front.pair_busy_q),
    .code_full     (u_front.code_full_q),
    .ready_full    (u_front.ready_full_q),
    .store_job_busy(store_top_job_busy),
    .hit_job       (u_hit.job_q),
    .pair_hyp      (u_front.pair_hyp_q),
    .held_valid    (u_front.held_valid_q),
    .held_hyp      (u_front.held_hyp_q),
    .ready_hyp     (u_front.ready_hyp_q),
    .ready_rsp     (u_front.ready_rsp_q),
    .pair_filled   (u_front.pair_filled_q),
    .pair_built    (u_front.pair_built_q),
    .pair_running  (u_front.pair_running_q),
    .pair_ended    (u_front.pair_ended_q),
    .held_buffer   (u_front.held_buffer_q),
    .park_valid    (u_front.park_valid_q),
    .park_build    (u_front.park_build_q),
    .run_buffer    (u_front.run_buffer_q),
    .engine_busy   (u_front.engine_busy_q),
    .engine_started(u_front.engine_started_q),
    .code_hyp      (u_front.code_hyp_q),
    .gen_state     (u_front.gen_state_q),
    .job_issue     (job_issue_q),
    .job_issued    (job_issued_q)
);
