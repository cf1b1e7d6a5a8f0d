module gal_tb_store_probe
  import gal_pkg::*;
  import gal_tb_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            front_store_assign_valid,
    input gal_srch_hyp_t                   front_store_assign_hyp,
    input logic                            store_front_room,
    input logic          [VerdictSlots-1:0] entry_assigned,
    input logic          [VerdictSlots-1:0] entry_done,
    input logic          [     HypTagW-1:0] commit_tag,
    input gal_srch_hyp_t                   entry_hyp        [VerdictSlots]
);

  int entries_used;
  int verdicts_in;
  logic full;
  logic span_open;

  always_comb begin
    entries_used = 0;
    verdicts_in = 0;
    for (int i = 0; i < VerdictSlots; i++) begin
      entries_used += int'(entry_assigned[i]);
      verdicts_in += int'(entry_assigned[i] && entry_done[i]);
    end
    full = entries_used == int'(VerdictSlots);
  end

  initial store_probes++;

  // one record per run of full cycles, closed by the first assignment after it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_open <= 1'b0;
    end else begin
      if (full && store_front_room) store_probe_faults++;
      if (full && !span_open) begin
        store_full_t span;
        span.first_cycle = cycle;
        span.last_cycle = cycle;
        span.oldest_tag = int'(commit_tag);
        span.job = int'(entry_hyp[commit_tag[VerdictIdxW-1:0]].job);
        span.verdicts_in = verdicts_in;
        span.next_tag = -1;
        span.next_cycle = 0;
        store_full_spans.push_back(span);
        span_open <= 1'b1;
      end else if (full) begin
        store_full_spans[$].last_cycle = cycle;
        if (verdicts_in > store_full_spans[$].verdicts_in) begin
          store_full_spans[$].verdicts_in = verdicts_in;
        end
      end
      if (front_store_assign_valid && store_full_spans.size() != 0 &&
          store_full_spans[$].next_tag < 0) begin
        store_full_spans[$].next_tag = int'(front_store_assign_hyp.tag);
        store_full_spans[$].next_cycle = cycle;
      end
      if (!full) span_open <= 1'b0;
    end
  end

endmodule

// a build whose gal_srch is a netlist has no gal_srch_store, and runs without this probe
bind gal_srch_store gal_tb_store_probe u_store_probe (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .front_store_assign_valid(front_store_assign_valid),
    .front_store_assign_hyp  (front_store_assign_hyp),
    .store_front_room        (store_front_room),
    .entry_assigned          (entry_assigned_q),
    .entry_done              (entry_done_q),
    .commit_tag              (commit_tag_q),
    .entry_hyp               (entry_hyp_q)
);
