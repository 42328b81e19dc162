// Plane link receiver checker

module ats_link_rx_chk
  import ats_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        cell_good,
    input logic                        rx_accept,
    input logic                        deliver_active_q,
    input logic [BEAT_INDEX_WIDTH-1:0] deliver_beat_q,
    input logic                        deliver_slot_q,
    input logic                        store_slot_q,
    input logic                        cell_r2
);

  // Cells arrive at least eight cycles apart, so deliveries never overlap
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_good && rx_accept |-> !deliver_active_q || deliver_beat_q == 3'd7)
  else $error("link_rx: a good cell while the last one is still being delivered");

  a_store_not_delivering :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_r2 && deliver_active_q |-> store_slot_q != deliver_slot_q)
  else $error("link_rx: beat stored into the slot being delivered");

endmodule
