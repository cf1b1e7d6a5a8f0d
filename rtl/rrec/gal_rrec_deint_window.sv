module gal_rrec_deint_window #(
    parameter  int unsigned Lanes  = 16,
    parameter  int unsigned LlrW   = 6,
    parameter  int unsigned Slots  = 32,
    localparam int unsigned CountW = $clog2(Lanes + 1),
    localparam int unsigned HeldW  = $clog2(Slots + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                        push_valid,
    input logic [CountW-1:0]           push_count,
    input logic [ Lanes-1:0][LlrW-1:0] push_llr,

    input logic              pop_valid,
    input logic [CountW-1:0] pop_count,

    output logic [HeldW-1:0]           held,
    output logic [Lanes-1:0][LlrW-1:0] front
);

  logic [HeldW-1:0] held_q;
  logic [Slots-1:0][LlrW-1:0] llr_q;

  logic [HeldW-1:0] kept;
  logic [Slots-1:0][LlrW-1:0] shifted;
  logic [Slots-1:0][LlrW-1:0] appended;
  logic [Slots-1:0][LlrW-1:0] llr_next;
  logic update;

  // pop_valid can come late from a port, so it selects after the subtraction and the shift
  assign kept = pop_valid ? held_q - HeldW'(pop_count) : held_q;
  assign update = push_valid || (pop_valid && pop_count != '0);

  // drop the popped lanes, then place the pushed lanes after the kept ones
  assign shifted = pop_valid ? llr_q >> (LlrW * int'(pop_count)) : llr_q;
  assign appended = {{(Slots - Lanes) {LlrW'(0)}}, push_llr} << (LlrW * int'(kept));

  always_comb begin
    for (int l = 0; l < Slots; l++) begin
      llr_next[l] = (HeldW'(l) < kept) ? shifted[l] : appended[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (update) begin
      held_q <= kept + (push_valid ? HeldW'(push_count) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (update) begin
      llr_q <= llr_next;
    end
  end

  assign held  = held_q;
  assign front = llr_q[Lanes-1:0];

endmodule
