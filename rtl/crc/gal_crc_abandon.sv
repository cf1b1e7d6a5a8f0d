module gal_crc_abandon
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot state after a survivor map
    input logic                          calc_clear,
    input logic                          calc_start,
    input logic [ ListMax-1:0][ PmW-1:0] slot_metric,
    input logic [ ListMax-1:0][RelW-1:0] slot_rel,
    input logic [  AbsPmW-1:0]           acc,
    input logic [AbandonW-1:0]           threshold,
    input logic [   LogNW-1:0]           n_log2,
    input logic [DecidedW-1:0]           decided,

    output logic               calc_busy,
    output logic [ListMax-1:0] slot_over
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

  // b * d * 2^16 > theta * r * 2^n is tested as b * (d << (16 - n)) > theta * r, and each
  // product is split in two halves so that no stage holds a full multiply and its sum

  localparam int unsigned Stages = 3;

  // one token per survivor map
  logic [Stages-1:0] stage_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= calc_clear ? '0 : {stage_valid_q[Stages-2:0], calc_start};
    end
  end

  // the comparison loads on the same edge as an op released by the last stage
  assign calc_busy = calc_start || (stage_valid_q[Stages-2:0] != '0);

  // stage 1: absolute metrics and the position scale

  logic [ListMax-1:0][MetricW-1:0] metric_q;
  logic [ListMax-1:0][RelW-1:0] rel_q;
  logic [ScaleW-1:0] scale_q;

  always_ff @(posedge clk) begin
    if (calc_start) begin
      for (int s = 0; s < ListMax; s++) begin
        metric_q[s] <= MetricW'(slot_metric[s]) + MetricW'(acc);
        rel_q[s] <= slot_rel[s];
      end
      scale_q <= ScaleW'(decided) << (ShiftW'(AbandonFracBits) - ShiftW'(n_log2));
    end
  end

  // stage 2: partial products

  logic [ListMax-1:0][MetricW+ScaleLoW-1:0] left_lo_q;
  logic [ListMax-1:0][MetricW+ScaleHiW-1:0] left_hi_q;
  logic [ListMax-1:0][RelW+ThetaLoW-1:0] right_lo_q;
  logic [ListMax-1:0][RelW+ThetaHiW-1:0] right_hi_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[0]) begin
      for (int s = 0; s < ListMax; s++) begin
        left_lo_q[s] <= (MetricW + ScaleLoW)'(metric_q[s]) *
            (MetricW + ScaleLoW)'(scale_q[ScaleLoW-1:0]);
        left_hi_q[s] <= (MetricW + ScaleHiW)'(metric_q[s]) *
            (MetricW + ScaleHiW)'(scale_q[ScaleW-1:ScaleLoW]);
        right_lo_q[s] <= (RelW + ThetaLoW)'(rel_q[s]) * (RelW + ThetaLoW)'(threshold[ThetaLoW-1:0]);
        right_hi_q[s] <= (RelW + ThetaHiW)'(rel_q[s]) *
            (RelW + ThetaHiW)'(threshold[AbandonW-1:ThetaLoW]);
      end
    end
  end

  // stage 3: products

  logic [ListMax-1:0][ LeftW-1:0] left_q;
  logic [ListMax-1:0][RightW-1:0] right_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      for (int s = 0; s < ListMax; s++) begin
        left_q[s]  <= LeftW'(left_lo_q[s]) + (LeftW'(left_hi_q[s]) << ScaleLoW);
        right_q[s] <= RightW'(right_lo_q[s]) + (RightW'(right_hi_q[s]) << ThetaLoW);
      end
    end
  end

  // stage 4: comparison, cleared for every decode because it feeds the stop level

  logic [ListMax-1:0] over_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_q <= '0;
    end else if (calc_clear) begin
      over_q <= '0;
    end else if (stage_valid_q[2]) begin
      for (int s = 0; s < ListMax; s++) begin
        over_q[s] <= left_q[s] > LeftW'(right_q[s]);
      end
    end
  end

  assign slot_over = over_q;

endmodule
