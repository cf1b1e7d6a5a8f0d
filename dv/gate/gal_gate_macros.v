// Icarus cannot parse the SystemVerilog macro models under rtl/common/macros, so the gate-level
// runs use these plain Verilog models of the same behaviour: read data is X after a cycle
// without a read, and after a read of the word being written.

module gal_gate_fakeram7 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  parameter Words = 64;
  parameter Bits = 32;
  parameter AddrW = 6;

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

module gal_gate_fakeregfile (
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
  parameter AddrW = 6;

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

module fakeregfile_128x64 (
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
  input rclk;
  input ren_in;
  input [6:0] raddr_in;
  output [63:0] rdata_out;
  input wclk;
  input wen_in;
  input [6:0] waddr_in;
  input [63:0] wdata_in;
  input [63:0] wmask_in;

  gal_gate_fakeregfile #(
      .Words(128),
      .Bits (64),
      .AddrW(7)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule

module fakeram7_256x32 (
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in,
    rd_out
);
  input [7:0] addr_in;
  input we_in;
  input [31:0] wd_in;
  input clk;
  input ce_in;
  output [31:0] rd_out;

  gal_gate_fakeram7 #(
      .Words(256),
      .Bits (32),
      .AddrW(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_128x64 (
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in,
    rd_out
);
  input [6:0] addr_in;
  input we_in;
  input [63:0] wd_in;
  input clk;
  input ce_in;
  output [63:0] rd_out;

  gal_gate_fakeram7 #(
      .Words(128),
      .Bits (64),
      .AddrW(7)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule
