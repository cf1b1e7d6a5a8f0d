module gal_crc_abandon
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // best unflagged slot after a node's crc update
    input logic                calc_clear,
    input logic                calc_start,
    input logic                best_valid,
    input logic                all_flagged,
    input logic [     PmW-1:0] best_metric,
    input logic [    RelW-1:0] best_rel,
    input logic [  AbsPmW-1:0] acc,
    input logic [AbandonW-1:0] threshold,
    input logic [   LogNW-1:0] n_log2,
    input logic [DecidedW-1:0] decided,

    output logic calc_busy,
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
  localparam int unsigned Stages = 3;

  // b * d * 2^16 > theta * r * 2^n is tested as b * (d << (16 - n)) > theta * r. b is the
  // slot metric plus the accumulator, and the two are scaled apart: the accumulator's products
  // start in the selection cycle, because the accumulator and d are settled before a node's
  // bits arrive, and the slot metric's one cycle later. each product is split in two halves so
  // that no stage holds a full multiply and its sum

  typedef struct packed {
    logic flagged;
    logic rule_armed;
  } verdict_flags_t;

  logic [Stages-1:0] stage_valid_q;
  verdict_flags_t [Stages-1:0] flags_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= calc_clear ? '0 : {stage_valid_q[Stages-2:0], calc_start};
    end
  end

  assign calc_busy = calc_start || (stage_valid_q != '0);

  always_ff @(posedge clk) begin
    if (calc_start) begin
      flags_q[0].flagged <= all_flagged;
      flags_q[0].rule_armed <= best_valid && (threshold != '0);
    end
    for (int stage = 1; stage < Stages; stage++) begin
      if (stage_valid_q[stage-1]) begin
        flags_q[stage] <= flags_q[stage-1];
      end
    end
  end

  // decided positions scaled to 16 fraction bits, taken every cycle from the registered count

  logic [ScaleW-1:0] scale_now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_now_q <= '0;
    end else begin
      scale_now_q <= ScaleW'(decided) << (ShiftW'(AbandonFracBits) - ShiftW'(n_log2));
    end
  end

  // stage 1: operands of the selected slot, and the accumulator's partial products

  logic [PmW-1:0] metric_q;
  logic [RelW-1:0] rel_q;
  logic [ScaleW-1:0] scale_q;
  logic [AbsPmW+ScaleLoW-1:0] acc_lo_q;
  logic [AbsPmW+ScaleHiW-1:0] acc_hi_q;

  always_ff @(posedge clk) begin
    if (calc_start) begin
      metric_q <= best_metric;
      rel_q <= best_rel;
      scale_q <= scale_now_q;
      acc_lo_q <= (AbsPmW + ScaleLoW)'(acc) * (AbsPmW + ScaleLoW)'(scale_now_q[ScaleLoW-1:0]);
      acc_hi_q <= (AbsPmW + ScaleHiW)'(acc) * (AbsPmW + ScaleHiW)'(scale_now_q[ScaleW-1:ScaleLoW]);
    end
  end

  // stage 2: partial products of the slot metric and of the reliability

  logic [PmW+ScaleLoW-1:0] metric_lo_q;
  logic [PmW+ScaleHiW-1:0] metric_hi_q;
  logic [AbsPmW+ScaleLoW-1:0] acc_lo_2_q;
  logic [AbsPmW+ScaleHiW-1:0] acc_hi_2_q;
  logic [RelW+ThetaLoW-1:0] right_lo_q;
  logic [RelW+ThetaHiW-1:0] right_hi_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[0]) begin
      metric_lo_q <= (PmW + ScaleLoW)'(metric_q) * (PmW + ScaleLoW)'(scale_q[ScaleLoW-1:0]);
      metric_hi_q <= (PmW + ScaleHiW)'(metric_q) * (PmW + ScaleHiW)'(scale_q[ScaleW-1:ScaleLoW]);
      acc_lo_2_q  <= acc_lo_q;
      acc_hi_2_q  <= acc_hi_q;
      right_lo_q  <= (RelW + ThetaLoW)'(rel_q) * (RelW + ThetaLoW)'(threshold[ThetaLoW-1:0]);
      right_hi_q  <= (RelW + ThetaHiW)'(rel_q) * (RelW + ThetaHiW)'(threshold[AbandonW-1:ThetaLoW]);
    end
  end

  // stage 3: products

  logic [ LeftW-1:0] left_q;
  logic [RightW-1:0] right_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      left_q <= LeftW'(metric_lo_q) + (LeftW'(metric_hi_q) << ScaleLoW) + LeftW'(acc_lo_2_q) +
          (LeftW'(acc_hi_2_q) << ScaleLoW);
      right_q <= RightW'(right_lo_q) + (RightW'(right_hi_q) << ThetaLoW);
    end
  end

  // comparison, registered by the stop pulse. a decode with every path flagged stops without
  // the test

  logic rule_holds;

  assign rule_holds   = flags_q[2].rule_armed && (left_q > LeftW'(right_q));
  assign result_valid = stage_valid_q[2] && !calc_clear;
  assign result_rule  = result_valid && !flags_q[2].flagged && rule_holds;
  assign result_stop  = result_valid && (flags_q[2].flagged || rule_holds);

endmodule
