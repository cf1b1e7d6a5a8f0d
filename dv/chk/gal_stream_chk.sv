module gal_stream_chk #(
    parameter int unsigned Width = 1,
    parameter bit CheckReset = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [Width-1:0] data
);

  // held transfer
  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("%m: valid dropped before ready");

  data_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("%m: data changed while valid and not ready");

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid) && !$isunknown(ready))
  else $error("%m: valid or ready unknown");

  data_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(data))
  else $error("%m: data unknown while valid");

  // quiet in reset, from the first clock edge on because the asynchronous reset has no edge
  // to act on when rst_n is already low at time zero
  if (CheckReset) begin : g_reset
    logic started_q = 1'b0;

    always @(posedge clk) started_q <= 1'b1;

    valid_in_reset :
    assert property (@(posedge clk) started_q && !rst_n |-> !valid)
    else $error("%m: valid high during reset");
  end

endmodule
