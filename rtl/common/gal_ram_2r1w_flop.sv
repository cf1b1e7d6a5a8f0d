module gal_ram_2r1w_flop #(
    parameter  int unsigned Rows  = 8,
    parameter  int unsigned Lanes = 64,
    parameter  int unsigned Width = 8,
    localparam int unsigned RowW  = (Rows > 1) ? $clog2(Rows) : 1
) (
    input  logic                        clk,
    input  logic                        wr_en,
    input  logic [ RowW-1:0]            wr_row,
    input  logic [Lanes-1:0]            wr_lane_en,
    input  logic [Lanes-1:0][Width-1:0] wr_data,
    input  logic [ RowW-1:0]            rd_row_a,
    output logic [Lanes-1:0][Width-1:0] rd_data_a,
    input  logic [ RowW-1:0]            rd_row_b,
    output logic [Lanes-1:0][Width-1:0] rd_data_b
);

  // Two whole rows are read and one row is written with lane enables in every cycle, which no
  // memory macro of the PDK offers, so this array is built from flip-flops. Reads are
  // asynchronous and see the data before a write of the same cycle.
  logic [Lanes-1:0][Width-1:0] mem_q[Rows];

  assign rd_data_a = mem_q[rd_row_a];
  assign rd_data_b = mem_q[rd_row_b];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (wr_en && wr_lane_en[lane]) begin
        mem_q[wr_row][lane] <= wr_data[lane];
      end
    end
  end

endmodule
