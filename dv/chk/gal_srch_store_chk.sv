module gal_srch_store_chk
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          front_store_assign_valid,
    input gal_srch_hyp_t front_store_assign_hyp,
    input logic          store_front_room,

    input logic         [EngineCount-1:0]              front_store_verdict_valid,
    input logic         [EngineCount-1:0][HypTagW-1:0] front_store_verdict_tag,
    input logic         [EngineCount-1:0]              front_store_verdict_dropped,
    input gal_verdict_t [EngineCount-1:0]              front_store_verdict,

    input logic [SrchJobSlots-1:0] job_stop,

    input logic          store_hit_valid,
    input logic          hit_store_ready,
    input gal_srch_hyp_t store_hit_hyp,

    input logic [SrchJobSlots-1:0] store_top_job_busy,

    input logic                                       out_valid,
    input logic                                       out_stopped,
    input logic                                       head_discard,
    input logic          [               HypTagW-1:0] commit_tag,
    input logic          [$clog2(VerdictSlots+1)-1:0] entry_count,
    input logic                                       room,
    input logic          [          VerdictSlots-1:0] entry_assigned,
    input logic          [          VerdictSlots-1:0] entry_done,
    input logic          [          VerdictSlots-1:0] entry_skip,
    input gal_srch_hyp_t                              entry_hyp     [VerdictSlots]
);

  // numbers held by the model: eight entries and the output register
  localparam int unsigned ModelSlots = 2 * VerdictSlots;
  localparam int unsigned ModelIdxW = $clog2(ModelSlots);

  logic [     HypTagW-1:0] next_assign_q;
  logic [     HypTagW-1:0] next_leave_q;
  logic [     HypTagW-1:0] count_q;
  logic [ SrchJobIdxW-1:0] model_job_q         [ModelSlots];
  logic [  ModelSlots-1:0] model_done_q;
  logic [  ModelSlots-1:0] model_skip_q;
  logic [  ModelSlots-1:0] model_stop_q;
  logic                    stall_q;
  logic [SrchJobSlots-1:0] stop_prev_q;

  logic [  ModelSlots-1:0] model_open;
  logic [     HypTagW-1:0] entries_used;
  logic                    out_take;
  logic                    out_leave;
  logic [     HypTagW-1:0] discard_tag_due;
  logic [   ModelIdxW-1:0] oldest;
  logic [   ModelIdxW-1:0] discard_slot;
  logic [   ModelIdxW-1:0] hit_slot;
  logic                    oldest_done;
  logic                    stall;
  logic [SrchJobSlots-1:0] busy_due;
  logic [ EngineCount-1:0] verdict_open;
  logic                    verdict_tags_differ;

  function automatic logic [ModelIdxW-1:0] slot(input logic [HypTagW-1:0] tag);
    return tag[ModelIdxW-1:0];
  endfunction

  assign out_take  = store_hit_valid && hit_store_ready;
  assign out_leave = out_take || out_stopped;

  // numbers assigned and not yet left, oldest first
  always_comb begin
    model_open = '0;
    for (int n = 0; n < ModelSlots; n++) begin
      if (HypTagW'(n) < count_q) begin
        model_open[slot(next_leave_q+HypTagW'(n))] = 1'b1;
      end
    end
  end

  assign entries_used = count_q - HypTagW'(out_valid);
  assign discard_tag_due = next_leave_q + HypTagW'(out_leave);
  assign oldest = slot(next_leave_q);
  assign discard_slot = slot(commit_tag);
  assign hit_slot = slot(store_hit_hyp.tag);
  assign oldest_done = (count_q != '0) && model_done_q[oldest];

  // a done oldest number leaves by the cycle after, unless the hit logic holds it back
  assign stall = oldest_done && !out_leave && !head_discard && !(store_hit_valid && !hit_store_ready);

  always_comb begin
    busy_due = '0;
    for (int n = 0; n < ModelSlots; n++) begin
      if (model_open[n]) begin
        busy_due[model_job_q[n]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < EngineCount; e++) begin
      verdict_open[e] = ((front_store_verdict_tag[e] - next_leave_q) < count_q) &&
          !model_done_q[slot(front_store_verdict_tag[e])];
    end
    verdict_tags_differ = 1'b1;
    for (int e = 0; e < EngineCount; e++) begin
      for (int f = e + 1; f < EngineCount; f++) begin
        if (front_store_verdict_valid[e] && front_store_verdict_valid[f] &&
            (front_store_verdict_tag[e] == front_store_verdict_tag[f])) begin
          verdict_tags_differ = 1'b0;
        end
      end
    end
  end

  // reference queue
  always_ff @(posedge clk) begin
    stop_prev_q <= job_stop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_assign_q <= '0;
      next_leave_q  <= '0;
      count_q       <= '0;
      model_done_q  <= '0;
      model_skip_q  <= '0;
      model_stop_q  <= '0;
      stall_q       <= 1'b0;
    end else begin
      stall_q <= stall;
      next_leave_q <= next_leave_q + HypTagW'(out_leave) + HypTagW'(head_discard);
      count_q <= count_q + HypTagW'(front_store_assign_valid) - HypTagW'(out_leave) -
          HypTagW'(head_discard);

      for (int n = 0; n < ModelSlots; n++) begin
        if (model_open[n] && job_stop[model_job_q[n]]) begin
          model_stop_q[n] <= 1'b1;
        end
      end
      for (int e = 0; e < EngineCount; e++) begin
        if (front_store_verdict_valid[e]) begin
          model_done_q[slot(front_store_verdict_tag[e])] <= 1'b1;
          model_skip_q[slot(
              front_store_verdict_tag[e]
          )] <= front_store_verdict_dropped[e] || front_store_verdict[e].aborted;
        end
      end
      if (front_store_assign_valid) begin
        next_assign_q <= front_store_assign_hyp.tag + HypTagW'(1);
        model_job_q[slot(front_store_assign_hyp.tag)] <= front_store_assign_hyp.job;
        model_done_q[slot(front_store_assign_hyp.tag)] <= 1'b0;
        model_skip_q[slot(front_store_assign_hyp.tag)] <= 1'b0;
        model_stop_q[slot(front_store_assign_hyp.tag)] <= job_stop[front_store_assign_hyp.job];
      end
    end
  end

  // the entries hold the numbers from the commit pointer on, as the proof needs for its
  // induction step
  logic                   entries_ok;
  logic [VerdictIdxW-1:0] entry_age;
  logic [    HypTagW-1:0] entry_tag;

  always_comb begin
    entries_ok = (count_q <= HypTagW'(VerdictSlots + 1)) &&
        (next_assign_q == next_leave_q + count_q) &&
        (commit_tag == next_leave_q + HypTagW'(out_valid)) &&
        (HypTagW'(entry_count) == entries_used) &&
        (room == (HypTagW'(entry_count) < HypTagW'(VerdictSlots)));
    entry_age = '0;
    entry_tag = '0;
    for (int i = 0; i < VerdictSlots; i++) begin
      entry_age = VerdictIdxW'(i) - VerdictIdxW'(commit_tag);
      entry_tag = commit_tag + HypTagW'(entry_age);
      if (entry_assigned[i] != (HypTagW'(entry_age) < HypTagW'(entry_count))) begin
        entries_ok = 1'b0;
      end
      if (entry_assigned[i]) begin
        if ((entry_hyp[i].tag != entry_tag) || (entry_hyp[i].job != model_job_q[slot(
                entry_tag
            )]) || (entry_done[i] != model_done_q[slot(
                entry_tag
            )]) || (entry_skip[i] != model_skip_q[slot(
                entry_tag
            )]) || (model_stop_q[slot(
                entry_tag
            )] && !stop_prev_q[model_job_q[slot(
                entry_tag
            )]])) begin
          entries_ok = 1'b0;
        end
      end else if (entry_done[i]) begin
        entries_ok = 1'b0;
      end
    end
  end

  entries_hold_open_numbers :
  assert property (@(posedge clk) disable iff (!rst_n) entries_ok)
  else $error("%m: the entries do not hold the open numbers from number %0d", commit_tag);

  // the front's side
  stop_held_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((stop_prev_q & store_top_job_busy & ~job_stop) == '0))
  else $error("%m: stop %b released while the store holds a number of the job", job_stop);

  // assignments
  assign_next_number :
  assert property (@(posedge clk) disable iff (!rst_n)
                   front_store_assign_valid |-> (front_store_assign_hyp.tag == next_assign_q))
  else
    $error(
        "%m: assigned tag %0d is not the next number %0d", front_store_assign_hyp.tag, next_assign_q
    );

  assign_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   front_store_assign_valid |-> store_front_room)
  else $error("%m: assignment without room");

  room_matches_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (entries_used <= HypTagW'(VerdictSlots)) &&
                   (store_front_room == (entries_used < HypTagW'(VerdictSlots))))
  else $error("%m: %0d entries in use with room %0b", entries_used, store_front_room);

  // verdicts
  verdict_to_open_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((front_store_verdict_valid & ~verdict_open) == '0) && verdict_tags_differ)
  else $error("%m: verdict for a number that is not assigned or already done");

  // leaving numbers, at most the output register and then the head in one cycle
  out_register_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid |-> (count_q != '0) && (store_hit_hyp.tag == next_leave_q) &&
                   model_done_q[oldest] && !model_skip_q[oldest] && !model_stop_q[oldest] &&
                   (store_hit_hyp.job == model_job_q[oldest]))
  else $error("%m: output register does not hold the oldest number with its verdict");

  leave_from_out_register :
  assert property (@(posedge clk) disable iff (!rst_n) (out_take || out_stopped) |-> out_valid)
  else $error("%m: a number left an empty output register");

  discard_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_discard |-> (commit_tag == discard_tag_due) &&
                   (count_q > HypTagW'(out_leave)) && model_done_q[discard_slot] &&
                   (model_skip_q[discard_slot] || model_stop_q[discard_slot] ||
                    job_stop[model_job_q[discard_slot]]))
  else
    $error(
        "%m: number %0d discarded out of order, before its verdict or without a cause", commit_tag
    );

  no_commit_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_take |-> !job_stop[store_hit_hyp.job] && !model_stop_q[hit_slot])
  else
    $error(
        "%m: number %0d of job %0d committed after its stop", store_hit_hyp.tag, store_hit_hyp.job
    );

  oldest_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) !(stall && stall_q))
  else $error("%m: number %0d has its verdict and does not leave", next_leave_q);

  // jobs
  job_busy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) store_top_job_busy == busy_due)
  else $error("%m: job busy %b, numbers in the store give %b", store_top_job_busy, busy_due);

  // path covers, counted for the testbench. Verilator runs a cover's action only in a build
  // with user coverage (COV=1, the default), so a build without it counts nothing.
  int unsigned                   cover_withdraw_hits = 0;
  int unsigned                   cover_wait_hits = 0;
  int unsigned                   cover_both_hits = 0;

  // committed verdict withdrawn by a stop
  logic                          offer_q;
  logic        [    HypTagW-1:0] offer_tag_q;
  logic        [SrchJobIdxW-1:0] offer_job_q;
  logic                          withdraw_q;
  logic        [    HypTagW-1:0] withdraw_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q    <= 1'b0;
      withdraw_q <= 1'b0;
    end else begin
      offer_q        <= store_hit_valid && !hit_store_ready && !job_stop[store_hit_hyp.job];
      offer_tag_q    <= store_hit_hyp.tag;
      offer_job_q    <= store_hit_hyp.job;
      withdraw_q     <= offer_q && job_stop[offer_job_q] && !out_take;
      withdraw_tag_q <= offer_tag_q;
    end
  end

  committed_verdict_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n)
                  withdraw_q && !(out_valid && (store_hit_hyp.tag == withdraw_tag_q)) &&
                  (next_leave_q != withdraw_tag_q))
    cover_withdraw_hits++;

  // younger verdict waiting behind an older number
  logic [ModelSlots-1:0] model_waiting;
  logic [ModelSlots-1:0] model_waited_q;
  logic                  older_pending;

  always_comb begin
    model_waiting = '0;
    older_pending = 1'b0;
    for (int n = 0; n < ModelSlots; n++) begin
      if (HypTagW'(n) < count_q) begin
        if (model_done_q[slot(next_leave_q+HypTagW'(n))] && older_pending) begin
          model_waiting[slot(next_leave_q+HypTagW'(n))] = 1'b1;
        end
        if (!model_done_q[slot(next_leave_q+HypTagW'(n))]) begin
          older_pending = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_waited_q <= '0;
    end else begin
      model_waited_q <= model_waited_q | model_waiting;
      if (front_store_assign_valid) begin
        model_waited_q[slot(front_store_assign_hyp.tag)] <= 1'b0;
      end
    end
  end

  younger_verdict_waits_then_commits :
  cover property (@(posedge clk) disable iff (!rst_n) out_take && model_waited_q[hit_slot])
    cover_wait_hits++;

  // clean verdicts of both engines in one cycle
  if (EngineCount > 1) begin : g_both
    logic               both_seen_q;
    logic [HypTagW-1:0] both_tag_q   [2];
    logic [        1:0] both_taken_q;
    logic               both_now;

    assign both_now = (front_store_verdict_valid[1:0] == 2'b11) &&
        !front_store_verdict_dropped[0] && !front_store_verdict_dropped[1] &&
        !front_store_verdict[0].aborted && !front_store_verdict[1].aborted;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        both_seen_q  <= 1'b0;
        both_taken_q <= '0;
      end else begin
        if (both_now) begin
          both_seen_q   <= 1'b1;
          both_taken_q  <= '0;
          both_tag_q[0] <= front_store_verdict_tag[0];
          both_tag_q[1] <= front_store_verdict_tag[1];
        end else begin
          for (int e = 0; e < 2; e++) begin
            if (both_seen_q && out_take && (store_hit_hyp.tag == both_tag_q[e])) begin
              both_taken_q[e] <= 1'b1;
            end
          end
        end
      end
    end

    both_engines_in_one_cycle :
    cover property (@(posedge clk) disable iff (!rst_n)
                    both_seen_q && (both_taken_q != 2'b11) && out_take &&
                    (((store_hit_hyp.tag == both_tag_q[0]) && both_taken_q[1]) ||
                     ((store_hit_hyp.tag == both_tag_q[1]) && both_taken_q[0])))
      cover_both_hits++;
  end

endmodule

bind gal_srch_store gal_srch_store_chk u_gal_srch_store_chk (
    .*,
    .out_valid     (out_valid_q),
    .out_stopped   (out_stopped),
    .head_discard  (head_discard),
    .commit_tag    (commit_tag_q),
    .entry_count   (count_q),
    .room          (room_q),
    .entry_assigned(entry_assigned_q),
    .entry_done    (entry_done_q),
    .entry_skip    (entry_skip_q),
    .entry_hyp     (entry_hyp_q)
);
