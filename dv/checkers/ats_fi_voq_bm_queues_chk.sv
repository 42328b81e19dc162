// VOQ linked-list checker

module ats_fi_voq_bm_queues_chk #(
    parameter int SUBLISTS = 2,
    parameter int SUB_BITS = 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 d1_valid,
    input logic                                 d1_stale,
    input logic [               SUB_BITS-1:0]   d1_turn,
    input logic [ats_pkg::SEG_LEN_WIDTH-1:0]    d1_left,
    input logic                                 deq_valid,
    input logic [               SUBLISTS-1:0]   restart_write,
    input logic                                 restart_same_queue
);

  import ats_pkg::*;

  // Every head belongs to a segment with cells left
  a_head_left :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid |-> d1_left != '0)
  else $error("voq_bm queues: head of a segment with no cells left");

  // A restart entry is never written in the cycle a dequeue that takes it
  // reads it, so the read it skips is never the one used
  logic [SUBLISTS-1:0] restart_skipped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_skipped_q <= '0;
    end else begin
      restart_skipped_q <= (deq_valid && restart_same_queue) ? restart_write : '0;
    end
  end

  a_restart_not_skipped :
  assert property (@(posedge clk) disable iff (!rst_n)
      d1_valid && d1_stale |-> !restart_skipped_q[d1_turn])
  else $error("voq_bm queues: restart of sub-list %0d written as a dequeue read it", d1_turn);

  // Count the dequeues that take a restart entry, for the tests
  int restarts_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restarts_taken <= 0;
    end else if (d1_valid && d1_stale) begin
      restarts_taken <= restarts_taken + 1;
    end
  end

  // Both sub-lists start from restarts
  c_restart_turn :
  cover property (@(posedge clk) disable iff (!rst_n) d1_valid && d1_stale && d1_turn != '0);

endmodule
