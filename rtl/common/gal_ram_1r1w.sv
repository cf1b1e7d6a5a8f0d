`ifndef GAL_MACRO_BITS_MIN
`define GAL_MACRO_BITS_MIN 4096
`endif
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

  // arrays past this size go to macros in the ASAP7 build, as the flow refuses larger memories.
  // a layout build lowers it so that its smaller memories stay on the macros of the full size
  localparam int unsigned MacroBitsMin = `GAL_MACRO_BITS_MIN;
`ifdef GAL_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif
  localparam bit UseMacros = MacroBuild && ((Width * Depth) > MacroBitsMin);

  if (UseMacros) begin : g_macro
    // the register-file macros leave a read of the address being written undefined
    gal_ram_1r1w_macro #(
        .Width(Width),
        .Depth(Depth)
    ) u_macro (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_array
    // read and write of one address in one cycle return the old data
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end
  end

endmodule
