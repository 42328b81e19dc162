// PE buffer output port checker

module ats_pe_buffer_output_chk
  import ats_pkg::*;
#(
    parameter int HISTORY = BEATS_PER_CELL + 1,
    parameter int COUNT_WIDTH = 11
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic       [               1:0][BEATS_PER_CELL-1:0] slot_valid,
    // Entry 0 is the read start, which loads no slot
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [       HISTORY-1:0]                     hist_valid,
    input logic                                               hist_entry [HISTORY],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                               unload_now,
    input logic                                               unload_cell,
    input logic       [BEAT_INDEX_WIDTH-1:0]                   unload_beat,
    input logic                                               arb_chosen,
    input logic                                               arb_grant,
    input logic                                               arb_req,
    input logic       [               1:0]                     used,
    input logic                                               fill_cell,
    input logic       [               1:0]                     flight_count,
    input logic                                               beat_valid,
    // Only the framing bits are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input cell_beat_t                                         beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                               cell_ready,
    input logic                                               link_up,
    input logic                                               pick_valid,
    input logic                                               pick_mcast,
    input logic                                               pick_ready,
    input logic                                               req_valid,
    input logic                                               req_mcast,
    input logic                                               held_valid,
    input logic                                               held_mcast,
    input logic                                               held_ahead,
    input logic                                               deq_valid,
    input logic                                               deq_mcast,
    input logic                                               flight_mcast,
    input logic       [   NUM_CLASSES-1:0][   COUNT_WIDTH-1:0] uc_count,
    input logic       [               2:0]                     uc_held     [NUM_CLASSES],
    input logic       [   NUM_CLASSES-1:0]                     uc_ready
);

  // Each beat is in the prefetch before it leaves
  a_unload_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_now |-> slot_valid[unload_cell][unload_beat])
  else $error("pe_buffer_output: beat %0d of cell %0d left before it was read", unload_beat,
              unload_cell);

  for (genvar beat_index = 0; beat_index < BEATS_PER_CELL; beat_index++) begin : gen_slot
    a_load_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        hist_valid[beat_index+1] |-> !slot_valid[hist_entry[beat_index+1]][beat_index] ||
            (unload_now && unload_cell == hist_entry[beat_index+1] &&
             int'(unload_beat) == beat_index))
    else $error("pe_buffer_output: read overwrote beat %0d before it left", beat_index);
  end

  // A cell leaves as eight beats on consecutive cycles, started while the link has room
  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat.sop |-> cell_ready && link_up)
  else $error("pe_buffer_output: cell started while the link had no room");

  a_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat.eop |=> beat_valid && !beat.sop)
  else $error("pe_buffer_output: gap inside a cell");

  a_chosen_requested :
  assert property (@(posedge clk) disable iff (!rst_n) arb_chosen |-> arb_req)
  else $error("pe_buffer_output: chosen without a request");

  // Every grant belongs to a choice, and no more reads are chosen than
  // the prefetch has cells for
  a_grant_chosen :
  assert property (@(posedge clk) disable iff (!rst_n) arb_grant |-> flight_count != '0 || arb_chosen)
  else $error("pe_buffer_output: grant without a choice");

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(used[0]) + 32'(used[1]) + 32'(flight_count) <= 2)
  else $error("pe_buffer_output: %0d cells used and %0d reads in flight", used, flight_count);

  a_grant_cell_free :
  assert property (@(posedge clk) disable iff (!rst_n) arb_grant |-> !used[fill_cell])
  else $error("pe_buffer_output: read granted into a cell in use");

  // One pick waits for its cell at a time
  a_pick_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !pick_ready)
  else $error("pe_buffer_output: pick taken while another waits");

  // A multicast pick waits for the dequeue of every multicast cell held
  a_pick_mcast_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && pick_ready |-> !(req_valid && req_mcast) && !(deq_valid && deq_mcast) &&
          !(held_valid && held_mcast) && !flight_mcast)
  else $error("pe_buffer_output: pick taken while a multicast cell is held");

  // A multicast pick waits until the output holds no other cell before its read
  a_mcast_pick_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && pick_ready && pick_mcast |-> !req_valid && flight_count == '0 && !deq_valid &&
          !held_valid)
  else $error("pe_buffer_output: multicast pick taken while a cell waits for its read");

  // A waiting pick moves up as soon as the request slot is free, unless a
  // cell of its unicast queue is requested or in flight ahead of it
  a_pick_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_valid && (held_mcast || !held_ahead) && !req_valid |=> req_valid)
  else $error("pe_buffer_output: pick left waiting");

  // A class is shown ready exactly while its queue holds a cell that no
  // pick holds, with no cycle of delay
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : gen_class
    a_uc_ready_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        uc_ready[class_index] == (uc_count[class_index] > COUNT_WIDTH'(uc_held[class_index])))
    else $error("pe_buffer_output: class %0d ready is %b with %0d cells and %0d picks held",
                class_index, uc_ready[class_index], uc_count[class_index], uc_held[class_index]);
  end

endmodule
