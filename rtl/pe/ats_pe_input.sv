// PE input link header check and elastic buffer

module ats_pe_input
  import ats_pkg::*;
#(
    parameter int NUM_LINKS  = 4,
    parameter int LINK_INDEX = 0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Only the slot flags and phase are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                         frame,
    /* verilator lint_on UNUSEDSIGNAL */
    // cell beats from the link receiver, with the CRC verdict on the last one
    input  logic                           link_input_beat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cell_beat_t                     link_input_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           link_input_cell_good,
    // route table and output link state
    input  pe_route_t     [    MAX_FI-1:0] route_input_table,
    input  logic          [ NUM_LINKS-1:0] link_input_up,
    // cell writes into the shared buffer
    output logic                           input_buffer_start_valid,
    output pe_cell_desc_t                  input_buffer_start,
    output logic          [BEAT_WIDTH-1:0] input_buffer_beat,
    output logic                           input_buffer_good,
    // events
    output logic                           input_cell_accepted,
    output logic                           input_header_drop,
    output logic                           input_down_drop,
    output logic                           input_elastic_drop
);

  localparam int SLOTS = 2;
  localparam int SLOT_WIDTH = $clog2(SLOTS);
  localparam int PHASES = 8;
  localparam int PHASE_WIDTH = $clog2(PHASES);
  localparam logic [PHASE_WIDTH-1:0] PHASE = PHASE_WIDTH'(LINK_INDEX % PHASES);
  localparam logic [4:0] LAST_DATA_SLOT = 5'(DATA_SLOTS_PER_FRAME - 1);
  localparam logic [BEAT_INDEX_WIDTH-1:0] LAST_BEAT = BEAT_INDEX_WIDTH'(BEATS_PER_CELL - 1);
  localparam int ADDR_WIDTH = SLOT_WIDTH + BEAT_INDEX_WIDTH;

  // The check reads the type, class and destination only
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  pe_route_t route;
  logic [MAX_LINKS-1:0] up_all;
  logic dest_in_range;
  logic link_in_range;
  logic header_good;
  logic out_up;
  logic slot_free;

  // Arrival side
  logic arrive_keep_q;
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
  logic start_valid_q;
  pe_cell_desc_t start_desc_q;
  logic read_beat;
  logic [BEAT_INDEX_WIDTH-1:0] read_index;

  // Header check on beat 0
  assign header = cell_header_t'(link_input_beat.data[CHUNK_WIDTH-1:0]);
  assign route = route_input_table[header.dest[FI_ID_WIDTH-1:0]];
  assign dest_in_range = (header.dest[DEST_WIDTH-1:FI_ID_WIDTH] == '0);
  assign link_in_range = (int'(route.out_link) < NUM_LINKS);
  assign header_good = (header.cell_type == CELL_UNICAST) && dest_in_range && route.valid &&
      link_in_range;
  assign up_all = MAX_LINKS'(link_input_up);
  assign out_up = link_in_range && up_all[route.out_link];
  assign slot_free = !slot_used_q[wr_slot_q];

  assign keep_sop = link_input_beat_valid && link_input_beat.sop && header_good && out_up &&
      slot_free;
  assign write_beat = keep_sop || (link_input_beat_valid && !link_input_beat.sop && arrive_keep_q);

  assign input_cell_accepted = keep_sop;
  assign input_header_drop = link_input_beat_valid && link_input_beat.sop && !header_good;
  assign input_down_drop = link_input_beat_valid && link_input_beat.sop && header_good && !out_up;
  assign input_elastic_drop = link_input_beat_valid && link_input_beat.sop && header_good &&
      out_up && !slot_free;

  // Arrival: the eight beats of a cell, with at most a one-cycle gap at the control slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_keep_q <= 1'b0;
      arrive_beat_q <= '0;
      wr_slot_q <= '0;
    end else begin
      if (link_input_beat_valid) begin
        arrive_keep_q <= link_input_beat.sop ? keep_sop : arrive_keep_q;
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
        drain = start_valid_q && (int'(read_slot_q) == slot);
        verdict = write_beat && link_input_beat.eop && (int'(wr_slot_q) == slot);
        if (fill || drain) slot_used_q[slot] <= fill;
        if (verdict) slot_good_q[slot] <= link_input_cell_good;
        if (fill) begin
          slot_desc_q[slot] <= '{
              mcast: 1'b0,
              traffic_class: header.traffic_class,
              out_link: route.out_link
          };
        end
      end
    end
  end

  // Read sequence; beat b of a start in cycle t leaves in cycle t + 1 + b
  assign read_beat  = start_valid_q || read_active_q;
  assign read_index = start_valid_q ? '0 : read_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q <= 1'b0;
      start_desc_q <= '0;
      rd_slot_q <= '0;
      read_slot_q <= '0;
      read_active_q <= 1'b0;
      read_beat_q <= '0;
    end else begin
      if (start_now || start_valid_q) start_valid_q <= start_now;
      if (start_now) begin
        start_desc_q <= slot_desc_q[rd_slot_q];
        read_slot_q  <= rd_slot_q;
        rd_slot_q    <= rd_slot_q + 1'b1;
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

endmodule
