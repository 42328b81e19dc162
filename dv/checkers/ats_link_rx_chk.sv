// Plane link receiver checker

module ats_link_rx_chk
  import ats_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        cell_r2,
    input logic [BEAT_INDEX_WIDTH-1:0] beat_r2,
    input logic                        cut_r2,
    input logic                        fill_now,
    input logic                        pass_now,
    input logic                        out_open_q,
    input logic [BEAT_INDEX_WIDTH-1:0] out_beat_q,
    input logic                        deliver_q
);

  a_fill_or_pass :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_now && pass_now))
  else $error("link_rx: a filler and a received beat in one cycle");

  a_fill_open :
  assert property (@(posedge clk) disable iff (!rst_n) fill_now |-> out_open_q && out_beat_q != '0)
  else $error("link_rx: filler beat outside an open cell");

  a_pass_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_now && beat_r2 != '0 |-> out_open_q && out_beat_q == beat_r2)
  else $error("link_rx: beat %0d passed where beat %0d was due", beat_r2, out_beat_q);

  a_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) pass_now && beat_r2 == '0 |-> !out_open_q)
  else $error("link_rx: a cell started before the last one ended");

  a_deliver_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver_q && cell_r2 && beat_r2 != '0 && !cut_r2 |-> out_open_q)
  else $error("link_rx: beat of a delivered cell with no open cell");

  // A filler run ends within seven beats
  a_fill_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) fill_now |-> ##[1:7] !out_open_q)
  else $error("link_rx: filler run longer than a cell");

endmodule
