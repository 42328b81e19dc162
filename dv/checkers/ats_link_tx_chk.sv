// Plane link transmitter checker

module ats_link_tx_chk
  import ats_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input link_state_e                        state,
    input logic                               in_valid_i1,
    input logic                               in_slot_i1,
    input logic        [BEAT_INDEX_WIDTH-1:0] in_beat_i1,
    input logic        [                 1:0] full_q,
    input logic                               send_active_q,
    input logic                               send_start,
    input logic                               send_slot_q,
    input logic        [                 2:0] queue_count_q,
    input logic        [                 2:0] queue_take
);

  // Slots
  a_write_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_i1 && in_beat_i1 != 3'd7 && state == LINK_UP |-> !full_q[in_slot_i1])
  else $error("link_tx: beat written into a full slot");

  a_start_full :
  assert property (@(posedge clk) disable iff (!rst_n) send_start |-> full_q[send_slot_q])
  else $error("link_tx: send started from an empty slot");

  a_no_start_while_sending :
  assert property (@(posedge clk) disable iff (!rst_n) send_start |-> !send_active_q)
  else $error("link_tx: send started during a send");

  a_empty_when_not_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != LINK_UP |=> full_q == '0 && !send_active_q)
  else $error("link_tx: cells kept after the link left UP");

  // Entry queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= 3'd4)
  else $error("link_tx: entry queue count %0d", queue_count_q);

  a_take_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_take <= queue_count_q)
  else $error("link_tx: took %0d of %0d entries", queue_take, queue_count_q);

endmodule
