module gal_tree_fg
  import gal_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 exec_fg_op_valid,
    input  gal_fg_op_t                                           exec_fg_op,
    input  logic       [    LlrRowW-1:0]                         exec_fg_rd_row_a,
    input  logic       [    LlrRowW-1:0]                         exec_fg_rd_row_b,
    input  logic       [    ListMax-1:0]                         slot_valid,
    input  logic       [    ListMax-1:0][ListIdxW-1:0]           ptr_fg_parent,
    input  logic       [    ListMax-1:0][ FgWidth-1:0]           psum_fg_left,
    input  logic       [    FgWidth-1:0][    LlrW-1:0]           rrec_tree_root_rd_data_a,
    input  logic       [    FgWidth-1:0][    LlrW-1:0]           rrec_tree_root_rd_data_b,
    output logic                                                 fg_node_llr_valid,
    output logic                                                 fg_node_llr_first,
    output logic                                                 fg_node_llr_last,
    output logic       [    ListMax-1:0][ FgWidth-1:0][LlrW-1:0] fg_node_llr,
    output logic       [      LogNW-1:0]                         fg_psum_read_level,
    output logic       [FgChunkSelW-1:0]                         fg_psum_read_chunk,
    output logic                                                 fg_busy
);

  typedef logic [FgWidth-1:0][LlrW-1:0] llr_row_t;

  // lane offset of a child half inside its parent row, one constant shift per level
  function automatic llr_row_t lane_select(input llr_row_t row, input logic [LogNW-1:0] level,
                                           input logic upper, input logic packed_level);
    llr_row_t result;
    result = row;
    for (int l = 0; l < FgLogWidth; l++) begin
      if (level == LogNW'(l)) begin
        case ({
          packed_level, upper
        })
          2'b01:   result = row >> ((1 << l) * LlrW);
          2'b10:   result = row >> ((2 << l) * LlrW);
          2'b11:   result = row >> ((3 << l) * LlrW);
          default: result = row;
        endcase
      end
    end
    return result;
  endfunction

  function automatic llr_row_t lane_place(input llr_row_t row, input logic [LogNW-1:0] level);
    llr_row_t result;
    result = row;
    for (int l = 0; l < FgLogWidth; l++) begin
      if (level == LogNW'(l)) begin
        result = row << ((1 << l) * LlrW);
      end
    end
    return result;
  endfunction

  function automatic logic [LlrW-1:0] llr_abs(input logic [LlrW-1:0] value);
    return value[LlrW-1] ? LlrW'(-value) : value;
  endfunction

  function automatic logic [LlrW-1:0] fg_f(input logic [LlrW-1:0] a, input logic [LlrW-1:0] b);
    logic [LlrW-1:0] mag_a;
    logic [LlrW-1:0] mag_b;
    logic [LlrW-1:0] mag_min;
    mag_a   = llr_abs(a);
    mag_b   = llr_abs(b);
    mag_min = (mag_a < mag_b) ? mag_a : mag_b;
    return (a[LlrW-1] ^ b[LlrW-1]) ? LlrW'(-mag_min) : mag_min;
  endfunction

  function automatic logic [LlrW-1:0] llr_sat(input logic signed [LlrW:0] sum);
    if (sum > (LlrW + 1)'(LlrMaxVal)) begin
      return LlrW'(LlrMaxVal);
    end
    if (sum < -(LlrW + 1)'(LlrMaxVal)) begin
      return LlrW'(-LlrMaxVal);
    end
    return sum[LlrW-1:0];
  endfunction

  // both sums are formed and the partial-sum bit only selects one, because it comes through
  // the partial-sum read of this stage and arrives after the llrs
  function automatic logic [LlrW-1:0] fg_g(input logic [LlrW-1:0] a, input logic [LlrW-1:0] b,
                                           input logic u);
    logic signed [LlrW:0] a_ext;
    logic signed [LlrW:0] b_ext;
    logic [LlrW-1:0] sum_plus;
    logic [LlrW-1:0] sum_minus;
    a_ext = {a[LlrW-1], a};
    b_ext = {b[LlrW-1], b};
    sum_plus = llr_sat(b_ext + a_ext);
    sum_minus = llr_sat(b_ext - a_ext);
    return u ? sum_minus : sum_plus;
  endfunction

  // stage 1: root rows, or a read through each path's parent pointer

  llr_row_t root_a;
  llr_row_t root_b;
  llr_row_t [ListMax-1:0] mem_rd_a;
  llr_row_t [ListMax-1:0] mem_rd_b;
  logic s1_valid_q;
  gal_fg_op_t s1_op_q;
  llr_row_t [ListMax-1:0] s1_a_q;
  llr_row_t [ListMax-1:0] s1_b_q;
  llr_row_t [ListMax-1:0] s1_a;
  llr_row_t [ListMax-1:0] s1_b;

  always_comb begin
    root_a = rrec_tree_root_rd_data_a;
    root_b = rrec_tree_root_rd_data_b;
    if (exec_fg_op.level < LogNW'(FgLogWidth) && exec_fg_op.op != FG_OP_PASS) begin
      root_a = lane_select(rrec_tree_root_rd_data_a, exec_fg_op.level, 1'b0, 1'b0);
      root_b = lane_select(rrec_tree_root_rd_data_a, exec_fg_op.level, 1'b1, 1'b0);
    end
  end

  always_comb begin
    for (int path = 0; path < ListMax; path++) begin
      if (exec_fg_op.from_root) begin
        s1_a[path] = root_a;
        s1_b[path] = root_b;
      end else if (exec_fg_op.level >= LogNW'(FgLogWidth)) begin
        s1_a[path] = mem_rd_a[ptr_fg_parent[path]];
        s1_b[path] = mem_rd_b[ptr_fg_parent[path]];
      end else begin
        s1_a[path] = lane_select(
          mem_rd_a[ptr_fg_parent[path]],
          exec_fg_op.level,
          1'b0,
          exec_fg_op.level < LogNW'(FgLogWidth - 1)
        );
        s1_b[path] = lane_select(
          mem_rd_a[ptr_fg_parent[path]],
          exec_fg_op.level,
          1'b1,
          exec_fg_op.level < LogNW'(FgLogWidth - 1)
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= exec_fg_op_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (exec_fg_op_valid) begin
      s1_op_q <= exec_fg_op;
      s1_a_q  <= s1_a;
      s1_b_q  <= s1_b;
    end
  end

  // stage 2: f, g or pass, with the previous result forwarded. the partial sums are read here
  // rather than in stage 1, so a node's first step can issue with its parent's last survivors
  // while the parent's codeword is merged in the cycle after them

  assign fg_psum_read_level = s1_op_q.level;
  assign fg_psum_read_chunk = s1_op_q.chunk[FgChunkSelW-1:0];

  logic s2_valid_q;
  logic s2_to_node_q;
  logic s2_first_q;
  logic s2_last_q;
  llr_row_t [ListMax-1:0] out_q;
  llr_row_t [ListMax-1:0] out;
  llr_row_t [ListMax-1:0] wr_data;
  logic [FgWidth-1:0] wr_lane_en;
  logic [LlrRowW-1:0] wr_row;
  logic wr_any;

  always_comb begin
    for (int path = 0; path < ListMax; path++) begin
      llr_row_t a;
      llr_row_t b;
      a = s1_a_q[path];
      b = s1_b_q[path];
      if (!s1_op_q.from_root && s1_op_q.level >= LogNW'(FgLogWidth)) begin
        if (s1_op_q.fwd_b) begin
          b = out_q[path];
        end
      end else if (!s1_op_q.from_root && s1_op_q.fwd_a) begin
        a = lane_select(out_q[path], s1_op_q.level, 1'b0, 1'b0);
        b = lane_select(out_q[path], s1_op_q.level, 1'b1, 1'b0);
      end
      for (int lane = 0; lane < FgWidth; lane++) begin
        case (s1_op_q.op)
          FG_OP_F: out[path][lane] = fg_f(a[lane], b[lane]);
          FG_OP_G: out[path][lane] = fg_g(a[lane], b[lane], psum_fg_left[path][lane]);
          default: out[path][lane] = a[lane];
        endcase
      end
    end
  end

  // child level written into the path's own memory

  always_comb begin
    wr_any = s1_valid_q && (s1_op_q.op != FG_OP_PASS);
    wr_row = llr_level_row(s1_op_q.level, s1_op_q.chunk);
    wr_lane_en = '1;
    if (s1_op_q.level < LogNW'(FgLogWidth) || s1_op_q.level >= LogNW'(DecLogNMax)) begin
      wr_lane_en = '0;
      for (int lane = 0; lane < FgWidth; lane++) begin
        if (lane >= (1 << s1_op_q.level) && lane < (2 << s1_op_q.level)) begin
          wr_lane_en[lane] = 1'b1;
        end
      end
    end
    for (int path = 0; path < ListMax; path++) begin
      wr_data[path] = lane_place(out[path], s1_op_q.level);
    end
  end

  for (genvar slot = 0; slot < ListMax; slot++) begin : g_mem
    gal_ram_2r1w_flop #(
        .Rows (LlrRows),
        .Lanes(FgWidth),
        .Width(LlrW)
    ) u_mem (
        .clk       (clk),
        .wr_en     (wr_any && slot_valid[slot]),
        .wr_row    (wr_row),
        .wr_lane_en(wr_lane_en),
        .wr_data   (wr_data[slot]),
        .rd_row_a  (exec_fg_rd_row_a),
        .rd_data_a (mem_rd_a[slot]),
        .rd_row_b  (exec_fg_rd_row_b),
        .rd_data_b (mem_rd_b[slot])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_first_q <= s1_op_q.first_beat;
        s2_last_q  <= s1_op_q.last_beat;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_to_node_q <= s1_op_q.to_node;
      out_q <= out;
    end
  end

  assign fg_node_llr_valid = s2_valid_q && s2_to_node_q;
  assign fg_node_llr_first = s2_first_q;
  assign fg_node_llr_last  = s2_last_q;
  assign fg_node_llr       = out_q;
  assign fg_busy           = s1_valid_q || s2_valid_q;

endmodule
