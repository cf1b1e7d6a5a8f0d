module gal_srch_store_formal
  import gal_pkg::*;
(
    input logic clk,

    input logic                                 assign_valid,
    input logic [ SrchJobIdxW-1:0]              assign_job,
    input logic [     HypTagW-1:0]              assign_tag,
    input logic [ EngineCount-1:0]              verdict_valid,
    input logic [ EngineCount-1:0][HypTagW-1:0] verdict_tag,
    input logic [ EngineCount-1:0]              verdict_dropped,
    input logic [ EngineCount-1:0]              verdict_aborted,
    input logic [ EngineCount-1:0]              verdict_hit,
    input logic [SrchJobSlots-1:0]              job_stop,
    input logic                                 hit_store_ready
);

  localparam int unsigned ModelSlots = 2 * VerdictSlots;
  localparam int unsigned ModelIdxW = $clog2(ModelSlots);
  localparam int unsigned CountW = $clog2(VerdictSlots + 1);

  logic                                          rst_n;
  logic                                          front_store_assign_valid;
  gal_srch_hyp_t                                 front_store_assign_hyp;
  logic                                          store_front_room;
  logic          [ EngineCount-1:0]              front_store_verdict_valid;
  logic          [ EngineCount-1:0][HypTagW-1:0] front_store_verdict_tag;
  logic          [ EngineCount-1:0]              front_store_verdict_dropped;
  gal_verdict_t  [ EngineCount-1:0]              front_store_verdict;
  logic                                          store_hit_valid;
  gal_srch_hyp_t                                 store_hit_hyp;
  gal_verdict_t                                  store_hit_verdict;
  logic          [SrchJobSlots-1:0]              store_top_job_busy;

  // The payload, metric and RNTI index of a verdict and every hypothesis field but the job and
  // tag are tied to zero here. No control path reads them, and their flops become constants.
  always_comb begin
    front_store_assign_valid    = assign_valid;
    front_store_assign_hyp      = '0;
    front_store_assign_hyp.job  = assign_job;
    front_store_assign_hyp.tag  = assign_tag;
    front_store_verdict_valid   = verdict_valid;
    front_store_verdict_tag     = verdict_tag;
    front_store_verdict_dropped = verdict_dropped;
    front_store_verdict         = '0;
    for (int e = 0; e < EngineCount; e++) begin
      front_store_verdict[e].aborted = verdict_aborted[e];
      front_store_verdict[e].hit     = verdict_hit[e];
    end
  end

  gal_srch_store u_dut (.*);

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  assign rst_n = !init_q;

  // reference queue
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
  logic                    out_stopped;
  logic                    head_discard;
  logic [     HypTagW-1:0] commit_tag;
  logic [     HypTagW-1:0] discard_tag_due;
  logic [   ModelIdxW-1:0] oldest;
  logic [   ModelIdxW-1:0] discard_slot;
  logic [   ModelIdxW-1:0] hit_slot;
  logic                    oldest_done;
  logic                    stall;
  logic [SrchJobSlots-1:0] busy_due;
  logic [ EngineCount-1:0] verdict_open;
  logic                    verdict_tags_differ;

  assign out_stopped = u_dut.out_stopped;
  assign head_discard = u_dut.head_discard;
  assign commit_tag = u_dut.commit_tag_q;

  assign out_take = store_hit_valid && hit_store_ready;
  assign out_leave = out_take || out_stopped;

  always_comb begin
    model_open = '0;
    for (int n = 0; n < ModelSlots; n++) begin
      if (HypTagW'(n) < count_q) begin
        model_open[ModelIdxW'(next_leave_q+HypTagW'(n))] = 1'b1;
      end
    end
  end

  assign entries_used = count_q - HypTagW'(u_dut.out_valid_q);
  assign discard_tag_due = next_leave_q + HypTagW'(out_leave);
  assign oldest = ModelIdxW'(next_leave_q);
  assign discard_slot = ModelIdxW'(commit_tag);
  assign hit_slot = ModelIdxW'(store_hit_hyp.tag);
  assign oldest_done = (count_q != '0) && model_done_q[oldest];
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
      verdict_open[e] = ((verdict_tag[e] - next_leave_q) < count_q) &&
          !model_done_q[ModelIdxW'(verdict_tag[e])];
    end
    verdict_tags_differ = 1'b1;
    for (int e = 0; e < EngineCount; e++) begin
      for (int f = e + 1; f < EngineCount; f++) begin
        if (verdict_valid[e] && verdict_valid[f] && (verdict_tag[e] == verdict_tag[f])) begin
          verdict_tags_differ = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    stop_prev_q <= job_stop;
    if (init_q) begin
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
      count_q <= count_q + HypTagW'(assign_valid) - HypTagW'(out_leave) - HypTagW'(head_discard);
      for (int n = 0; n < ModelSlots; n++) begin
        if (model_open[n] && job_stop[model_job_q[n]]) begin
          model_stop_q[n] <= 1'b1;
        end
      end
      for (int e = 0; e < EngineCount; e++) begin
        if (verdict_valid[e]) begin
          model_done_q[ModelIdxW'(verdict_tag[e])] <= 1'b1;
          model_skip_q[ModelIdxW'(verdict_tag[e])] <= verdict_dropped[e] || verdict_aborted[e];
        end
      end
      if (assign_valid) begin
        next_assign_q <= assign_tag + HypTagW'(1);
        model_job_q[ModelIdxW'(assign_tag)] <= assign_job;
        model_done_q[ModelIdxW'(assign_tag)] <= 1'b0;
        model_skip_q[ModelIdxW'(assign_tag)] <= 1'b0;
        model_stop_q[ModelIdxW'(assign_tag)] <= job_stop[assign_job];
      end
    end
  end

  // the front's side: numbers in order with room, verdicts only for open numbers, and a stop
  // held while the job has a number in the store
  always_comb begin
    if (!init_q) begin
      if (assign_valid) begin
        assume (assign_tag == next_assign_q);
        assume (store_front_room);
      end
      assume ((verdict_valid & ~verdict_open) == '0);
      assume (verdict_tags_differ);
      for (int j = 0; j < SrchJobSlots; j++) begin
        assume (!(stop_prev_q[j] && store_top_job_busy[j]) || job_stop[j]);
      end
    end
  end

  logic [VerdictIdxW-1:0] head;
  logic [    HypTagW-1:0] entry_tag;
  logic [VerdictIdxW-1:0] entry_age;

  assign head = VerdictIdxW'(u_dut.commit_tag_q);

  always_comb begin
    entry_tag = '0;
    entry_age = '0;
    if (!init_q) begin
`ifdef GAL_SRCH_STORE_ORDER
      // room and overflow
      assert (entries_used <= HypTagW'(VerdictSlots));
      assert (store_front_room == (entries_used < HypTagW'(VerdictSlots)));

      // leaving numbers: the output register first, then the head, each number once in order
      if (u_dut.out_valid_q) begin
        assert (count_q != '0 && store_hit_hyp.tag == next_leave_q);
        assert (model_done_q[oldest] && !model_skip_q[oldest] && !model_stop_q[oldest]);
        assert (store_hit_hyp.job == model_job_q[oldest]);
      end
      if (out_leave) assert (u_dut.out_valid_q);
      if (head_discard) begin
        assert (commit_tag == discard_tag_due && count_q > HypTagW'(out_leave));
        assert (model_done_q[discard_slot]);
        assert (model_skip_q[discard_slot] || model_stop_q[discard_slot] ||
                job_stop[model_job_q[discard_slot]]);
      end
      if (out_take) assert (!job_stop[store_hit_hyp.job] && !model_stop_q[hit_slot]);
      assert (!(stall && stall_q));

      // jobs
      assert (store_top_job_busy == busy_due);

      // for the induction step, the entries hold the numbers from the commit pointer on
      assert (count_q <= HypTagW'(VerdictSlots + 1));
      assert (next_assign_q == next_leave_q + count_q);
      assert (u_dut.commit_tag_q == next_leave_q + HypTagW'(u_dut.out_valid_q));
      assert (HypTagW'(u_dut.count_q) == entries_used);
      assert (u_dut.room_q == (u_dut.count_q < CountW'(VerdictSlots)));
      for (int i = 0; i < VerdictSlots; i++) begin
        entry_age = VerdictIdxW'(i) - head;
        entry_tag = u_dut.commit_tag_q + HypTagW'(entry_age);
        assert (u_dut.entry_assigned_q[i] == (CountW'(entry_age) < u_dut.count_q));
        if (u_dut.entry_assigned_q[i]) begin
          assert (u_dut.entry_hyp_q[i].tag == entry_tag);
          assert (u_dut.entry_hyp_q[i].job == model_job_q[ModelIdxW'(entry_tag)]);
          assert (u_dut.entry_done_q[i] == model_done_q[ModelIdxW'(entry_tag)]);
          assert (u_dut.entry_skip_q[i] == model_skip_q[ModelIdxW'(entry_tag)]);
          if (model_stop_q[ModelIdxW'(entry_tag)]) begin
            assert (stop_prev_q[model_job_q[ModelIdxW'(entry_tag)]]);
          end
        end else begin
          assert (!u_dut.entry_done_q[i]);
        end
      end
`endif
    end
  end

  // reachability: a full store with a verdict held in the output register, a stop that
  // discards the number about to be presented, and a commit with every entry in use behind it
`ifdef GAL_SRCH_STORE_COVER_FULL
  always_comb begin
    if (!init_q) begin
      cover (!store_front_room && u_dut.out_valid_q && !hit_store_ready);
      cover (u_dut.head_discard && !u_dut.entry_skip_q[head] && !stop_prev_q[u_dut.entry_hyp_q[head].job]);
      cover (out_take && store_hit_hyp.tag == 8'd9 && u_dut.count_q == CountW'(VerdictSlots));
    end
  end
`endif

  // committed verdict withdrawn by a stop
  logic                   offer_q;
  logic [    HypTagW-1:0] offer_tag_q;
  logic [SrchJobIdxW-1:0] offer_job_q;
  logic                   withdraw_q;
  logic [    HypTagW-1:0] withdraw_tag_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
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

  // younger verdict waiting behind an older number
  logic [ModelSlots-1:0] model_waiting;
  logic [ModelSlots-1:0] model_waited_q;
  logic                  older_pending;

  always_comb begin
    model_waiting = '0;
    older_pending = 1'b0;
    for (int n = 0; n < ModelSlots; n++) begin
      if (HypTagW'(n) < count_q) begin
        if (model_done_q[ModelIdxW'(next_leave_q+HypTagW'(n))] && older_pending) begin
          model_waiting[ModelIdxW'(next_leave_q+HypTagW'(n))] = 1'b1;
        end
        if (!model_done_q[ModelIdxW'(next_leave_q+HypTagW'(n))]) older_pending = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      model_waited_q <= '0;
    end else begin
      model_waited_q <= model_waited_q | model_waiting;
      if (assign_valid) model_waited_q[ModelIdxW'(assign_tag)] <= 1'b0;
    end
  end

`ifdef GAL_SRCH_STORE_COVER_WITHDRAW
  always_comb begin
    if (!init_q) begin
      cover (withdraw_q && !(u_dut.out_valid_q && store_hit_hyp.tag == withdraw_tag_q) &&
             next_leave_q != withdraw_tag_q);
    end
  end
`endif

`ifdef GAL_SRCH_STORE_COVER_WAIT
  always_comb begin
    if (!init_q) begin
      cover (out_take && model_waited_q[hit_slot]);
    end
  end
`endif

  // clean verdicts of both engines in one cycle
  if (EngineCount > 1) begin : g_both
    logic               both_seen_q;
    logic [HypTagW-1:0] both_tag_q   [2];
    logic [        1:0] both_taken_q;
    logic               both_now;

    assign both_now = (verdict_valid[1:0] == 2'b11) &&
        ((verdict_dropped[1:0] | verdict_aborted[1:0]) == 2'b00);

    always_ff @(posedge clk) begin
      if (init_q) begin
        both_seen_q  <= 1'b0;
        both_taken_q <= '0;
      end else begin
        if (both_now && !both_seen_q) begin
          both_seen_q   <= 1'b1;
          both_tag_q[0] <= verdict_tag[0];
          both_tag_q[1] <= verdict_tag[1];
        end
        for (int e = 0; e < 2; e++) begin
          if (both_seen_q && out_take && store_hit_hyp.tag == both_tag_q[e])
            both_taken_q[e] <= 1'b1;
        end
      end
    end

`ifdef GAL_SRCH_STORE_COVER_BOTH
    always_comb begin
      if (!init_q) begin
        cover (both_taken_q == 2'b11);
      end
    end
`endif
  end

endmodule
