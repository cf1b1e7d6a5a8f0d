module gal_ram_1r1w_chk #(
    parameter int unsigned AddrW = 6
) (
    input logic             clk,
    input logic             wr_en,
    input logic [AddrW-1:0] wr_addr,
    input logic             rd_en,
    input logic [AddrW-1:0] rd_addr
);

  // the wrapper has no reset, so the first edge, which samples power-up state, is skipped
  bit started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // the register-file macros return undefined data for a read of the address being written
  no_read_of_written :
  assert property (@(posedge clk) disable iff (!started) !(wr_en && rd_en && wr_addr == rd_addr))
  else $error("%m: read and write of address %0h in one cycle", rd_addr);

endmodule

// attached to every gal_ram_1r1w that is compiled with this file
bind gal_ram_1r1w gal_ram_1r1w_chk #(
    .AddrW(AddrW)
) u_ram_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
