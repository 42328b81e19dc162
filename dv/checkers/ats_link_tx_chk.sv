// Plane link transmitter checker

module ats_link_tx_chk
  import ats_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input link_state_e       state,
    input logic              transmit_on,
    input logic              tx_cell_ready,
    input logic              intake_take,
    input logic              elastic_full,
    input logic        [2:0] elastic_count_q,
    input logic              head_valid,
    input logic              head_sop,
    input logic              send_start,
    input logic              send_abort,
    input logic              head_drop,
    input logic              send_active_q,
    input logic              plan_phase_slot,
    input logic              plan_control_slot,
    input logic        [2:0] queue_count_q,
    input logic        [2:0] queue_take
);

  // With an obedient producer a beat waits at most two cycles, so the
  // elastic buffer never holds more than two beats and no cell is cut.
  // Beats taken in the cycle the lock is lost stay until the link leaves UP
  // a cycle later, so the bound is checked only after a transmitting cycle.
  bit producer_test;

  initial producer_test = $test$plusargs("link_producer_test");

  a_elastic_bound :
  assert property (@(posedge clk) disable iff (!rst_n || producer_test)
      $past(transmit_on) |-> elastic_count_q <= 3'd2)
  else $error("link_tx: elastic buffer holds %0d beats", elastic_count_q);

  a_no_abort :
  assert property (@(posedge clk) disable iff (!rst_n || producer_test)
      state == LINK_UP && transmit_on && $past(transmit_on) && !plan_control_slot |->
      !send_abort && !head_drop)
  else $error("link_tx: cell beat missing while a cell is sent");

  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) intake_take |-> !elastic_full)
  else $error("link_tx: beat written into a full elastic buffer");

  a_start_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_start |-> head_valid && head_sop && plan_phase_slot && !send_active_q)
  else $error("link_tx: cell started off its phase slot or during another");

  a_ready_up :
  assert property (@(posedge clk) disable iff (!rst_n) tx_cell_ready |-> state == LINK_UP)
  else $error("link_tx: tx_cell_ready while not UP");

  a_empty_when_not_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != LINK_UP |=> elastic_count_q == '0 && !send_active_q)
  else $error("link_tx: beats kept after the link left UP");

  // Entry queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= 3'd4)
  else $error("link_tx: entry queue count %0d", queue_count_q);

  a_take_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_take <= queue_count_q)
  else $error("link_tx: took %0d of %0d entries", queue_take, queue_count_q);

endmodule
