// PE multicast replication checker

module ats_pe_buffer_replicate_chk
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int QUEUE_DEPTH = 4,
    parameter int ENTRY_COUNT_WIDTH = 3,
    parameter int LANES = 1,
    parameter int LANE_SEGMENTS = 136,
    parameter int USED_WIDTH = 8,
    parameter int TAG_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_LINKS-1:0] members,
    input logic [CLASS_WIDTH-1:0] enqueue_class,
    input logic [PE_COPIES_WIDTH-1:0] copies,
    input logic [NUM_LINKS-1:0] refused,
    input logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][ENTRY_COUNT_WIDTH-1:0] entries,
    input logic lookup_rsp,
    input logic rsp_wait,
    input logic [LANES-1:0] open,
    input logic [LANES-1:0] close,
    input logic [LANES-1:0][TAG_WIDTH-1:0] close_tag,
    input logic [LANES-1:0][TAG_WIDTH-1:0] head_tag,
    input logic sweep,
    input logic [LANES-1:0] lookup_room,
    input logic [LANES-1:0] lane_room,
    input logic [LANES-1:0][USED_WIDTH-1:0] used,
    input logic [LANES-1:0][USED_WIDTH-1:0] ring_count,
    input logic [LANES-1:0][USED_WIDTH-1:0] answered,
    input logic enqueue_valid,
    input logic walk_push,
    input logic walk_room
);

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    // No admitted segment is dropped: after the sweep the store of every
    // lane always has room for a segment on each of its inputs, so the
    // allowance alone decides admission
    a_no_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !sweep |-> lane_room[lane])
    else $error("pe_replicate: lane %0d store short of room with %0d segments", lane, used[lane]);

    a_no_segment_in_sweep :
    assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !open[lane] && !close[lane])
    else $error("pe_replicate: lane %0d segment during the store sweep", lane);

    a_ring_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_count[lane] <= used[lane] && int'(used[lane]) <= LANE_SEGMENTS)
    else
      $error(
          "pe_replicate: lane %0d holds %0d segments, %0d counted",
          lane,
          ring_count[lane],
          used[lane]
      );

    a_answered_bound :
    assert property (@(posedge clk) disable iff (!rst_n) answered[lane] <= ring_count[lane])
    else
      $error("pe_replicate: lane %0d answered %0d of %0d", lane, answered[lane], ring_count[lane]);

    a_lookup_room :
    assert property (@(posedge clk) disable iff (!rst_n) open[lane] |-> lookup_room[lane])
    else $error("pe_replicate: lane %0d lookup queue full at a first cell", lane);

    // A segment closes on a tag that is taken and not yet given back
    a_close_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        close[lane] && !open[lane] |->
        ((int'(close_tag[lane]) - int'(head_tag[lane]) + LANE_SEGMENTS) % LANE_SEGMENTS) <
        int'(ring_count[lane]))
    else $error("pe_replicate: lane %0d closes tag %0d outside the ring", lane, close_tag[lane]);
  end

  // A segment that no output takes always finds room in the walk queue
  a_walk_room :
  assert property (@(posedge clk) disable iff (!rst_n) walk_push |-> walk_room)
  else $error("pe_replicate: walk queue full");

  // An entry goes only onto a queue with room, and counts its copies
  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_output
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        members[out] |-> entries[out][enqueue_class] < ENTRY_COUNT_WIDTH'(QUEUE_DEPTH))
    else $error("pe_replicate: entry onto full queue %0d class %0d", out, enqueue_class);

    a_member_or_refused :
    assert property (@(posedge clk) disable iff (!rst_n) !(members[out] && refused[out]))
    else $error("pe_replicate: output %0d both takes and refuses a copy", out);
  end

  a_copies :
  assert property (@(posedge clk) disable iff (!rst_n) members != '0 |-> int'(copies) == $countones(
      members
  ))
  else $error("pe_replicate: entry with %0d copies for %0d members", copies, $countones(members));

  a_enqueue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (members | refused) != '0 |-> enqueue_valid)
  else $error("pe_replicate: copies with no segment");

  // Every lookup answer is taken
  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp |-> rsp_wait)
  else $error("pe_replicate: lookup answer with no segment waiting");

endmodule
