module gal_crc_abandon
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot metrics and reliabilities, formed into both sides after every survivor map
    input  logic                          calc_clear,
    input  logic                          slots_changed,
    input  logic [ ListMax-1:0][ PmW-1:0] slot_metric,
    input  logic [ ListMax-1:0][RelW-1:0] slot_rel,
    input  logic [  AbsPmW-1:0]           acc,
    input  logic [AbandonW-1:0]           threshold,
    input  logic [   LogNW-1:0]           n_log2,
    input  logic [DecidedW-1:0]           decided,
    output logic                          form_busy,

    // test of the best unflagged slot after a node's crc update
    input logic               test_start,
    input logic [ListMax-1:0] winner,
    input logic               all_flagged,

    output logic result_valid,
    output logic result_stop,
    output logic result_rule
);

  localparam int unsigned MetricW = AbsPmW + 1;
  localparam int unsigned ScaleW = AbandonFracBits + 1;
  localparam int unsigned ShiftW = $clog2(AbandonFracBits + 1);
  localparam int unsigned ScaleLoW = 9;
  localparam int unsigned ScaleHiW = ScaleW - ScaleLoW;
  localparam int unsigned ThetaLoW = AbandonW / 2;
  localparam int unsigned ThetaHiW = AbandonW - ThetaLoW;
  localparam int unsigned LeftW = MetricW + ScaleW;
  localparam int unsigned RightW = AbandonW + RelW;

  // b * d * 2^16 > theta * r * 2^n is tested as b * (d << (16 - n)) > theta * r, with b the
  // slot metric plus the accumulator. the metric, the reliability and the accumulator are
  // settled by a node's survivor map, two or more cycles before its crc update, so both
  // sides are formed for every slot behind the map and the test only selects the winner's.
  // each product is split in two halves so that no stage holds a full multiply and its sum

  logic [1:0] form_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form_q <= '0;
    end else begin
      form_q <= calc_clear ? '0 : {form_q[0], slots_changed};
    end
  end

  // a node's test needs the sides of its map, which are registered two cycles after it
  assign form_busy = form_q[0];

  // decided positions scaled to 16 fraction bits, taken every cycle from the registered count

  logic [ScaleW-1:0] scale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= '0;
    end else begin
      scale_q <= ScaleW'(decided) << (ShiftW'(AbandonFracBits) - ShiftW'(n_log2));
    end
  end

  // stage 1: partial products

  logic [ListMax-1:0][PmW+ScaleLoW-1:0] metric_lo_q;
  logic [ListMax-1:0][PmW+ScaleHiW-1:0] metric_hi_q;
  logic [AbsPmW+ScaleLoW-1:0] acc_lo_q;
  logic [AbsPmW+ScaleHiW-1:0] acc_hi_q;
  logic [ListMax-1:0][RelW+ThetaLoW-1:0] right_lo_q;
  logic [ListMax-1:0][RelW+ThetaHiW-1:0] right_hi_q;

  always_ff @(posedge clk) begin
    if (form_q[0]) begin
      acc_lo_q <= (AbsPmW + ScaleLoW)'(acc) * (AbsPmW + ScaleLoW)'(scale_q[ScaleLoW-1:0]);
      acc_hi_q <= (AbsPmW + ScaleHiW)'(acc) * (AbsPmW + ScaleHiW)'(scale_q[ScaleW-1:ScaleLoW]);
      for (int s = 0; s < ListMax; s++) begin
        metric_lo_q[s] <= (PmW + ScaleLoW)'(slot_metric[s])
            * (PmW + ScaleLoW)'(scale_q[ScaleLoW-1:0]);
        metric_hi_q[s] <= (PmW + ScaleHiW)'(slot_metric[s])
            * (PmW + ScaleHiW)'(scale_q[ScaleW-1:ScaleLoW]);
        right_lo_q[s] <= (RelW + ThetaLoW)'(slot_rel[s])
            * (RelW + ThetaLoW)'(threshold[ThetaLoW-1:0]);
        right_hi_q[s] <= (RelW + ThetaHiW)'(slot_rel[s])
            * (RelW + ThetaHiW)'(threshold[AbandonW-1:ThetaLoW]);
      end
    end
  end

  // stage 2: both sides of every slot

  logic [ListMax-1:0][ LeftW-1:0] left_q;
  logic [ListMax-1:0][RightW-1:0] right_q;

  always_ff @(posedge clk) begin
    if (form_q[1]) begin
      for (int s = 0; s < ListMax; s++) begin
        left_q[s] <= LeftW'(metric_lo_q[s]) + (LeftW'(metric_hi_q[s]) << ScaleLoW)
            + LeftW'(acc_lo_q) + (LeftW'(acc_hi_q) << ScaleLoW);
        right_q[s] <= RightW'(right_lo_q[s]) + (RightW'(right_hi_q[s]) << ThetaLoW);
      end
    end
  end

  // comparison of the winner's sides, registered by the stop pulse. a decode with every path
  // flagged stops without the test

  logic [ListMax-1:0] slot_over;
  logic rule_holds;

  always_comb begin
    for (int s = 0; s < ListMax; s++) begin
      slot_over[s] = left_q[s] > LeftW'(right_q[s]);
    end
  end

  assign rule_holds   = (threshold != '0) && ((winner & slot_over) != '0);
  assign result_valid = test_start && !calc_clear;
  assign result_rule  = result_valid && !all_flagged && rule_holds;
  assign result_stop  = result_valid && (all_flagged || rule_holds);

endmodule
