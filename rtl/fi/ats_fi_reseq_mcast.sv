// Resequencer multicast segment check

module ats_fi_reseq_mcast
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int EGRESS_CELLS = 2048,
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
  logic                                          timeout_flush;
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

  // Segments whose tail is overdue
  // Segments whose source is being flushed are closed the same way
  always_comb begin
    expired = '0;
    flushed = '0;
    for (int index = 0; index < NUM_PLANES; index++) begin
      expired[index] = open_q[index] && idle_q[index] >= mcast_timeout;
      flushed[index] = open_q[index] && flush_active && src_q[index] == flush_source;
    end
  end

  assign flush_open = flushed != '0;

  always_comb begin
    timeout_valid = 1'b0;
    timeout_plane = '0;
    timeout_flush = 1'b0;
    for (int index = NUM_PLANES - 1; index >= 0; index--) begin
      if (expired[index] || flushed[index]) begin
        timeout_valid = 1'b1;
        timeout_plane = PLANE_INDEX_WIDTH'(index);
        timeout_flush = flushed[index];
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
  reseq_release_t push_event;
  logic           event_q;
  reseq_release_t event_data_q;
  // The fill level is only watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(EGRESS_CELLS + NUM_PLANES + 2)-1:0] event_count;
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
  assign segment_timeout = push_timeout && !timeout_flush;

endmodule
