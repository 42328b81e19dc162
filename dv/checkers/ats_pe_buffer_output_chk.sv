// PE buffer output port checker

module ats_pe_buffer_output_chk
  import ats_pkg::*;
#(
    parameter int HISTORY = BEATS_PER_CELL + 1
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
    input logic                                               arb_grant,
    input logic                                               arb_req,
    input logic                                               beat_valid,
    // Only the framing bits are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input cell_beat_t                                         beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                               cell_ready,
    input logic                                               link_up,
    input logic                                               pick_ready,
    input logic                                               deq_valid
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

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) arb_grant |-> arb_req)
  else $error("pe_buffer_output: grant without a request");

  // A pick waits for the dequeue of the previous one
  a_pick_after_deq :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> !pick_ready)
  else $error("pe_buffer_output: pick taken during a dequeue");

endmodule
