module gal_host_check
  import gal_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      check_valid,
    input  gal_desc_t check_desc,
    output logic      result_valid,
    output logic      result_bad
);

  // the verdict is left free, with the checker's own two-cycle latency, because no property
  // depends on which descriptors are malformed
  (* anyseq *) logic free_bad;

  logic flags_valid_q;
  logic result_valid_q;
  logic unused_desc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_valid_q  <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      flags_valid_q  <= check_valid;
      result_valid_q <= flags_valid_q;
    end
  end

  assign unused_desc  = ^check_desc;
  assign result_valid = result_valid_q;
  assign result_bad   = free_bad;

endmodule
