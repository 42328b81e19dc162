// PE input link checker

module ats_pe_input_chk
  import ats_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              beat_valid,
    // Only the framing bits are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input cell_beat_t                        beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              arrive_keep,
    input logic       [BEAT_INDEX_WIDTH-1:0] arrive_beat,
    input logic                              start_now,
    input logic                              read_active,
    input logic       [BEAT_INDEX_WIDTH-1:0] read_beat,
    input logic                              elastic_drop
);

  // The link delivers whole cells on consecutive cycles
  a_whole_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat.eop |=> beat_valid && !beat.sop)
  else $error("pe_input: cell from the link cut short");

  a_kept_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat.sop && arrive_keep |-> arrive_beat != '0)
  else $error("pe_input: beat without a cell start");

  // A start never meets the read of the previous cell before its last beat
  a_start_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_now |-> !read_active || read_beat == BEAT_INDEX_WIDTH'(BEATS_PER_CELL - 1))
  else $error("pe_input: start during a read");

  // Two cells of elastic storage cover a peer that keeps its own phase
  a_no_elastic_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !elastic_drop)
  else $error("pe_input: elastic buffer overflow");

endmodule
