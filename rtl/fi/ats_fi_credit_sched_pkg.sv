// Egress credit scheduler definitions

package ats_fi_credit_sched_pkg;

  import ats_pkg::*;

  localparam int unsigned CNT = CREDIT_COUNT_WIDTH;

  // Deficit in cells, signed; a weight of w adds w << QUANTUM_SHIFT per round
  localparam int unsigned DEFICIT_WIDTH = 17;
  localparam int unsigned QUANTUM_SHIFT = 4;

  // Credit counts with room below zero, and rooms under a limit, signed
  localparam int USED_WIDTH = CNT + 2;
  localparam int ROOM_WIDTH = CELL_COUNT_WIDTH + 3;

  // Counts taken from the source, owned by the entry path
  typedef struct packed {
    logic [CNT-1:0]       req_total;
    logic [CNT-1:0]       seg_end;
    logic [CNT-1:0]       ret_total;
    logic [SEQ_WIDTH-1:0] next_seq;
  } credit_taken_t;

  // Grant state, owned by the grant path
  typedef struct packed {
    logic [CNT-1:0]                  grant_total;
    logic signed [DEFICIT_WIDTH-1:0] deficit;
    logic [CNT-1:0]                  ended_base;
  } credit_grant_state_t;

  function automatic logic fits_room(input logic [CNT-1:0] amount,
                                     input logic signed [ROOM_WIDTH-1:0] room);
    return $signed({3'b000, CELL_COUNT_WIDTH'(amount)}) <= room;
  endfunction

endpackage
