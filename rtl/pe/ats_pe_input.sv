// PE input link header check and elastic buffer

module ats_pe_input
  import ats_pkg::*;
#(
    parameter int NUM_LINKS  = 4,
    parameter int LINK_INDEX = 0
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // Only the slot flags and phase are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                                                  frame,
    /* verilator lint_on UNUSEDSIGNAL */
    // cell beats from the link receiver, with the CRC verdict on the last one
    input  logic                                                    link_input_beat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cell_beat_t                                              link_input_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                    link_input_cell_good,
    // route table and output link state
    input  pe_route_t     [            MAX_FI-1:0]                  route_input_table,
    input  logic          [         NUM_LINKS-1:0]                  link_input_up,
    input  logic                                                    link_input_session,
    // unicast queues at their dynamic threshold, and this link's multicast allowance
    input  logic          [         NUM_LINKS-1:0][NUM_CLASSES-1:0] buffer_input_uc_over,
    input  logic          [CREDIT_COUNT_WIDTH-1:0]                  allow_input_outstanding,
    input  logic                                                    buffer_input_mcast_room,
    // cell writes into the shared buffer
    output logic                                                    input_buffer_start_valid,
    output pe_cell_desc_t                                           input_buffer_start,
    output logic          [        BEAT_WIDTH-1:0]                  input_buffer_beat,
    output logic                                                    input_buffer_good,
    // events
    output logic                                                    input_cell_accepted,
    output logic                                                    input_header_drop,
    output logic                                                    input_down_drop,
    output logic                                                    input_elastic_drop,
    output logic                                                    input_uc_refused,
    output pe_cell_desc_t                                           input_refused_desc,
    output logic          [     SEG_LEN_WIDTH-1:0]                  input_mcast_charge,
    output logic                                                    input_mcast_reserve,
    output logic          [     SEG_LEN_WIDTH-1:0]                  input_mcast_release,
    output logic                                                    input_mcast_no_allowance,
    output logic                                                    input_mcast_room_drop
);

  localparam int SLOTS = 2;
  localparam int SLOT_WIDTH = $clog2(SLOTS);
  localparam int PHASES = 8;
  localparam int PHASE_WIDTH = $clog2(PHASES);
  localparam logic [PHASE_WIDTH-1:0] PHASE = PHASE_WIDTH'(LINK_INDEX % PHASES);
  localparam logic [4:0] LAST_DATA_SLOT = 5'(DATA_SLOTS_PER_FRAME - 1);
  localparam logic [BEAT_INDEX_WIDTH-1:0] LAST_BEAT = BEAT_INDEX_WIDTH'(BEATS_PER_CELL - 1);
  localparam int ADDR_WIDTH = SLOT_WIDTH + BEAT_INDEX_WIDTH;
  localparam int OUTPUT_INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;

  // The check reads the type, class, destination and segment fields only
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  pe_route_t route;
  logic [MAX_LINKS-1:0] up_all;
  logic session;
  logic sop;
  logic uc_take;
  logic dest_in_range;
  logic link_in_range;
  logic uc_good;
  logic out_up;
  logic slot_free;

  // Multicast segment state
  logic mc_cell;
  logic mc_open_q;
  logic mc_drop_q;
  logic [SEG_LEN_WIDTH-1:0] mc_count_q;
  logic [SEG_LEN_WIDTH-1:0] mc_len_q;
  logic [SEG_LEN_WIDTH-1:0] mc_kept_q;
  logic mc_close;
  logic mc_abort;
  logic [SEG_LEN_WIDTH-1:0] mc_len_now;
  logic [SEG_LEN_WIDTH-1:0] mc_kept_now;
  logic [GROUP_WIDTH-1:0] mc_group_q;
  logic [CLASS_WIDTH-1:0] mc_class_q;
  logic close_pending_q;
  logic close_now;
  logic [GROUP_WIDTH-1:0] close_group_q;
  logic [CLASS_WIDTH-1:0] close_class_q;
  logic mc_start;
  logic mc_cut;
  logic mc_covered;
  logic mc_allowed;
  logic mc_admit;
  logic mc_continue;
  logic mc_stray;
  logic mc_seg_last;
  logic mc_keep;
  logic [SEG_LEN_WIDTH-1:0] mc_count_next;
  pe_cell_desc_t cell_desc;

  // Arrival side
  logic arrive_keep_q;
  logic arrive_down_q;
  logic [BEAT_INDEX_WIDTH-1:0] arrive_beat_q;
  logic [SLOT_WIDTH-1:0] wr_slot_q;
  logic [SLOTS-1:0] slot_used_q;
  logic [SLOTS-1:0] slot_good_q;
  logic good_q;
  pe_cell_desc_t slot_desc_q[SLOTS];
  logic keep_sop;
  logic write_beat;

  // Departure side
  logic [SLOT_WIDTH-1:0] rd_slot_q;
  logic [SLOT_WIDTH-1:0] read_slot_q;
  logic read_active_q;
  logic [BEAT_INDEX_WIDTH-1:0] read_beat_q;
  logic phase_next;
  logic start_now;
  logic marker_now;
  logic refuse_now;
  logic take_q;
  logic start_valid_q;
  logic refused_q;
  pe_cell_desc_t start_desc_q;
  logic read_beat;
  logic [BEAT_INDEX_WIDTH-1:0] read_index;

  // Header check on beat 0
  assign header = cell_header_t'(link_input_beat.data[CHUNK_WIDTH-1:0]);
  assign sop = link_input_beat_valid && link_input_beat.sop;
  assign route = route_input_table[header.dest[FI_ID_WIDTH-1:0]];
  assign dest_in_range = (header.dest[DEST_WIDTH-1:FI_ID_WIDTH] == '0);
  assign link_in_range = (int'(route.out_link) < NUM_LINKS);
  assign uc_good = (header.cell_type == CELL_UNICAST) && dest_in_range && route.valid &&
      link_in_range;
  assign up_all = MAX_LINKS'(link_input_up);
  assign session = link_input_session;
  assign out_up = link_in_range && up_all[route.out_link];
  assign uc_take = sop && uc_good && out_up;
  assign slot_free = !slot_used_q[wr_slot_q];

  // Multicast: a segment opens at its first cell only when the allowance
  // covers it whole, and every later cell follows the open segment. A first
  // cell that meets an open segment closes that one and is dropped with its
  // own segment, because cells in between were lost.
  assign mc_cell = sop && (header.cell_type == CELL_MCAST);
  assign mc_start = mc_cell && header.seg_start;
  assign mc_cut = mc_start && (mc_open_q || close_pending_q);
  assign mc_covered = mc_start && !mc_cut && session && (header.seg_len != '0) &&
      (CREDIT_COUNT_WIDTH'(header.seg_len) <= allow_input_outstanding);
  assign mc_allowed = mc_covered && buffer_input_mcast_room;
  assign mc_admit = mc_allowed && slot_free;
  assign mc_continue = mc_cell && !header.seg_start && mc_open_q;
  assign mc_stray = mc_cell && !header.seg_start && !mc_open_q && !mc_drop_q;
  assign mc_keep = (mc_admit || mc_continue) && slot_free;
  assign mc_count_next = mc_start ? SEG_LEN_WIDTH'(1) : mc_count_q + 1'b1;
  assign mc_seg_last = header.seg_end || (mc_count_next == (mc_start ? header.seg_len : mc_len_q));

  assign keep_sop = (uc_take && slot_free) || mc_keep;
  assign write_beat = keep_sop || (link_input_beat_valid && !link_input_beat.sop && arrive_keep_q);

  // Close an open segment when its link leaves its session, when a new
  // segment cuts it, or when its last cell finds no slot
  assign close_now = mc_open_q && ((!mc_cell && !session) || mc_cut ||
                                   (mc_continue && !slot_free && mc_seg_last));

  always_comb begin
    cell_desc = '0;
    if (header.cell_type == CELL_MCAST) begin
      cell_desc.mcast = 1'b1;
      cell_desc.traffic_class = mc_start ? header.traffic_class : mc_class_q;
      cell_desc.out_link = LINK_ID_WIDTH'(LINK_INDEX);
      cell_desc.seg_first = mc_start;
      cell_desc.seg_last = mc_seg_last;
      cell_desc.group = mc_start ? header.dest[GROUP_WIDTH-1:0] : mc_group_q;
    end else begin
      cell_desc.traffic_class = header.traffic_class;
      cell_desc.out_link = route.out_link;
    end
  end

  assign input_cell_accepted = keep_sop;
  assign input_header_drop = (sop && header.cell_type != CELL_MCAST && !uc_good) || mc_stray ||
      mc_cut;

  // A cell for an output that is not UP is dropped at beat 0, but counts
  // only once its last beat shows a good CRC, because the check applies to
  // good cells
  assign input_down_drop = link_input_beat_valid && link_input_beat.eop && arrive_down_q &&
      link_input_cell_good;
  assign input_elastic_drop = (uc_take && !slot_free) ||
      ((mc_allowed || mc_continue) && !slot_free);

  // Allowance is used as the FI counts it: a first cell takes its whole
  // segment, so a later cell lost on the link costs nothing. A lost first
  // cell is settled from the FI's sent count. The allowance of an admitted
  // segment is held until it closes, and what its kept cells did not use
  // then goes back.
  assign mc_close = (mc_admit || mc_continue) && mc_seg_last;
  assign mc_abort = mc_open_q && ((!mc_cell && !session) || mc_cut);
  assign mc_len_now = mc_admit ? header.seg_len : mc_len_q;
  assign mc_kept_now = (mc_admit ? '0 : mc_kept_q) + SEG_LEN_WIDTH'(mc_keep);
  assign input_mcast_charge = mc_start ? header.seg_len : '0;
  assign input_mcast_reserve = mc_admit;
  assign input_mcast_release = mc_close ? mc_len_now - mc_kept_now :
      (mc_abort ? mc_len_q - mc_kept_q : '0);
  assign input_mcast_no_allowance = mc_start && !mc_cut && !mc_covered;
  assign input_mcast_room_drop = mc_covered && !buffer_input_mcast_room;

  // Segment state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_open_q <= 1'b0;
      mc_drop_q <= 1'b0;
      mc_count_q <= '0;
      mc_len_q <= '0;
      mc_kept_q <= '0;
      mc_group_q <= '0;
      mc_class_q <= '0;
      close_pending_q <= 1'b0;
      close_group_q <= '0;
      close_class_q <= '0;
    end else begin
      if (mc_admit || mc_continue || mc_abort) begin
        mc_kept_q <= (mc_close || mc_abort) ? '0 : mc_kept_now;
      end
      if (mc_cell) begin
        mc_count_q <= mc_count_next;
        if (mc_start) begin
          mc_len_q   <= header.seg_len;
          mc_group_q <= header.dest[GROUP_WIDTH-1:0];
          mc_class_q <= header.traffic_class;
        end
        if (mc_admit) begin
          mc_open_q <= !mc_seg_last;
          mc_drop_q <= 1'b0;
        end else if (mc_start) begin
          mc_open_q <= 1'b0;
          mc_drop_q <= !mc_seg_last;
        end else if (mc_seg_last) begin
          mc_open_q <= 1'b0;
          mc_drop_q <= 1'b0;
        end
      end else if (!session && (mc_open_q || mc_drop_q)) begin
        mc_open_q <= 1'b0;
        mc_drop_q <= 1'b0;
      end
      if (close_now || marker_now) close_pending_q <= close_now;
      if (close_now) begin
        close_group_q <= mc_group_q;
        close_class_q <= mc_class_q;
      end
    end
  end

  // Arrival: the eight beats of a cell, with at most a one-cycle gap at the control slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_keep_q <= 1'b0;
      arrive_down_q <= 1'b0;
      arrive_beat_q <= '0;
      wr_slot_q <= '0;
    end else begin
      if (link_input_beat_valid) begin
        arrive_keep_q <= link_input_beat.sop ? keep_sop : arrive_keep_q;
        arrive_down_q <= link_input_beat.sop ? (uc_good && !out_up) : arrive_down_q;
        arrive_beat_q <= link_input_beat.sop ? BEAT_INDEX_WIDTH'(1) : arrive_beat_q + 1'b1;
      end
      if (write_beat && (keep_sop ? '0 : arrive_beat_q) == LAST_BEAT) begin
        wr_slot_q <= wr_slot_q + 1'b1;
      end
    end
  end

  // Departure: a cell starts at this input's phase slot once its beat 0 is
  // in. Phase slots are eight or nine cycles apart, so a start never meets
  // the previous read before its last beat.
  assign phase_next = frame.control_slot ? (PHASE == '0) :
      (frame.data_slot_index != LAST_DATA_SLOT &&
       (frame.data_slot_index[PHASE_WIDTH-1:0] + 1'b1) == PHASE);
  assign start_now = phase_next && slot_used_q[rd_slot_q];

  // A close marker holds no slot and starts only in a phase slot that no
  // stored cell can take. A cell stored in the same cycle could not start
  // there either, because its beat 0 is read one cycle after the start.
  assign marker_now = phase_next && !slot_used_q[rd_slot_q] && close_pending_q;

  // A unicast cell whose queue is at its dynamic threshold is refused at its start
  assign refuse_now = !slot_desc_q[rd_slot_q].mcast &&
      buffer_input_uc_over[slot_desc_q[rd_slot_q].out_link[OUTPUT_INDEX_WIDTH-1:0]]
          [slot_desc_q[rd_slot_q].traffic_class];

  // Slot state: used from its sop until its read starts. The verdict
  // lands with the last beat, at least one cycle before the read of that
  // beat, because a read starts no earlier than two cycles after the sop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q <= '0;
      slot_good_q <= '0;
      for (int slot = 0; slot < SLOTS; slot++) slot_desc_q[slot] <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic fill;
        logic drain;
        logic verdict;
        fill = keep_sop && (int'(wr_slot_q) == slot);
        drain = take_q && (int'(read_slot_q) == slot);
        verdict = write_beat && link_input_beat.eop && (int'(wr_slot_q) == slot);
        if (fill || drain) slot_used_q[slot] <= fill;
        if (verdict) slot_good_q[slot] <= link_input_cell_good;
        if (fill) slot_desc_q[slot] <= cell_desc;
      end
    end
  end

  // Read sequence; beat b of a start in cycle t leaves in cycle t + 1 + b
  assign read_beat  = take_q || read_active_q;
  assign read_index = take_q ? '0 : read_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      start_valid_q <= 1'b0;
      refused_q <= 1'b0;
      start_desc_q <= '0;
      rd_slot_q <= '0;
      read_slot_q <= '0;
      read_active_q <= 1'b0;
      read_beat_q <= '0;
    end else begin
      if (start_now || take_q) take_q <= start_now;
      if (start_now || marker_now || start_valid_q || refused_q) begin
        start_valid_q <= (start_now && !refuse_now) || marker_now;
        refused_q <= start_now && refuse_now;
      end
      if (start_now) begin
        start_desc_q <= slot_desc_q[rd_slot_q];
        read_slot_q  <= rd_slot_q;
        rd_slot_q    <= rd_slot_q + 1'b1;
      end else if (marker_now) begin
        start_desc_q <= '{
            mcast: 1'b1,
            traffic_class: close_class_q,
            out_link: LINK_ID_WIDTH'(LINK_INDEX),
            seg_first: 1'b0,
            seg_last: 1'b1,
            close_only: 1'b1,
            group: close_group_q
        };
      end
      if (read_beat) begin
        read_active_q <= (read_index != LAST_BEAT);
        read_beat_q   <= read_index + 1'b1;
      end
    end
  end

  // Verdict beside the last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_q <= 1'b0;
    end else begin
      if (read_beat && read_index == LAST_BEAT) good_q <= slot_good_q[read_slot_q];
    end
  end

  assign input_buffer_good = good_q;

  // Elastic storage, two cells
  ats_ram_1r1w #(
      .DATA_WIDTH(BEAT_WIDTH),
      .DEPTH     (SLOTS * BEATS_PER_CELL)
  ) u_elastic (
      .clk    (clk),
      .rd_en  (read_beat),
      .rd_addr(ADDR_WIDTH'({read_slot_q, read_index})),
      .rd_data(input_buffer_beat),
      .wr_en  (write_beat),
      .wr_addr(ADDR_WIDTH'({wr_slot_q, keep_sop ? BEAT_INDEX_WIDTH'(0) : arrive_beat_q})),
      .wr_data(link_input_beat.data)
  );

  assign input_buffer_start_valid = start_valid_q;
  assign input_buffer_start = start_desc_q;
  assign input_uc_refused = refused_q;
  assign input_refused_desc = start_desc_q;

endmodule
