module gal_rrec_deint_banks #(
    parameter int unsigned Lanes = 16,
    parameter int unsigned LlrW = 6,
    parameter int unsigned SideW = 8,
    parameter int unsigned BankDepth = 576,
    localparam int unsigned LaneW = $clog2(Lanes),
    localparam int unsigned CountW = $clog2(Lanes + 1),
    localparam int unsigned BankAddrW = $clog2(BankDepth)
) (
    input logic clk,
    input logic rst_n,

    input logic [CountW-1:0]           wr_count,
    input logic [ SideW-1:0]           wr_side,
    input logic [ SideW-1:0]           wr_row,
    input logic [ SideW-1:0]           wr_col,
    input logic [ Lanes-1:0][LlrW-1:0] wr_llr,

    input logic [   CountW-1:0] rd_count,
    input logic [    LaneW-1:0] rd_skew,
    input logic [    SideW-1:0] rd_col,
    input logic [BankAddrW-1:0] rd_base,

    output logic                        rd_valid,
    output logic [CountW-1:0]           rd_lanes,
    output logic [ Lanes-1:0][LlrW-1:0] rd_llr
);

  localparam int unsigned BlockW = SideW - LaneW;

  // first bank address of a row of length v + 1, as in gal_rrec_deint
  function automatic logic [BankAddrW-1:0] row_base(logic [SideW-1:0] v);
    logic [BlockW-1:0] q;
    logic [ LaneW-1:0] r;
    q = v[SideW-1:LaneW];
    r = v[LaneW-1:0];
    return BankAddrW'((BankAddrW'(q) + BankAddrW'(1)) * (BankAddrW'(q) * BankAddrW'(Lanes / 2)
                      + BankAddrW'(r)));
  endfunction

  logic wr_valid_s1;
  logic [CountW-1:0] wr_count_s1;
  logic [SideW-1:0] wr_span_s1;
  logic [BlockW-1:0] wr_block_s1;
  logic [LaneW-1:0] wr_skew_s1;
  logic [Lanes-1:0][LlrW-1:0] wr_llr_s1;
  logic [Lanes-1:0] lane_en_s2;
  logic [Lanes-1:0][BankAddrW-1:0] lane_addr_s2;
  logic [Lanes-1:0][LlrW-1:0] lane_llr_s2;
  logic [LaneW-1:0] wr_skew_s2;
  logic [Lanes-1:0] bank_wr_en_s3;
  logic [Lanes-1:0][BankAddrW-1:0] bank_wr_addr_s3;
  logic [Lanes-1:0][LlrW-1:0] bank_wr_llr_s3;

  logic [Lanes-1:0] bank_rd_en_s1;
  logic [Lanes-1:0][BankAddrW-1:0] bank_rd_addr_s1;
  logic rd_valid_s1;
  logic [CountW-1:0] rd_lanes_s1;
  logic [LaneW-1:0] rd_skew_s1;
  logic rd_valid_s2;
  logic [CountW-1:0] rd_lanes_s2;
  logic [LaneW-1:0] rd_skew_s2;
  logic rd_valid_s3;
  logic [CountW-1:0] rd_lanes_s3;
  logic [Lanes-1:0][LlrW-1:0] rd_llr_s3;

  logic wr_take;
  logic rd_take;
  logic [Lanes-1:0] lane_en;
  logic [Lanes-1:0][BankAddrW-1:0] lane_addr;
  logic [Lanes-1:0] bank_wr_en;
  logic [Lanes-1:0][BankAddrW-1:0] bank_wr_addr;
  logic [Lanes-1:0][LlrW-1:0] bank_wr_llr;
  logic [Lanes-1:0] bank_rd_en;
  logic [Lanes-1:0][BankAddrW-1:0] bank_rd_addr;
  logic [Lanes-1:0][LlrW-1:0] bank_rd_llr;
  logic [Lanes-1:0][LlrW-1:0] rd_lane_llr;

  assign wr_take = wr_count != '0;
  assign rd_take = rd_count != '0;

  // column write: lane m is row wr_row + m of column wr_col, in bank (row + col) mod Lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s1 <= 1'b0;
    end else begin
      wr_valid_s1 <= wr_take;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_take) begin
      wr_count_s1 <= wr_count;
      wr_span_s1  <= wr_side - wr_row - SideW'(1);
      wr_block_s1 <= wr_col[SideW-1:LaneW];
      wr_skew_s1  <= wr_row[LaneW-1:0] + wr_col[LaneW-1:0];
      wr_llr_s1   <= wr_llr;
    end
  end

  // lane addresses
  always_comb begin
    for (int m = 0; m < Lanes; m++) begin
      lane_en[m]   = wr_valid_s1 && (CountW'(m) < wr_count_s1);
      lane_addr[m] = row_base(wr_span_s1 - SideW'(m)) + BankAddrW'(wr_block_s1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_en_s2 <= '0;
    end else begin
      lane_en_s2 <= lane_en;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid_s1) begin
      lane_addr_s2 <= lane_addr;
      lane_llr_s2  <= wr_llr_s1;
      wr_skew_s2   <= wr_skew_s1;
    end
  end

  // lanes to banks
  always_comb begin
    for (int b = 0; b < Lanes; b++) begin
      logic [LaneW-1:0] m;
      m = LaneW'(b) - wr_skew_s2;
      bank_wr_en[b] = lane_en_s2[m];
      bank_wr_addr[b] = lane_addr_s2[m];
      bank_wr_llr[b] = lane_llr_s2[m];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_wr_en_s3 <= '0;
    end else begin
      bank_wr_en_s3 <= bank_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_en_s2 != '0) begin
      bank_wr_addr_s3 <= bank_wr_addr;
      bank_wr_llr_s3  <= bank_wr_llr;
    end
  end

  // row read: lane m is column rd_col + m of row rd_row
  always_comb begin
    for (int b = 0; b < Lanes; b++) begin
      logic [LaneW-1:0] m;
      logic [  LaneW:0] offset;
      m = LaneW'(b) - rd_skew;
      offset = {1'b0, rd_col[LaneW-1:0]} + {1'b0, m};
      bank_rd_en[b] = rd_take && (CountW'(m) < rd_count);
      bank_rd_addr[b] = rd_base + BankAddrW'(rd_col[SideW-1:LaneW]) + BankAddrW'(offset[LaneW]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_rd_en_s1 <= '0;
      rd_valid_s1   <= 1'b0;
      rd_valid_s2   <= 1'b0;
      rd_valid_s3   <= 1'b0;
    end else begin
      bank_rd_en_s1 <= bank_rd_en;
      rd_valid_s1   <= rd_take;
      rd_valid_s2   <= rd_valid_s1;
      rd_valid_s3   <= rd_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_take) begin
      bank_rd_addr_s1 <= bank_rd_addr;
      rd_lanes_s1 <= rd_count;
      rd_skew_s1 <= rd_skew;
    end
    if (rd_valid_s1) begin
      rd_lanes_s2 <= rd_lanes_s1;
      rd_skew_s2  <= rd_skew_s1;
    end
    if (rd_valid_s2) begin
      rd_lanes_s3 <= rd_lanes_s2;
      rd_llr_s3   <= rd_lane_llr;
    end
  end

  // banks
  for (genvar b = 0; b < Lanes; b++) begin : g_bank
    gal_ram_1r1w #(
        .Width(LlrW),
        .Depth(BankDepth)
    ) u_ram (
        .clk    (clk),
        .wr_en  (bank_wr_en_s3[b]),
        .wr_addr(bank_wr_addr_s3[b]),
        .wr_data(bank_wr_llr_s3[b]),
        .rd_en  (bank_rd_en_s1[b]),
        .rd_addr(bank_rd_addr_s1[b]),
        .rd_data(bank_rd_llr[b])
    );
  end

  // banks to lanes
  always_comb begin
    for (int m = 0; m < Lanes; m++) begin
      rd_lane_llr[m] = bank_rd_llr[LaneW'(m)+rd_skew_s2];
    end
  end

  assign rd_valid = rd_valid_s3;
  assign rd_lanes = rd_lanes_s3;
  assign rd_llr   = rd_llr_s3;

endmodule
