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

    // Sources whose cells are taken, and the source being flushed
    input logic [     NUM_FI-1:0] source_open,
    input logic                   flush_active,
    input logic [FI_ID_WIDTH-1:0] flush_source,

    // Cell beats of every plane link, and the cell check with each last beat
    input logic       [NUM_PLANES-1:0] link_egress_beat_valid,
    input cell_beat_t [NUM_PLANES-1:0] link_egress_beat,
    input logic       [NUM_PLANES-1:0] link_egress_cell_good,

    // Allocation, answered in the same cycle. A plane that holds a spare cell
    // reuses it instead.
    output logic                     alloc_start,
    output logic                     alloc_valid,
    output logic                     alloc_spare_valid,
    output logic [CELL_ID_WIDTH-1:0] alloc_spare_cell,
    input  logic                     alloc_ok,
    input  logic [CELL_ID_WIDTH-1:0] alloc_cell,
    input  logic                     mcast_full,

    // Slice writes, beat b of a cell decided in cycle s written in s + 1 + b
    output logic [BEATS_PER_CELL-1:0]                    slice_wr_en,
    output logic [BEATS_PER_CELL-1:0][CELL_ID_WIDTH-1:0] slice_wr_cell,
    output logic [BEATS_PER_CELL-1:0][   BEAT_WIDTH-1:0] slice_wr_data,

    // Checked cell, one cycle after its last beat left the staging
    output logic        written_valid,
    output reseq_cell_t written_cell,
    output cell_meta_t  written_meta,

    // Unicast credit ends of checked cells, written or dropped
    output logic        credit_end_valid,
    output credit_end_t credit_end,

    output logic                   cell_dropped,
    output logic                   quiet_drop,
    output logic                   mcast_room_drop,
    output logic [CLASS_WIDTH-1:0] mcast_room_class
);

  localparam int PLANE_INDEX_WIDTH = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;
  localparam int STAGE_COUNT_WIDTH = $clog2(STAGE_DEPTH + 1);

  typedef struct packed {
    logic       good;
    cell_beat_t beat;
  } stage_beat_t;

  typedef struct packed {
    logic                         valid;
    logic                         write;
    logic                         unicast_end;
    logic                         kept;
    logic                         mcast_full_drop;
    logic [PLANE_INDEX_WIDTH-1:0] plane;
    logic [CELL_ID_WIDTH-1:0]     cell_id;
    reseq_cell_t                  info;
    cell_meta_t                   meta;
  } track_t;

  // The staging always has room, which the bound checker watches
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [       NUM_PLANES-1:0]                        stage_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [       NUM_PLANES-1:0]                        stage_out_valid;
  logic         [       NUM_PLANES-1:0]                        stage_pop;
  stage_beat_t  [       NUM_PLANES-1:0]                        stage_in;
  stage_beat_t  [       NUM_PLANES-1:0]                        stage_head;
  logic         [       NUM_PLANES-1:0][STAGE_COUNT_WIDTH-1:0] stage_count;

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
  logic                                                        write;
  logic                                                        identity_keep;
  track_t                                                      track_now;
  track_t       [   BEATS_PER_CELL-1:1]                        track_q;
  track_t       [   BEATS_PER_CELL-1:0]                        track;
  logic                                                        track_busy;
  track_t                                                      last;
  logic                                                        last_good;
  logic                                                        last_blocked;
  logic                                                        last_taken;
  logic         [       NUM_PLANES-1:0]                        spare_valid_q;
  logic         [       NUM_PLANES-1:0][    CELL_ID_WIDTH-1:0] spare_cell_q;

  // Staging: a plane's beats wait for its write slot
  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : gen_stage
    assign stage_in[plane] = '{
            good: link_egress_cell_good[plane],
            beat: link_egress_beat[plane]
        };

    ats_fifo_flop #(
        .WIDTH($bits(stage_beat_t)),
        .DEPTH(STAGE_DEPTH)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (link_egress_beat_valid[plane]),
        .in_ready (stage_in_ready[plane]),
        .in_data  (stage_in[plane]),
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
  assign head_sop = stage_head[slot_plane].beat.sop;
  assign header = cell_header_t'(stage_head[slot_plane].beat.data[CHUNK_WIDTH-1:0]);

  // Start a cell only once its second beat is staged too. A cell may pause for
  // one cycle at the control slot, and this keeps every later beat ahead of
  // its pop.
  assign start = slot_active && stage_out_valid[slot_plane] && head_sop &&
      stage_count[slot_plane] >= STAGE_COUNT_WIDTH'(2);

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

  // Allocate, unless the cell is dropped. The reads give way whenever the
  // slot's plane has a beat staged, which keeps the staging's read of the
  // header off the read grants.
  assign alloc_start = slot_active && stage_out_valid[slot_plane] && ready;
  assign identity_keep = start && ready && identity_ok;
  assign alloc_valid = identity_keep && !(header.cell_type == CELL_MCAST && mcast_full);
  assign alloc_spare_valid = spare_valid_q[slot_plane];
  assign alloc_spare_cell = spare_cell_q[slot_plane];
  assign write = alloc_valid && alloc_ok;

  always_comb begin
    track_now = '{
        valid: start,
        write: write,
        unicast_end: identity_keep && header.cell_type == CELL_UNICAST,
        kept: identity_keep,
        mcast_full_drop: identity_keep && header.cell_type == CELL_MCAST && mcast_full,
        plane: slot_plane,
        cell_id: alloc_cell,
        info: '{
            cell_id: alloc_cell,
            plane: PLANE_ID_WIDTH'(slot_plane),
            mcast: header.cell_type == CELL_MCAST,
            src_fi: header.src_fi,
            traffic_class: header.traffic_class,
            seq: header.seq,
            epoch: header.epoch,
            seg_start: header.seg_start,
            seg_end: header.seg_end
        },
        meta: '{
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
        }
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= '0;
    end else begin
      if (track_now.valid || track_busy) track_q <= {track_q[BEATS_PER_CELL-2:1], track_now};
    end
  end

  assign track = {track_q, track_now};

  always_comb begin
    track_busy = 1'b0;
    for (int beat = 1; beat < BEATS_PER_CELL; beat++) track_busy = track_busy || track_q[beat].valid;
  end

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
      if (track[beat].valid) slice_wr_data[beat] <= stage_head[track[beat].plane].beat.data;
    end
  end

  // Last beat: the check decides whether the cell is linked
  assign last = track[BEATS_PER_CELL-1];
  assign last_good = stage_head[last.plane].good;

  // A cell of a source that is closed or being flushed is dropped at its last
  // beat, with no credit end, and its room becomes the plane's spare
  always_comb begin
    last_blocked = flush_active && last.info.src_fi == flush_source;
    for (int source = 0; source < NUM_FI; source++) begin
      if (last.info.src_fi == FI_ID_WIDTH'(source) && !source_open[source]) last_blocked = 1'b1;
    end
  end

  assign last_taken = last_good && !last_blocked;

  // Keep a failed cell's room as the plane's spare, which its next cell
  // reuses. The room never goes back to the free lists, so a failed cell
  // needs no free port, and the spare's bank is the one its next write takes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= '0;
      spare_cell_q  <= '0;
    end else begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (write && slot_plane == PLANE_INDEX_WIDTH'(plane)) begin
          spare_valid_q[plane] <= 1'b0;
        end
        if (last.valid && last.write && !last_taken && last.plane == PLANE_INDEX_WIDTH'(plane)) begin
          spare_valid_q[plane] <= 1'b1;
          spare_cell_q[plane]  <= last.cell_id;
        end
      end
    end
  end

  // Tell the resequencer and the counters once the cell is checked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid    <= 1'b0;
      written_cell     <= '0;
      written_meta     <= '0;
      credit_end_valid <= 1'b0;
      credit_end       <= '0;
      cell_dropped     <= 1'b0;
      quiet_drop       <= 1'b0;
      mcast_room_drop  <= 1'b0;
      mcast_room_class <= '0;
    end else begin
      if (last.valid || written_valid) written_valid <= last.valid && last.write && last_taken;
      if (last.valid && last.write && last_taken) written_cell <= last.info;
      // Clear the header store's copy between cells, so that synthesis keeps
      // its flops apart from the cell's. The store's write data pins are a
      // heavy load, and the cell's multicast flag also starts the tail read.
      if (last.valid || written_valid) begin
        written_meta <= (last.valid && last.write && last_taken) ? last.meta : '0;
      end
      if (last.valid || credit_end_valid) begin
        credit_end_valid <= last.valid && last.unicast_end && last_taken;
      end
      if (last.valid) begin
        credit_end <= '{src_fi: last.info.src_fi, traffic_class: last.info.traffic_class};
      end
      if (last.valid || cell_dropped) cell_dropped <= last.valid && last_taken && !last.write;
      if (last.valid || quiet_drop) quiet_drop <= last.valid && last.kept && last_good && last_blocked;
      if (last.valid || mcast_room_drop) begin
        mcast_room_drop <= last.valid && last.mcast_full_drop && last_taken;
      end
      if (last.valid) mcast_room_class <= last.info.traffic_class;
    end
  end

endmodule
