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
    input logic                              elastic_drop,
    input logic                              close_now,
    input logic                              close_pending,
    input logic                              marker_now
);

  logic in_cell_q;
  logic gap_seen_q;
  logic [BEAT_INDEX_WIDTH-1:0] count_q;

  // Track the cell the link is delivering
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cell_q  <= 1'b0;
      gap_seen_q <= 1'b0;
      count_q    <= '0;
    end else begin
      if (beat_valid || in_cell_q) gap_seen_q <= !beat_valid || (gap_seen_q && !beat.sop);
      if (beat_valid) begin
        in_cell_q <= !beat.eop;
        count_q   <= beat.sop ? BEAT_INDEX_WIDTH'(1) : count_q + 1'b1;
      end
    end
  end

  // Cells are eight beats with at most one gap cycle, where the sender's control slot fell
  a_one_gap :
  assert property (@(posedge clk) disable iff (!rst_n) in_cell_q && !beat_valid |-> !gap_seen_q)
  else $error("pe_input: second gap inside a cell");

  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n) in_cell_q && beat_valid |-> !beat.sop)
  else $error("pe_input: new cell before the last one ended");

  a_eight_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat.sop |-> beat.eop == (count_q == BEAT_INDEX_WIDTH'(BEATS_PER_CELL - 1)))
  else $error("pe_input: cell of the wrong length");

  a_kept_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat.sop && arrive_keep |-> arrive_beat != '0)
  else $error("pe_input: beat without a cell start");

  // A start never meets the read of the previous cell before its last beat
  a_start_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_now |-> !read_active || read_beat == BEAT_INDEX_WIDTH'(BEATS_PER_CELL - 1))
  else $error("pe_input: start during a read");

  // A segment closes only once its input has sent the marker of the one before
  a_one_close :
  assert property (@(posedge clk) disable iff (!rst_n) close_now |-> !close_pending)
  else $error("pe_input: segment closed while a close marker waits");

  // A close marker takes only a phase slot that no stored cell takes
  a_marker_alone :
  assert property (@(posedge clk) disable iff (!rst_n) marker_now |-> !start_now)
  else $error("pe_input: close marker beside a cell start");

  // Two cells of elastic storage cover a peer that keeps its own phase
  a_no_elastic_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !elastic_drop)
  else $error("pe_input: elastic buffer overflow");

endmodule
