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
  localparam int unsigned Stages = 5;

  // b * d * 2^16 > theta * r * 2^n is tested as b * (d << (16 - n)) > theta * r, and each
  // product is split in two halves so that no stage holds a full multiply and its sum

  typedef struct packed {
    logic flagged;
    logic rule_armed;
  } verdict_flags_t;

  logic [Stages-1:0] stage_valid_q;
  verdict_flags_t [Stages-2:0] flags_q;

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
    for (int stage = 1; stage < Stages - 1; stage++) begin
      if (stage_valid_q[stage-1]) begin
        flags_q[stage] <= flags_q[stage-1];
      end
    end
  end

  // stage 1: operands of the selected slot

  logic [PmW-1:0] metric_q;
  logic [AbsPmW-1:0] acc_q;
  logic [RelW-1:0] rel_q;
  logic [ScaleW-1:0] scale_q;

  always_ff @(posedge clk) begin
    if (calc_start) begin
      metric_q <= best_metric;
      acc_q <= acc;
      rel_q <= best_rel;
      scale_q <= ScaleW'(decided) << (ShiftW'(AbandonFracBits) - ShiftW'(n_log2));
    end
  end

  // stage 2: absolute metric

  logic [MetricW-1:0] abs_q;
  logic [RelW-1:0] rel_2_q;
  logic [ScaleW-1:0] scale_2_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[0]) begin
      abs_q <= MetricW'(metric_q) + MetricW'(acc_q);
      rel_2_q <= rel_q;
      scale_2_q <= scale_q;
    end
  end

  // stage 3: partial products

  logic [MetricW+ScaleLoW-1:0] left_lo_q;
  logic [MetricW+ScaleHiW-1:0] left_hi_q;
  logic [RelW+ThetaLoW-1:0] right_lo_q;
  logic [RelW+ThetaHiW-1:0] right_hi_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      left_lo_q <= (MetricW + ScaleLoW)'(abs_q) * (MetricW + ScaleLoW)'(scale_2_q[ScaleLoW-1:0]);
      left_hi_q <= (MetricW + ScaleHiW)'(abs_q) *
          (MetricW + ScaleHiW)'(scale_2_q[ScaleW-1:ScaleLoW]);
      right_lo_q <= (RelW + ThetaLoW)'(rel_2_q) * (RelW + ThetaLoW)'(threshold[ThetaLoW-1:0]);
      right_hi_q <= (RelW + ThetaHiW)'(rel_2_q) * (RelW + ThetaHiW)'(threshold[AbandonW-1:ThetaLoW]);
    end
  end

  // stage 4: products

  logic [ LeftW-1:0] left_q;
  logic [RightW-1:0] right_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      left_q  <= LeftW'(left_lo_q) + (LeftW'(left_hi_q) << ScaleLoW);
      right_q <= RightW'(right_lo_q) + (RightW'(right_hi_q) << ThetaLoW);
    end
  end

  // stage 5: comparison. a decode with every path flagged stops without the test.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_stop  <= 1'b0;
      result_rule  <= 1'b0;
    end else begin
      result_valid <= stage_valid_q[3] && !calc_clear;
      result_stop  <= 1'b0;
      result_rule  <= 1'b0;
      if (stage_valid_q[3] && !calc_clear) begin
        result_rule <= !flags_q[3].flagged && flags_q[3].rule_armed && (left_q > LeftW'(right_q));
        result_stop <= flags_q[3].flagged || (flags_q[3].rule_armed && (left_q > LeftW'(right_q)));
      end
    end
  end

endmodule
