`ifndef GAL_MACRO_BITS_MIN
`define GAL_MACRO_BITS_MIN 4096
`endif
module gal_ram_sp #(
    parameter  int unsigned Width = 8,
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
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
    gal_ram_sp_macro #(
        .Width(Width),
        .Depth(Depth)
    ) u_macro (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_array
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem_q[addr] <= wdata;
        end else begin
          rdata <= mem_q[addr];
        end
      end
    end
  end

endmodule
