// Plane link received entry queue checker

module ats_link_rx_control_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] count_q,
    input logic [2:0] kept,
    input logic [2:0] offered,
    input logic [2:0] dropped,
    input logic       pop
);

  localparam logic [3:0] DEPTH = 4'd8;

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= DEPTH)
  else $error("link_rx_control: entry queue count %0d", count_q);

  a_kept_fits :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(kept) + count_q <= DEPTH)
  else $error("link_rx_control: kept %0d entries at count %0d", kept, count_q);

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      dropped != '0 |-> 4'(kept) + count_q == DEPTH)
  else $error("link_rx_control: dropped entries with room left");

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) kept + dropped == offered)
  else $error("link_rx_control: kept plus dropped differs from offered");

  a_pop_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop == (count_q != '0))
  else $error("link_rx_control: queue not drained one per cycle");

endmodule
