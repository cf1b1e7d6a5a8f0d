module gal_node_rep
  import gal_pkg::*;
#(
    parameter logic [8:0] ClassEnable = ConsClassEnable,
    localparam int unsigned LaneMax = 8,
    localparam int unsigned LaneSumW = LlrW + 2,
    localparam int unsigned MetricW = LlrW + NodeLogMax,
    localparam int unsigned LabelMax = 16,
    localparam int unsigned CountW = $clog2(CandPerPath + 1)
) (
    input  logic                                            clk,
    input  logic                                            load,
    input  logic                                            load_rank,
    input  gal_node_class_e                                 node_class,
    input  logic                                            list_multi,
    input  logic            [    LaneMax-1:0][LaneSumW-1:0] lane_zero,
    input  logic            [    LaneMax-1:0][LaneSumW-1:0] lane_one,
    output logic            [CandPerPath-1:0][ LaneMax-1:0] rep_word,
    output logic            [CandPerPath-1:0][ MetricW-1:0] rep_metric,
    output logic            [     CountW-1:0]               rep_count
);

  // codeword of a label: its information bits, first as the most significant,
  // placed at the class's positions of the period and transformed
  function automatic logic [LaneMax-1:0] short_word(input gal_node_class_e code,
                                                    input logic [3:0] label);
    logic [LaneMax-1:0] u;
    logic [LaneMax-1:0] word;
    int period;
    u = '0;
    period = 1;
    case (code)
      NODE_REP: begin
        u[0] = label[0];
      end
      NODE_TYPE1: begin
        period = 2;
        u[0]   = label[1];
        u[1]   = label[0];
      end
      NODE_TYPE2: begin
        period = 4;
        u[1]   = label[2];
        u[2]   = label[1];
        u[3]   = label[0];
      end
      default: begin
        period = 8;
        u[3]   = label[3];
        u[5]   = label[2];
        u[6]   = label[1];
        u[7]   = label[0];
      end
    endcase
    word = u;
    for (int half = 1; half < LaneMax; half = half * 2) begin
      for (int k = 0; k < LaneMax; k++) begin
        if ((k & half) == 0 && k + half < period) begin
          word[k] = word[k] ^ word[k+half];
        end
      end
    end
    return word;
  endfunction

  // metric of every codeword of the enabled classes
  logic [LabelMax-1:0][MetricW-1:0] metric;
  logic [LabelMax-1:0][LaneMax-1:0] word;
  logic [LabelMax-1:0] label_valid;

  // every lane of the node takes its sum for the bit at its offset in the period, added as a
  // balanced tree
  function automatic logic [MetricW-1:0] word_metric(
      input logic [LaneMax-1:0] bits, input int period_log2,
      input logic [LaneMax-1:0][LaneSumW-1:0] zeros, input logic [LaneMax-1:0][LaneSumW-1:0] ones);
    logic [LaneMax-1:0][MetricW-1:0] level_sum;
    for (int r = 0; r < LaneMax; r++) begin
      level_sum[r] = MetricW'(bits[r%(1<<period_log2)] ? ones[r] : zeros[r]);
    end
    for (int width = LaneMax / 2; width >= 1; width = width / 2) begin
      for (int r = 0; r < width; r++) begin
        level_sum[r] = level_sum[2*r] + level_sum[2*r+1];
      end
    end
    return level_sum[0];
  endfunction

  always_comb begin
    metric = '0;
    word = '0;
    label_valid = '0;
    case (node_class)
      NODE_REP: begin
        if (ClassEnable[NODE_REP]) begin
          for (int label = 0; label < 2; label++) begin
            word[label] = short_word(NODE_REP, 4'(label));
            metric[label] = word_metric(word[label], 0, lane_zero, lane_one);
            label_valid[label] = 1'b1;
          end
        end
      end
      NODE_TYPE1: begin
        if (ClassEnable[NODE_TYPE1]) begin
          for (int label = 0; label < 4; label++) begin
            word[label] = short_word(NODE_TYPE1, 4'(label));
            metric[label] = word_metric(word[label], 1, lane_zero, lane_one);
            label_valid[label] = 1'b1;
          end
        end
      end
      NODE_TYPE2: begin
        if (ClassEnable[NODE_TYPE2]) begin
          for (int label = 0; label < 8; label++) begin
            word[label] = short_word(NODE_TYPE2, 4'(label));
            metric[label] = word_metric(word[label], 2, lane_zero, lane_one);
            label_valid[label] = 1'b1;
          end
        end
      end
      NODE_TYPE5: begin
        if (ClassEnable[NODE_TYPE5]) begin
          for (int label = 0; label < 16; label++) begin
            word[label] = short_word(NODE_TYPE5, 4'(label));
            metric[label] = word_metric(word[label], 3, lane_zero, lane_one);
            label_valid[label] = 1'b1;
          end
        end
      end
      default: begin
      end
    endcase
  end

  // metrics are registered here, and the ranking below takes the next cycle
  logic [LabelMax-1:0][MetricW-1:0] metric_q;

  always_ff @(posedge clk) begin
    if (load) begin
      metric_q <= metric;
    end
  end

  // rank by metric, ties to the lower label, and keep the best four
  logic [LabelMax-1:0][LabelMax-1:0] beaten_by;
  logic [LabelMax-1:0][$clog2(LabelMax)-1:0] rank;
  logic [CandPerPath-1:0][LaneMax-1:0] best_word;
  logic [CandPerPath-1:0][MetricW-1:0] best_metric;
  logic [CountW-1:0] best_count;

  always_comb begin
    for (int c = 0; c < LabelMax; c++) begin
      beaten_by[c][c] = 1'b0;
      for (int b = 0; b < c; b++) begin
        logic lower;
        lower = metric_q[b] <= metric_q[c];
        beaten_by[c][b] = label_valid[b] && lower;
        beaten_by[b][c] = label_valid[c] && !lower;
      end
    end
    for (int c = 0; c < LabelMax; c++) begin
      rank[c] = $clog2(LabelMax)'($countones(beaten_by[c]));
    end

    best_word   = '0;
    best_metric = '0;
    for (int j = 0; j < CandPerPath; j++) begin
      for (int c = 0; c < LabelMax; c++) begin
        if (label_valid[c] && rank[c] == $clog2(LabelMax)'(j)) begin
          best_word[j]   = best_word[j] | word[c];
          best_metric[j] = best_metric[j] | metric_q[c];
        end
      end
    end

    best_count = CountW'(1);
    if (list_multi) begin
      best_count = (label_valid[CandPerPath-1]) ? CountW'(CandPerPath) : CountW'(2);
    end
  end

  always_ff @(posedge clk) begin
    if (load_rank) begin
      rep_word   <= best_word;
      rep_metric <= best_metric;
      rep_count  <= best_count;
    end
  end

endmodule
