// Spray plane read path

module ats_fi_spray_plane
  import ats_pkg::*;
  import ats_crc32_pkg::*;
#(
    parameter int PLANE = 0,
    parameter int IN_FLIGHT_DEPTH = 3,
    parameter int READ_PHASE = (PLANE + 1) % 8
) (
    input  logic          clk,
    input  logic          rst_n,
    // The frame cycle count is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t        frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          link_up,
    input  logic          cell_ready,
    input  logic          purge,
    input  logic          unicast_avail,
    input  spray_entry_t  unicast_entry,
    output logic          unicast_pop,
    input  logic          mcast_avail,
    input  spray_entry_t  mcast_entry,
    output logic          mcast_pop,
    output logic          read_valid,
    output cell_read_t    read,
    input  logic          beat_valid,
    input  cell_beat_t    beat,
    output logic          tx_beat_valid,
    output cell_beat_t    tx_beat,
    output logic          free_valid,
    output cell_read_t    free,
    output logic          discard_valid,
    output discard_note_t discard,
    output logic          cut_valid,
    output mcast_cut_t    cut,
    output logic          first_sent
);

  typedef struct packed {
    logic [CELL_PTR_WIDTH-1:0] cell_ptr;
    logic                      drop;
    header_stamp_t             stamp;
  } in_flight_t;

  localparam int IN_FLIGHT_WIDTH = $bits(in_flight_t);
  localparam int IN_FLIGHT_COUNT_WIDTH = $clog2(IN_FLIGHT_DEPTH + 1);

  logic                                     phase_slot;
  logic                                     may_start;
  // The multicast flag has already chosen the queue
  /* verilator lint_off UNUSEDSIGNAL */
  spray_entry_t                             start_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  in_flight_t                               start_flight;
  in_flight_t                               head_flight;
  logic                                     flight_in_ready;
  logic                                     flight_out_valid;
  logic         [      IN_FLIGHT_WIDTH-1:0] flight_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [IN_FLIGHT_COUNT_WIDTH-1:0] flight_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     beat_last;
  cell_header_t                             header;
  cell_beat_t                               merged_beat;
  cell_header_t                             stamp_column;
  logic                                     beat_send;
  logic                                     frame_last_data;
  logic                                     hold_valid_q;
  cell_beat_t                               hold_beat_q;
  logic                                     out_valid_q;
  cell_beat_t                               out_beat_q;
  logic                                     sending_q;
  logic                                     tx_beat_offer;

  // Start a cell in this plane's read slots: unicast first, multicast
  // otherwise. A purged plane starts reads only to time the release. A read
  // starts one data slot after the plane's phase slot, because its beat 0
  // comes four data slots later and the link takes beat 0 only in its ready
  // cycle, three data slots before the next phase slot.
  assign phase_slot = frame.data_slot && (frame.data_slot_index[2:0] == 3'(READ_PHASE));
  assign may_start = phase_slot && flight_in_ready && (purge || link_up);
  assign unicast_pop = may_start && unicast_avail;
  assign mcast_pop = may_start && !unicast_avail && mcast_avail;
  assign start_entry = unicast_avail ? unicast_entry : mcast_entry;

  assign read_valid = unicast_pop || mcast_pop;
  assign read.cell_ptr = start_entry.cell_ptr;

  // Name each discarded unicast cell to its destination
  assign discard_valid = purge && unicast_pop;
  assign discard.dst_fi = start_entry.dst_fi;
  assign discard.traffic_class = start_entry.traffic_class;
  assign discard.seq = start_entry.stamp.seq;

  // Name the first discarded cell of a multicast segment that was started on
  // the link. The rest of that segment, and a segment whose first cell is
  // discarded, reached no member, so they need no note.
  logic                 mcast_first;
  logic                 mcast_live_q;
  logic [SEQ_WIDTH-1:0] mcast_first_seq_q;

  assign mcast_first = mcast_entry.stamp.seg_len != '0;
  assign first_sent = mcast_pop && mcast_first && !purge;
  assign cut_valid = mcast_pop && purge && !mcast_first && mcast_live_q;
  assign cut.src_fi = '0;
  assign cut.traffic_class = mcast_entry.traffic_class;
  assign cut.plane = PLANE_ID_WIDTH'(PLANE);
  assign cut.seq_first = mcast_first_seq_q;
  assign cut.seq_cut = mcast_entry.stamp.seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcast_live_q      <= 1'b0;
      mcast_first_seq_q <= '0;
    end else begin
      if (mcast_pop && mcast_first) begin
        mcast_live_q      <= !purge;
        mcast_first_seq_q <= mcast_entry.stamp.seq;
      end else if (cut_valid) begin
        mcast_live_q <= 1'b0;
      end
    end
  end

  // Reads in flight, in order
  assign start_flight.cell_ptr = start_entry.cell_ptr;
  assign start_flight.drop = purge;
  assign start_flight.stamp = start_entry.stamp;

  ats_fifo_flop #(
      .WIDTH(IN_FLIGHT_WIDTH),
      .DEPTH(IN_FLIGHT_DEPTH)
  ) u_in_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid),
      .in_ready (flight_in_ready),
      .in_data  (start_flight),
      .out_valid(flight_out_valid),
      .out_ready(beat_valid && beat_last),
      .out_data (flight_out_data),
      .count    (flight_count)
  );

  assign head_flight = in_flight_t'(flight_out_data);
  assign beat_last   = beat.eop;

  // Stamp the header on beat 0 and fold the stamped fields into the CRC. The
  // stored CRC was formed with these fields zero, and the CRC is affine, so the
  // term of the stamped bits alone corrects it.
  always_comb begin
    stamp_column = '0;
    stamp_column.seq = head_flight.stamp.seq;
    stamp_column.epoch = head_flight.stamp.epoch;
    stamp_column.seg_len = head_flight.stamp.seg_len;
    header = cell_header_t'(beat.data[127:0]);
    header.seq = head_flight.stamp.seq;
    header.epoch = head_flight.stamp.epoch;
    header.seg_len = head_flight.stamp.seg_len;
    header.crc = header.crc ^ crc32_chunk_term(stamp_column, 0);
    merged_beat = beat;
    if (beat.sop) merged_beat.data[127:0] = header;
  end

  // Keep the beats of a dropped or purged cell off the link
  assign beat_send = beat_valid && flight_out_valid && !head_flight.drop;

  // Beats reach the link on consecutive cycles but for the control slot. A beat
  // read in the last data slot of a frame waits in the hold register through
  // the control slot, and every later beat of the cell then comes one data slot
  // later than it was read.
  assign frame_last_data = frame.data_slot && (frame.data_slot_index == 5'(DATA_SLOTS_PER_FRAME - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
      sending_q    <= 1'b0;
      free_valid   <= 1'b0;
    end else begin
      if (frame_last_data) begin
        hold_valid_q <= beat_send;
        out_valid_q  <= 1'b0;
      end else if (frame.control_slot) begin
        out_valid_q <= hold_valid_q;
      end else if (frame.data_slot) begin
        out_valid_q <= beat_send;
      end
      if (tx_beat_offer) sending_q <= tx_beat_valid;
      free_valid <= beat_valid && flight_out_valid && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_last_data && beat_valid) hold_beat_q <= merged_beat;
    if (frame.control_slot) out_beat_q <= hold_beat_q;
    else if (frame.data_slot && beat_valid) out_beat_q <= merged_beat;
    if (beat_valid && beat_last) free.cell_ptr <= head_flight.cell_ptr;
  end

  // Start a cell on the link only while it is ready, and send the rest of the
  // cell after a start. A cell refused at beat 0 is lost as if the link had
  // dropped it, and is released as usual.
  assign tx_beat_offer = out_valid_q && !frame.control_slot;
  assign tx_beat_valid = tx_beat_offer && (out_beat_q.sop ? (link_up && cell_ready) : sending_q);
  assign tx_beat = out_beat_q;

endmodule
