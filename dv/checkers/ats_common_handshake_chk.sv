// Valid/ready handshake checker

module ats_common_handshake_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // Hold until taken
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("handshake: valid dropped before ready");

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("handshake: data changed before ready");

  // Known controls
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("handshake: valid is unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(ready))
  else $error("handshake: ready is unknown while valid");

endmodule
