module gal_cons_params
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          srch_cons_code_req_valid,
    output logic          cons_srch_code_req_ready,
    input  gal_code_req_t srch_cons_code_req,

    output logic          cons_srch_code_rsp_valid,
    input  logic          srch_cons_code_rsp_ready,
    output gal_code_rsp_t cons_srch_code_rsp
);

  localparam int unsigned KW = DciKW + 1;
  localparam int unsigned LenW = EW + 4;

  function automatic logic [LogNW-1:0] ceil_log2(input logic [EW-1:0] value);
    logic [EW-1:0] below;
    ceil_log2 = '0;
    below = value - EW'(1);
    for (int i = 0; i < EW; i++) begin
      if (below[i]) begin
        ceil_log2 = LogNW'(i + 1);
      end
    end
  endfunction

  logic req_valid;
  logic req_ready;
  gal_code_req_t req;
  logic advance;

  logic valid_s1;
  logic [KW-1:0] k_s1;
  logic [EW-1:0] e_s1;
  logic [LogNW-1:0] e_log2_s1;
  logic [LogNW-1:0] k_log2_s1;
  logic [LenW-1:0] e_times9_s1;
  logic [LenW-1:0] e_times7_s1;

  logic valid_s2;
  logic [EW-1:0] e_s2;
  logic [LogNW-1:0] n1_s2;
  logic [LogNW-1:0] n2_s2;
  logic fits_s2;
  logic punct_rate_s2;

  logic valid_s3;
  logic [EW-1:0] e_s3;
  logic [LogNW-1:0] n_log2_s3;
  logic fits_s3;
  logic punct_rate_s3;

  logic valid_s4;
  logic [LogNW-1:0] n_log2_s4;
  gal_rm_mode_e mode_s4;
  logic valid_code_s4;

  logic [LenW-1:0] k_times16;
  logic [LenW-1:0] half_times9;
  logic [LogNW-1:0] n_min;

  // request slice keeps the ready output registered
  gal_reg_slice #(
      .Width($bits(gal_code_req_t))
  ) u_req_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (srch_cons_code_req_valid),
      .in_ready (cons_srch_code_req_ready),
      .in_data  (srch_cons_code_req),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data (req)
  );

  assign advance   = !valid_s4 || srch_cons_code_rsp_ready;
  assign req_ready = advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= req_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  // ceil(log2) of E and K, multiples of E
  always_ff @(posedge clk) begin
    if (advance && req_valid) begin
      k_s1 <= KW'(req.a) + KW'(DciCrcW);
      e_s1 <= req.e;
      e_log2_s1 <= ceil_log2(req.e);
      k_log2_s1 <= ceil_log2(EW'(req.a) + EW'(DciCrcW));
      e_times9_s1 <= (LenW'(req.e) << 3) + LenW'(req.e);
      e_times7_s1 <= (LenW'(req.e) << 3) - LenW'(req.e);
    end
  end

  // n1 with the 9/8 rule, n2 from the lowest rate
  assign k_times16   = LenW'(k_s1) << 4;
  assign half_times9 = (LenW'(9) << e_log2_s1) >> 1;

  always_ff @(posedge clk) begin
    if (advance && valid_s1) begin
      e_s2 <= e_s1;
      if ((LenW'(e_s1) << 3) <= half_times9 && k_times16 < e_times9_s1) begin
        n1_s2 <= e_log2_s1 - LogNW'(1);
      end else begin
        n1_s2 <= e_log2_s1;
      end
      n2_s2 <= k_log2_s1 + LogNW'(3);
      fits_s2 <= (LenW'(k_s1) <= LenW'(e_s1));
      punct_rate_s2 <= (k_times16 <= e_times7_s1);
    end
  end

  assign n_min = (n1_s2 < n2_s2) ? n1_s2 : n2_s2;

  always_ff @(posedge clk) begin
    if (advance && valid_s2) begin
      if (n_min > LogNW'(DciLogNMax)) begin
        n_log2_s3 <= LogNW'(DciLogNMax);
      end else if (n_min < LogNW'(DecLogNMin)) begin
        n_log2_s3 <= LogNW'(DecLogNMin);
      end else begin
        n_log2_s3 <= n_min;
      end
      e_s3 <= e_s2;
      fits_s3 <= fits_s2;
      punct_rate_s3 <= punct_rate_s2;
    end
  end

  // rate-matching mode
  always_ff @(posedge clk) begin
    if (advance && valid_s3) begin
      n_log2_s4 <= n_log2_s3;
      if (LenW'(e_s3) >= (LenW'(1) << n_log2_s3)) begin
        mode_s4 <= RM_REPETITION;
      end else if (punct_rate_s3) begin
        mode_s4 <= RM_PUNCTURING;
      end else begin
        mode_s4 <= RM_SHORTENING;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_code_s4 <= 1'b0;
    end else if (advance && valid_s3) begin
      valid_code_s4 <= fits_s3;
    end
  end

  assign cons_srch_code_rsp_valid = valid_s4;
  assign cons_srch_code_rsp.n_log2 = n_log2_s4;
  assign cons_srch_code_rsp.mode = mode_s4;
  assign cons_srch_code_rsp.valid_code = valid_code_s4;

endmodule
