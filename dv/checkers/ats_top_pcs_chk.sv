// Plane link transmit checker

module ats_top_pcs_chk
  import ats_pkg::*;
#(
    parameter int PHASE = 0
) (
    input logic      clk,
    input logic      rst_n,
    input pcs_beat_t beat
);

  logic [1:0] reset_sync_q;
  logic [5:0] frame_cycle_q;
  logic control_slot;
  logic [3:0] cell_beat_q;
  logic [31:0] cell_crc_q;
  logic [31:0] cell_crc_field_q;
  logic [31:0] cell_crc_next;
  logic cell_beat;
  logic cell_start;
  logic header_ok;
  logic ends_ok;
  logic ends_inside;
  logic segment_closed;
  logic [255:0] crc_beat;

  function automatic logic [31:0] crc_bytes(logic [31:0] crc, logic [255:0] data);
    for (int i = 0; i < 32; i++) begin
      crc ^= {24'h0, data[8*i+:8]};
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return crc;
  endfunction

  // Judge the ports in reset only after one clock edge with rst_n low,
  // since a random start state reaches the flops behind them at that edge
  logic reset_seen_q = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen_q <= 1'b1;

  // Track the chip's reset and its 33-cycle frame, whose cycle 0 is the
  // first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_sync_q <= '0;
    else reset_sync_q <= {reset_sync_q[0], 1'b1};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_cycle_q <= '0;
    else if (!reset_sync_q[1]) frame_cycle_q <= '0;
    else frame_cycle_q <= (frame_cycle_q == 6'd32) ? 6'd0 : frame_cycle_q + 6'd1;
  end

  assign control_slot = (frame_cycle_q == 6'd32);
  assign cell_beat = beat.valid && !beat.control;
  assign cell_start = cell_beat && beat.sop;

  // Header fields of a starting cell, by bit position
  always_comb begin
    header_ok = (beat.data[1:0] == 2'd1 || beat.data[1:0] == 2'd2) &&
        beat.data[52:49] >= 4'd1 && beat.data[52:49] <= 4'd15 && beat.data[55:53] <= 3'd4 &&
        beat.data[95:88] == '0;
    ends_ok = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (k >= int'(beat.data[55:53])) begin
        if (beat.data[56+8*k+:8] != '0) ends_ok = 1'b0;
      end else begin
        if (beat.data[56+8*k+:4] > 4'd14) ends_ok = 1'b0;
        if (k > 0 && beat.data[56+8*k+:4] <= beat.data[56+8*(k-1)+:4]) ends_ok = 1'b0;
      end
    end

    // The last end lies inside the chunks that hold data, and a segment's
    // last cell ends on its last chunk
    ends_inside = 1'b1;
    segment_closed = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (k + 1 == int'(beat.data[55:53])) begin
        if (beat.data[56+8*k+:4] >= beat.data[52:49]) ends_inside = 1'b0;
        if (beat.data[40] && beat.data[56+8*k+:4] + 4'd1 != beat.data[52:49]) segment_closed = 1'b0;
      end
    end
    if (beat.data[40] && beat.data[55:53] == '0) segment_closed = 1'b0;
  end

  // Running cell CRC, with the header CRC field taken as zero
  always_comb begin
    crc_beat = beat.data;
    if (beat.sop) crc_beat[127:96] = '0;
    cell_crc_next = crc_bytes(beat.sop ? 32'hFFFF_FFFF : cell_crc_q, crc_beat);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_beat_q <= '0;
      cell_crc_q <= '0;
      cell_crc_field_q <= '0;
    end else if (cell_beat) begin
      cell_beat_q <= (beat.sop ? 4'd1 : cell_beat_q + 4'd1) & 4'd7;
      cell_crc_q  <= cell_crc_next;
      if (beat.sop) cell_crc_field_q <= beat.data[127:96];
    end else if (!beat.valid && !control_slot) begin
      cell_beat_q <= '0;
    end
  end

  // Framing bits
  a_sop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) beat.sop |-> beat.valid)
  else $error("pcs: sop without valid");

  a_control_sop :
  assert property (@(posedge clk) disable iff (!rst_n) beat.valid && beat.control |-> beat.sop)
  else $error("pcs: control beat without sop");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(beat.valid))
  else $error("pcs: valid unknown");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) beat.valid |-> !$isunknown(
      {beat.control, beat.sop, beat.data}
  ))
  else $error("pcs: beat has unknown bits");

  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen_q && !reset_sync_q[1] |-> !beat.valid)
  else $error("pcs: beat sent during reset");

  // Slots
  a_control_slot :
  assert property (@(posedge clk) disable iff (!rst_n) control_slot && beat.valid |-> beat.control)
  else $error("pcs: cell beat in the control slot");

  a_cell_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_start |-> !control_slot && frame_cycle_q[2:0] == 3'(PHASE % 8))
  else $error("pcs: cell starts in data slot %0d, phase is %0d", $sampled(frame_cycle_q), PHASE);

  // A started cell takes every data slot until its eighth beat. A link that
  // leaves UP stops sending and so cuts it, which the far end counts.
  a_cell_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_beat_q != 0 && !control_slot && beat.valid |-> cell_beat && !beat.sop)
  else $error("pcs: cell broken at beat %0d", $sampled(cell_beat_q));

  a_cell_starts :
  assert property (@(posedge clk) disable iff (!rst_n) cell_beat_q == 0 && cell_beat |-> beat.sop)
  else $error("pcs: cell beat outside a cell");

  // Contents
  a_control_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat.valid && beat.control |->
      beat.data[255:224] == ~crc_bytes(
      32'hFFFF_FFFF, {32'h0, beat.data[223:0]}
  ))
  else $error("pcs: control beat CRC wrong");

  a_header :
  assert property (@(posedge clk) disable iff (!rst_n) cell_start |-> header_ok && ends_ok)
  else $error("pcs: bad cell header %h", $sampled(beat.data[127:0]));

  a_ends_inside :
  assert property (@(posedge clk) disable iff (!rst_n) cell_start |-> ends_inside)
  else
    $error(
        "pcs: last packet end past the %0d chunks of the cell, header %h",
        $sampled(
            beat.data[52:49]
        ),
        $sampled(
            beat.data[127:0]
        )
    );

  a_segment_closed :
  assert property (@(posedge clk) disable iff (!rst_n) cell_start |-> segment_closed)
  else
    $error(
        "pcs: last cell of a segment does not end a packet on its last chunk, header %h",
        $sampled(
            beat.data[127:0]
        )
    );

  a_cell_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_beat && cell_beat_q == 4'd7 |-> ~cell_crc_next == cell_crc_field_q)
  else $error("pcs: cell CRC wrong");

  // Cover points
  c_cell :
  cover property (@(posedge clk) disable iff (!rst_n) cell_start);
  c_control_extra :
  cover property (@(posedge clk) disable iff (!rst_n) !control_slot && beat.valid && beat.control);
  c_cell_cut :
  cover property (@(posedge clk) disable iff (!rst_n)
      cell_beat_q != 0 && !control_slot && !beat.valid);

  c_cell_paused :
  cover property (@(posedge clk) disable iff (!rst_n) control_slot && cell_beat_q != 0);

endmodule
