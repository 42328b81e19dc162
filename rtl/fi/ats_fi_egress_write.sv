// Egress cell write

module ats_fi_egress_write
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [FI_ID_WIDTH-1:0] node_id,
    input logic                   ready,

    // Good cells from every plane link
    input logic       [NUM_PLANES-1:0] link_egress_beat_valid,
    input cell_beat_t [NUM_PLANES-1:0] link_egress_beat,

    // Allocation, answered in the same cycle
    output logic                     alloc_valid,
    input  logic                     alloc_ok,
    input  logic [CELL_ID_WIDTH-1:0] alloc_cell,
    input  logic                     mcast_full,

    // Slice writes, beat b of a cell decided in cycle s written in s + 1 + b
    output logic [BEATS_PER_CELL-1:0]                    slice_wr_en,
    output logic [BEATS_PER_CELL-1:0][CELL_ID_WIDTH-1:0] slice_wr_cell,
    output logic [BEATS_PER_CELL-1:0][   BEAT_WIDTH-1:0] slice_wr_data,

    // Written cell, one cycle after the decision
    output logic        written_valid,
    output reseq_cell_t written_cell,
    output cell_meta_t  written_meta,

    // Unicast credit ends at the write or at a drop
    output logic        credit_end_valid,
    output credit_end_t credit_end,

    output logic cell_dropped
);

  localparam int PLANE_INDEX_WIDTH = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;
  localparam int BEAT_STORE_WIDTH = $bits(cell_beat_t);
  localparam int STAGE_COUNT_WIDTH = $clog2(STAGE_DEPTH + 1);

  typedef struct packed {
    logic                         valid;
    logic                         write;
    logic [PLANE_INDEX_WIDTH-1:0] plane;
    logic [CELL_ID_WIDTH-1:0]     cell_id;
  } track_t;

  // The staging always has room, which the bound checker watches
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [       NUM_PLANES-1:0]                        stage_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [       NUM_PLANES-1:0]                        stage_out_valid;
  logic         [       NUM_PLANES-1:0]                        stage_pop;
  cell_beat_t   [       NUM_PLANES-1:0]                        stage_head;
  // Fill levels and input ready are watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [       NUM_PLANES-1:0][STAGE_COUNT_WIDTH-1:0] stage_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic         [                  2:0]                        slot_q;
  logic         [PLANE_INDEX_WIDTH-1:0]                        slot_plane;
  logic                                                        slot_active;
  logic                                                        head_sop;
  // The CRC was checked by the link, and the segment length is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t                                                header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                        start;
  logic                                                        identity_ok;
  logic                                                        malformed;
  logic                                                        room;
  logic                                                        write;
  track_t                                                      track_now;
  track_t       [   BEATS_PER_CELL-1:1]                        track_q;
  track_t       [   BEATS_PER_CELL-1:0]                        track;

  // Staging: a plane's beats wait at most eight cycles for its write slot
  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : gen_stage
    ats_fifo_flop #(
        .WIDTH(BEAT_STORE_WIDTH),
        .DEPTH(STAGE_DEPTH)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (link_egress_beat_valid[plane]),
        .in_ready (stage_in_ready[plane]),
        .in_data  (link_egress_beat[plane]),
        .out_valid(stage_out_valid[plane]),
        .out_ready(stage_pop[plane]),
        .out_data (stage_head[plane]),
        .count    (stage_count[plane])
    );
  end

  // Write slots: plane p may start a cell in cycles p mod 8. The slot counter
  // runs on every cycle, so it has no enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  assign slot_plane = PLANE_INDEX_WIDTH'(slot_q);
  assign slot_active = (32'(slot_q) < NUM_PLANES);
  assign head_sop = stage_head[slot_plane].sop;
  assign header = cell_header_t'(stage_head[slot_plane].data[CHUNK_WIDTH-1:0]);
  assign start = slot_active && stage_out_valid[slot_plane] && head_sop;

  // Header checks: identity decides whether the cell is kept at all, the
  // boundary fields whether reassembly can use it
  always_comb begin
    logic is_end;
    logic ascending;
    logic [CHUNK_INDEX_WIDTH-1:0] last_end;
    last_end = '0;
    for (int index = 0; index < MAX_PACKET_ENDS; index++) begin
      if (3'(index) < header.num_ends) last_end = header.ends[index].last_chunk;
    end
    identity_ok = (header.cell_type == CELL_UNICAST || header.cell_type == CELL_MCAST) &&
        (32'(header.src_fi) < NUM_FI) &&
        (header.cell_type == CELL_MCAST || header.dest == DEST_WIDTH'(node_id));
    ascending = 1'b1;
    for (int index = 1; index < MAX_PACKET_ENDS; index++) begin
      if (3'(index) < header.num_ends &&
          header.ends[index].last_chunk <= header.ends[index-1].last_chunk) begin
        ascending = 1'b0;
      end
    end
    is_end = header.num_ends != '0 && last_end == header.num_chunks - 1'b1;
    // A cell whose last chunk ends no packet must be full, and a segment ends
    // at a packet end
    malformed = header.num_chunks == '0 || header.num_ends > 3'(MAX_PACKET_ENDS) || !ascending ||
        (header.num_ends != '0 && last_end >= header.num_chunks) ||
        (!is_end && header.num_chunks != CHUNK_INDEX_WIDTH'(PAYLOAD_CHUNKS)) ||
        (!is_end && header.seg_end);
  end

  // Allocate, unless the cell is dropped
  assign alloc_valid = start && ready && identity_ok &&
      !(header.cell_type == CELL_MCAST && mcast_full);
  assign room = alloc_ok;
  assign write = alloc_valid && room;

  assign track_now = '{valid: start, write: write, plane: slot_plane, cell_id: alloc_cell};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= '0;
    end else begin
      if (track_now.valid || track_q != '0) track_q <= {track_q[BEATS_PER_CELL-2:1], track_now};
    end
  end

  assign track = {track_q, track_now};

  // Pop beat b of each cell in flight, one plane per stage
  always_comb begin
    stage_pop = '0;
    for (int beat = 0; beat < BEATS_PER_CELL; beat++) begin
      if (track[beat].valid) stage_pop[track[beat].plane] = 1'b1;
    end
  end

  // Register the slice writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_wr_en   <= '0;
      slice_wr_cell <= '0;
    end else begin
      for (int beat = 0; beat < BEATS_PER_CELL; beat++) begin
        slice_wr_en[beat] <= track[beat].valid && track[beat].write;
        if (track[beat].valid) slice_wr_cell[beat] <= track[beat].cell_id;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int beat = 0; beat < BEATS_PER_CELL; beat++) begin
      if (track[beat].valid) slice_wr_data[beat] <= stage_head[track[beat].plane].data;
    end
  end

  // Tell the resequencer and the counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid    <= 1'b0;
      written_cell     <= '0;
      written_meta     <= '0;
      credit_end_valid <= 1'b0;
      credit_end       <= '0;
      cell_dropped     <= 1'b0;
    end else begin
      if (write || written_valid) written_valid <= write;
      if (write) begin
        written_cell <= '{
            cell_id: alloc_cell,
            plane: PLANE_ID_WIDTH'(slot_plane),
            mcast: header.cell_type == CELL_MCAST,
            src_fi: header.src_fi,
            traffic_class: header.traffic_class,
            seq: header.seq,
            epoch: header.epoch,
            seg_start: header.seg_start,
            seg_end: header.seg_end
        };
        written_meta <= '{
            malformed: malformed,
            mcast: header.cell_type == CELL_MCAST,
            src_fi: header.src_fi,
            src_port: header.src_port,
            traffic_class: header.traffic_class,
            seg_start: header.seg_start,
            seg_end: header.seg_end,
            cont: header.cont,
            num_chunks: header.num_chunks,
            num_ends: header.num_ends,
            ends: header.ends
        };
      end
      // A unicast cell of this node ends its credit when written or dropped
      if (start || credit_end_valid) begin
        credit_end_valid <= start && ready && identity_ok && header.cell_type == CELL_UNICAST;
      end
      if (start) credit_end <= '{src_fi: header.src_fi, traffic_class: header.traffic_class};
      if (start || cell_dropped) cell_dropped <= start && !write;
    end
  end

endmodule
