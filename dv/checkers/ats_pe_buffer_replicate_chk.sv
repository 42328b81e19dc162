// PE multicast replication checker

module ats_pe_buffer_replicate_chk
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int QUEUE_DEPTH = 4,
    parameter int ENTRY_COUNT_WIDTH = 3,
    parameter int OUTPUT_INDEX_WIDTH = 2,
    parameter int LANES = 1,
    parameter int SLOTS = 20,
    parameter int USED_WIDTH = 5
) (
    input logic                                                                  clk,
    input logic                                                                  rst_n,
    input logic                                                                  enqueue,
    input logic [OUTPUT_INDEX_WIDTH-1:0]                                         enqueue_output,
    input logic [       CLASS_WIDTH-1:0]                                         enqueue_class,
    input logic [   PE_COPIES_WIDTH-1:0]                                         copies,
    input logic [         NUM_LINKS-1:0][NUM_CLASSES-1:0][ENTRY_COUNT_WIDTH-1:0] entries,
    input logic                                                                  lookup_rsp,
    input logic                                                                  rsp_wait,
    input logic [             LANES-1:0]                                         open,
    input logic [             LANES-1:0][      SLOTS-1:0]                        slot_used,
    input logic [             LANES-1:0]                                         close_push,
    input logic [             LANES-1:0]                                         close_room,
    input logic [             LANES-1:0]                                         lookup_push,
    input logic [             LANES-1:0]                                         lookup_room,
    input logic [             LANES-1:0][ USED_WIDTH-1:0]                        used
);

  // An entry goes only onto a queue with room, and names the copies it counts
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      enqueue |-> entries[enqueue_output][enqueue_class] < ENTRY_COUNT_WIDTH'(QUEUE_DEPTH))
  else $error("pe_replicate: entry onto full queue %0d class %0d", enqueue_output, enqueue_class);

  a_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      enqueue |-> copies != '0 && int'(copies) <= NUM_LINKS)
  else $error("pe_replicate: entry with %0d copies", copies);

  // Every lookup answer is taken
  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp |-> rsp_wait)
  else $error("pe_replicate: lookup answer with no segment waiting");

  // A first cell always finds a free segment slot in its lane
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n) open[lane] |-> !(&slot_used[lane]))
    else $error("pe_replicate: lane %0d opens a segment with every slot used", lane);

    // The count from admission keeps both queues from overflowing
    a_close_room :
    assert property (@(posedge clk) disable iff (!rst_n) close_push[lane] |-> close_room[lane])
    else $error("pe_replicate: lane %0d close queue full at a close", lane);

    a_lookup_room :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_push[lane] |-> lookup_room[lane])
    else $error("pe_replicate: lane %0d lookup queue full at a first cell", lane);

    a_used_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(used[lane]) <= SLOTS)
    else $error("pe_replicate: lane %0d counts %0d segments", lane, used[lane]);
  end

endmodule
