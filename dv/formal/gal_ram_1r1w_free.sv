module gal_ram_1r1w #(
    parameter  int unsigned Width = 8,
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

  // read data is left free, because no property depends on the stored values
  (* anyseq *) logic [Width-1:0] free_data;

  logic unused_inputs;

  assign unused_inputs = clk ^ wr_en ^ (^wr_addr) ^ (^wr_data) ^ rd_en ^ (^rd_addr);
  assign rd_data = free_data;

endmodule
