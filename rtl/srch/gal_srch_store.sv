module gal_srch_store
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          front_store_assign_valid,
    input  gal_srch_hyp_t front_store_assign_hyp,
    output logic          store_front_room,

    input logic [EngineCount-1:0] front_store_verdict_valid,
    input logic [EngineCount-1:0] front_store_verdict_dropped,
    // the low tag bits pick the entry, which keeps the whole tag from its assignment, and the
    // buffer and tag fields of a verdict are not kept
    // verilator lint_off UNUSEDSIGNAL
    input logic [EngineCount-1:0][HypTagW-1:0] front_store_verdict_tag,
    input gal_verdict_t [EngineCount-1:0] front_store_verdict,
    // verilator lint_on UNUSEDSIGNAL

    input logic [SrchJobSlots-1:0] job_stop,

    output logic          store_hit_valid,
    input  logic          hit_store_ready,
    output gal_srch_hyp_t store_hit_hyp,
    output gal_verdict_t  store_hit_verdict,

    output logic [SrchJobSlots-1:0] store_top_job_busy
);

  localparam int unsigned CountW = $clog2(VerdictSlots + 1);

  typedef struct packed {
    logic                hit;
    logic [RntiIdxW-1:0] rnti_index;
    logic [AbsPmW-1:0]   abs_metric;
    logic [PayloadW-1:0] payload;
  } store_result_t;

  logic          [VerdictSlots-1:0] entry_assigned_q;
  logic          [VerdictSlots-1:0] entry_done_q;
  logic          [VerdictSlots-1:0] entry_skip_q;
  gal_srch_hyp_t                    entry_hyp_q        [VerdictSlots];
  store_result_t                    entry_result_q     [VerdictSlots];
  logic          [     HypTagW-1:0] commit_tag_q;
  logic          [      CountW-1:0] count_q;
  logic                             room_q;
  logic                             out_valid_q;
  gal_srch_hyp_t                    out_hyp_q;
  store_result_t                    out_result_q;

  logic          [VerdictSlots-1:0] entry_assign_en;
  logic          [VerdictSlots-1:0] entry_verdict_en;
  logic          [VerdictSlots-1:0] entry_verdict_skip;
  store_result_t                    entry_verdict      [VerdictSlots];
  logic          [VerdictSlots-1:0] entry_leave;
  logic          [ VerdictIdxW-1:0] head;
  logic          [ EngineCount-1:0] head_verdict;
  logic                             head_bypass;
  store_result_t                    bypass_result;
  logic                             head_ready;
  logic                             head_stopped;
  logic                             head_leave;
  logic                             head_discard;
  logic                             head_present;
  logic                             out_stopped;
  logic                             out_take;
  logic                             out_free;
  logic          [      CountW-1:0] count_next;

  // entry write enables
  always_comb begin
    entry_verdict_en   = '0;
    entry_verdict_skip = '0;
    for (int i = 0; i < VerdictSlots; i++) begin
      entry_assign_en[i] = front_store_assign_valid &&
          (front_store_assign_hyp.tag[VerdictIdxW-1:0] == VerdictIdxW'(i));
      entry_verdict[i] = '0;
      for (int e = 0; e < EngineCount; e++) begin
        if (front_store_verdict_valid[e] &&
            (front_store_verdict_tag[e][VerdictIdxW-1:0] == VerdictIdxW'(i))) begin
          entry_verdict_en[i] = 1'b1;
          entry_verdict_skip[i] = front_store_verdict_dropped[e] || front_store_verdict[e].aborted;
          entry_verdict[i] = '{
              hit: front_store_verdict[e].hit,
              rnti_index: front_store_verdict[e].rnti_index,
              abs_metric: front_store_verdict[e].abs_metric,
              payload: front_store_verdict[e].payload
          };
        end
      end
    end
  end

  // oldest number
  assign head = commit_tag_q[VerdictIdxW-1:0];
  assign head_stopped = job_stop[entry_hyp_q[head].job];

  // a clean verdict for the oldest number goes straight to the output register when that is
  // free, so an in-order verdict reaches the hit logic one cycle after it is taken. a dropped
  // number, an aborted verdict and a verdict of a stopped job still pass through the entry.
  always_comb begin
    bypass_result = '0;
    for (int e = 0; e < EngineCount; e++) begin
      head_verdict[e] = front_store_verdict_valid[e] && !front_store_verdict_dropped[e] &&
          !front_store_verdict[e].aborted &&
          (front_store_verdict_tag[e][VerdictIdxW-1:0] == head);
      if (head_verdict[e]) begin
        bypass_result = '{
            hit: front_store_verdict[e].hit,
            rnti_index: front_store_verdict[e].rnti_index,
            abs_metric: front_store_verdict[e].abs_metric,
            payload: front_store_verdict[e].payload
        };
      end
    end
  end

  assign head_bypass = (|head_verdict) && entry_assigned_q[head] && !head_stopped;
  assign head_ready = entry_assigned_q[head] && entry_done_q[head];

  // a stop withdraws a verdict waiting in the output register, so store_hit_valid can fall
  // without a transfer. job_stop reaches the valid combinationally because nothing of a stopped
  // job may be taken from its stop cycle on.
  assign out_stopped = out_valid_q && job_stop[out_hyp_q.job];
  assign store_hit_valid = out_valid_q && !job_stop[out_hyp_q.job];
  assign out_take = store_hit_valid && hit_store_ready;
  assign out_free = !out_valid_q || out_take || out_stopped;

  // the head waits behind the output register, so numbers leave in order
  assign head_leave = (head_ready || head_bypass) && out_free;
  assign head_discard = head_leave && head_ready && (entry_skip_q[head] || head_stopped);
  assign head_present = head_leave && !head_discard;

  always_comb begin
    for (int i = 0; i < VerdictSlots; i++) begin
      entry_leave[i] = head_leave && (head == VerdictIdxW'(i));
    end
  end

  // room, counting the assignment of this cycle
  assign count_next = count_q + CountW'(front_store_assign_valid) - CountW'(head_leave);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_tag_q <= '0;
      count_q      <= '0;
      room_q       <= 1'b1;
    end else begin
      count_q <= count_next;
      room_q  <= count_next < CountW'(VerdictSlots);
      if (head_leave) begin
        commit_tag_q <= commit_tag_q + HypTagW'(1);
      end
    end
  end

  assign store_front_room = room_q;

  // entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_assigned_q <= '0;
      entry_done_q     <= '0;
      entry_skip_q     <= '0;
    end else begin
      for (int i = 0; i < VerdictSlots; i++) begin
        if (entry_assign_en[i]) begin
          entry_assigned_q[i] <= 1'b1;
          entry_done_q[i]     <= 1'b0;
          entry_skip_q[i]     <= 1'b0;
        end else if (entry_leave[i]) begin
          entry_assigned_q[i] <= 1'b0;
          entry_done_q[i]     <= 1'b0;
        end else if (entry_verdict_en[i]) begin
          entry_done_q[i] <= 1'b1;
          entry_skip_q[i] <= entry_verdict_skip[i];
        end
      end
    end
  end

  // entry contents
  for (genvar i = 0; i < VerdictSlots; i++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_hyp_q[i] <= '0;
      end else if (entry_assign_en[i]) begin
        entry_hyp_q[i] <= front_store_assign_hyp;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_result_q[i] <= '0;
      end else if (entry_verdict_en[i]) begin
        entry_result_q[i] <= entry_verdict[i];
      end
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (head_present) begin
      out_valid_q <= 1'b1;
    end else if (out_take || out_stopped) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_hyp_q    <= '0;
      out_result_q <= '0;
    end else if (head_present) begin
      out_hyp_q    <= entry_hyp_q[head];
      out_result_q <= head_ready ? entry_result_q[head] : bypass_result;
    end
  end

  assign store_hit_hyp = out_hyp_q;

  always_comb begin
    store_hit_verdict            = '0;
    store_hit_verdict.tag        = out_hyp_q.tag;
    store_hit_verdict.hit        = out_result_q.hit;
    store_hit_verdict.rnti_index = out_result_q.rnti_index;
    store_hit_verdict.abs_metric = out_result_q.abs_metric;
    store_hit_verdict.payload    = out_result_q.payload;
  end

  // jobs with a number still in the store
  always_comb begin
    for (int j = 0; j < SrchJobSlots; j++) begin
      store_top_job_busy[j] = out_valid_q && (out_hyp_q.job == SrchJobIdxW'(j));
      for (int i = 0; i < VerdictSlots; i++) begin
        if (entry_assigned_q[i] && (entry_hyp_q[i].job == SrchJobIdxW'(j))) begin
          store_top_job_busy[j] = 1'b1;
        end
      end
    end
  end

endmodule
