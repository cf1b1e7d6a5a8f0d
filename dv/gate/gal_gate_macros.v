// Icarus cannot parse the instance count that the two macro models under rtl/common/macros keep
// in a package, so the gate-level runs replace only those two models with these plain Verilog
// ones of the same behaviour and take the per-macro wrappers from rtl/common/macros as they are.
// Read data is X after a cycle without a read, and after a read of the word being written.

module gal_fakeram7_model (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  parameter Words = 64;
  parameter Bits = 32;
  localparam AddrW = $clog2(Words);

  input clk;
  input ce_in;
  input we_in;
  input [AddrW-1:0] addr_in;
  input [Bits-1:0] wd_in;
  output reg [Bits-1:0] rd_out;

  reg [Bits-1:0] mem[0:Words-1];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else rd_out <= {Bits{1'bx}};
  end
endmodule

module gal_fakeregfile_model (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);
  parameter Words = 64;
  parameter Bits = 64;
  localparam AddrW = $clog2(Words);

  input rclk;
  input ren_in;
  input [AddrW-1:0] raddr_in;
  output reg [Bits-1:0] rdata_out;
  input wclk;
  input wen_in;
  input [AddrW-1:0] waddr_in;
  input [Bits-1:0] wdata_in;
  input [Bits-1:0] wmask_in;

  reg [Bits-1:0] mem[0:Words-1];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) rdata_out <= mem[raddr_in];
    else rdata_out <= {Bits{1'bx}};
  end
endmodule
