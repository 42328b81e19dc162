// Resequencer multicast segment check

module ats_fi_reseq_mcast
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int EGRESS_CELLS = 4096,
    parameter int PLANE_INDEX_WIDTH = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [TIMER_WIDTH-1:0] mcast_timeout,

    // Multicast cells written into the egress buffer
    input logic        cell_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input reseq_cell_t in_cell,
    /* verilator lint_on UNUSEDSIGNAL */

    // Events in plane order, at most one per cycle
    output logic           event_valid,
    input  logic           event_ready,
    output reseq_release_t event_cell,

    // Segments cut at a dead plane of their source
    input logic       cut_valid,
    input mcast_cut_t cut,

    // Flush of a source: its open segments are broken, and its epoch is
    // forgotten when the flush ends
    input  logic                   flush_active,
    input  logic                   flush_done,
    input  logic [FI_ID_WIDTH-1:0] flush_source,
    output logic                   flush_open,

    output logic epoch_drop,
    output logic segment_timeout
);

  localparam int FI_INDEX_WIDTH = (NUM_FI > 1) ? $clog2(NUM_FI) : 1;

  // Context per plane
  logic [       NUM_PLANES-1:0]                  open_q;
  logic [       NUM_PLANES-1:0][  SEQ_WIDTH-1:0] expect_q;
  logic [       NUM_PLANES-1:0][FI_ID_WIDTH-1:0] src_q;
  logic [       NUM_PLANES-1:0][CLASS_WIDTH-1:0] class_q;
  logic [       NUM_PLANES-1:0][  SEQ_WIDTH-1:0] first_q;
  logic [       NUM_PLANES-1:0][TIMER_WIDTH-1:0] idle_q;

  // Latest epoch per source
  logic [           NUM_FI-1:0]                  epoch_valid_q;
  logic [           NUM_FI-1:0][EPOCH_WIDTH-1:0] epoch_q;

  logic [PLANE_INDEX_WIDTH-1:0]                  plane;
  logic [   FI_INDEX_WIDTH-1:0]                  src;
  logic [      EPOCH_WIDTH-1:0]                  epoch_diff;
  logic                                          older;
  logic                                          newer;
  logic                                          in_segment;
  logic                                          accept;
  logic                                          drop;
  logic                                          gap;
  logic [       NUM_PLANES-1:0]                  expired;
  logic [       NUM_PLANES-1:0]                  flushed;
  logic [       NUM_PLANES-1:0]                  named;
  logic                                          timeout_flush;
  logic                                          timeout_named;
  logic                                          timeout_valid;
  logic [PLANE_INDEX_WIDTH-1:0]                  timeout_plane;
  logic                                          push;
  logic                                          push_timeout;
  logic                                          fifo_ready;

  assign plane = PLANE_INDEX_WIDTH'(in_cell.plane);
  assign src = FI_INDEX_WIDTH'(in_cell.src_fi);

  // Epoch check: one or two ahead is newer, three ahead is one behind
  assign epoch_diff = in_cell.epoch - epoch_q[src];
  assign older = epoch_valid_q[src] && epoch_diff == 2'd3;
  assign newer = !epoch_valid_q[src] || epoch_diff == 2'd1 || epoch_diff == 2'd2;

  // Segment check
  assign in_segment = open_q[plane] && in_cell.seq == expect_q[plane] &&
      in_cell.src_fi == src_q[plane] && in_cell.traffic_class == class_q[plane];
  assign accept = !older && (in_cell.seg_start || in_segment);
  assign drop = !accept;
  assign gap = open_q[plane] && (in_cell.seg_start || drop);

  // Cut notes, one per plane, the latest replacing the last
  logic [       NUM_PLANES-1:0]                  note_valid_q;
  logic [       NUM_PLANES-1:0][FI_ID_WIDTH-1:0] note_src_q;
  logic [       NUM_PLANES-1:0][CLASS_WIDTH-1:0] note_class_q;
  logic [       NUM_PLANES-1:0][  SEQ_WIDTH-1:0] note_first_q;
  logic [       NUM_PLANES-1:0][  SEQ_WIDTH-1:0] note_span_q;
  logic [       NUM_PLANES-1:0][TIMER_WIDTH-1:0] note_age_q;
  logic                                          cut_taken;
  logic [PLANE_INDEX_WIDTH-1:0]                  cut_plane;
  logic [      TIMER_WIDTH-1:0]                  cut_idle;

  assign cut_plane = PLANE_INDEX_WIDTH'(cut.plane);
  assign cut_taken = cut_valid && !(flush_active && cut.src_fi == flush_source) &&
      32'(cut.plane) < NUM_PLANES;
  assign cut_idle = mcast_timeout >> 3;

  // Segments whose tail is overdue, whose source is being flushed, or that a
  // cut note names. A named segment is broken once it waits for the first
  // number discarded. It is also broken when it has waited an eighth of the
  // timeout for an earlier number of the cut, because the cells in flight
  // when the link failed were most likely lost with it.
  always_comb begin
    expired = '0;
    flushed = '0;
    named   = '0;
    for (int index = 0; index < NUM_PLANES; index++) begin
      logic [SEQ_WIDTH-1:0] offset;
      offset = expect_q[index] - note_first_q[index];
      expired[index] = open_q[index] && idle_q[index] >= mcast_timeout;
      flushed[index] = open_q[index] && flush_active && src_q[index] == flush_source;
      named[index] = open_q[index] && note_valid_q[index] &&
          src_q[index] == note_src_q[index] && class_q[index] == note_class_q[index] &&
          first_q[index] == note_first_q[index] && offset <= note_span_q[index] &&
          (offset == note_span_q[index] || idle_q[index] >= cut_idle);
    end
  end

  assign flush_open = flushed != '0;

  always_comb begin
    timeout_valid = 1'b0;
    timeout_plane = '0;
    timeout_flush = 1'b0;
    timeout_named = 1'b0;
    for (int index = NUM_PLANES - 1; index >= 0; index--) begin
      if (expired[index] || flushed[index] || named[index]) begin
        timeout_valid = 1'b1;
        timeout_plane = PLANE_INDEX_WIDTH'(index);
        timeout_flush = flushed[index];
        timeout_named = named[index] && !expired[index];
      end
    end
  end

  // A cell always goes into the event FIFO. A timeout waits for a cycle
  // without a cell, and a cell of the same plane supersedes it.
  assign push = cell_valid;
  assign push_timeout = !cell_valid && timeout_valid && fifo_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= '0;
      expect_q <= '0;
      src_q    <= '0;
      class_q  <= '0;
      first_q  <= '0;
      idle_q   <= '0;
    end else begin
      for (int index = 0; index < NUM_PLANES; index++) begin
        if (open_q[index] && !(cell_valid && plane == PLANE_INDEX_WIDTH'(index)) &&
            idle_q[index] != '1) begin
          idle_q[index] <= idle_q[index] + 1'b1;
        end
      end
      if (cell_valid) begin
        idle_q[plane] <= '0;
        if (accept) begin
          open_q[plane]   <= !in_cell.seg_end;
          expect_q[plane] <= in_cell.seq + 1'b1;
          src_q[plane]    <= in_cell.src_fi;
          class_q[plane]  <= in_cell.traffic_class;
          if (in_cell.seg_start) first_q[plane] <= in_cell.seq;
        end else begin
          open_q[plane] <= 1'b0;
        end
      end else if (push_timeout) begin
        open_q[timeout_plane] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_valid_q <= '0;
      note_src_q   <= '0;
      note_class_q <= '0;
      note_first_q <= '0;
      note_span_q  <= '0;
      note_age_q   <= '0;
    end else begin
      for (int index = 0; index < NUM_PLANES; index++) begin
        if (cut_taken && cut_plane == PLANE_INDEX_WIDTH'(index)) begin
          note_valid_q[index] <= 1'b1;
          note_src_q[index]   <= cut.src_fi;
          note_class_q[index] <= cut.traffic_class;
          note_first_q[index] <= cut.seq_first;
          note_span_q[index]  <= cut.seq_cut - cut.seq_first;
          note_age_q[index]   <= '0;
        end else if (note_valid_q[index]) begin
          if (note_age_q[index] >= mcast_timeout ||
              (push_timeout && timeout_plane == PLANE_INDEX_WIDTH'(index)) ||
              (flush_active && note_src_q[index] == flush_source)) begin
            note_valid_q[index] <= 1'b0;
          end
          if (note_age_q[index] != '1) note_age_q[index] <= note_age_q[index] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_valid_q <= '0;
      epoch_q       <= '0;
    end else begin
      if (cell_valid && newer) begin
        epoch_valid_q[src] <= 1'b1;
        epoch_q[src]       <= in_cell.epoch;
      end
      if (flush_done) epoch_valid_q[FI_INDEX_WIDTH'(flush_source)] <= 1'b0;
    end
  end

  // Events wait for reassembly in a FIFO deep enough for a cell event per
  // buffer cell and a timeout per plane
  reseq_release_t                                             push_event;
  logic                                                       event_q;
  reseq_release_t                                             event_data_q;
  // The fill level is only watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [$clog2(EGRESS_CELLS + NUM_PLANES + 2)-1:0] event_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    push_event = '0;
    if (cell_valid) begin
      push_event.has_cell = 1'b1;
      push_event.cell_id  = in_cell.cell_id;
      push_event.index    = FLOW_WIDTH'(plane);
      push_event.gap      = gap;
      push_event.drop     = drop;
    end else begin
      push_event.index = FLOW_WIDTH'(timeout_plane);
      push_event.gap   = 1'b1;
    end
    push_event.mcast = 1'b1;
  end

  // Events are registered before the FIFO, which holds one more for it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q      <= 1'b0;
      event_data_q <= '0;
    end else begin
      if (push || push_timeout || event_q) event_q <= push || push_timeout;
      if (push || push_timeout) event_data_q <= push_event;
    end
  end

  ats_fifo_ram #(
      .WIDTH($bits(reseq_release_t)),
      .DEPTH(EGRESS_CELLS + NUM_PLANES + 1)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_q),
      .in_ready (fifo_ready),
      .in_data  (event_data_q),
      .out_valid(event_valid),
      .out_ready(event_ready),
      .out_data (event_cell),
      .count    (event_count)
  );

  assign epoch_drop = cell_valid && older;
  assign segment_timeout = push_timeout && !timeout_flush && !timeout_named;

endmodule
