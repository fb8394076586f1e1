// Valid/ready stream rules: a raised valid stays until taken, the payload holds while stalled

module icn_handshake_sva #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid));

  valid_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid);

  payload_stable_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload));

  payload_known_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(payload));

endmodule
