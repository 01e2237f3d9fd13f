// Valid/ready rules for one stream: a raised valid holds with its payload until taken.
module rpa_handshake_chk #(
    parameter int unsigned Width = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [Width-1:0] payload
);

  valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid);

  payload_holds :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload));

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid));

  payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(payload));

endmodule
