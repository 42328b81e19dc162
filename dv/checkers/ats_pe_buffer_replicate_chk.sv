// PE multicast replication checker

module ats_pe_buffer_replicate_chk
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int QUEUE_DEPTH = 4,
    parameter int ENTRY_COUNT_WIDTH = 3,
    parameter int OUTPUT_INDEX_WIDTH = 2
) (
    input logic                                                                  clk,
    input logic                                                                  rst_n,
    input logic                                                                  enqueue,
    input logic [OUTPUT_INDEX_WIDTH-1:0]                                         enqueue_output,
    input logic [       CLASS_WIDTH-1:0]                                         enqueue_class,
    input logic [   PE_COPIES_WIDTH-1:0]                                         copies,
    input logic [         NUM_LINKS-1:0][NUM_CLASSES-1:0][ENTRY_COUNT_WIDTH-1:0] entries,
    input logic                                                                  lookup_rsp,
    input logic                                                                  rsp_wait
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

endmodule
