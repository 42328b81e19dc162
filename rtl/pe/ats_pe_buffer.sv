// PE shared buffer

module ats_pe_buffer
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int PE_CELLS  = 256
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // Only the slot flag and phase are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                                                  frame,
    /* verilator lint_on UNUSEDSIGNAL */
    // cell writes, per input link
    input  logic          [         NUM_LINKS-1:0]                  ingress_buffer_start_valid,
    input  pe_cell_desc_t [         NUM_LINKS-1:0]                  ingress_buffer_start,
    input  logic          [         NUM_LINKS-1:0][ BEAT_WIDTH-1:0] ingress_buffer_beat,
    input  logic          [         NUM_LINKS-1:0]                  ingress_buffer_good,
    output logic          [         NUM_LINKS-1:0]                  buffer_ingress_full_drop,
    // dynamic thresholds and room for multicast segments, toward the inputs
    input  logic          [       NUM_CLASSES-1:0][            2:0] cfg_alpha_shift,
    output logic          [         NUM_LINKS-1:0][NUM_CLASSES-1:0] buffer_ingress_uc_over,
    output logic          [         NUM_LINKS-1:0]                  buffer_ingress_mcast_room,
    input  logic          [         NUM_LINKS-1:0]                  ingress_buffer_mcast_open,
    // group table lookups and unicast routes
    output logic                                                    buffer_table_lookup_valid,
    output logic          [       GROUP_WIDTH-1:0]                  buffer_table_lookup_group,
    input  logic                                                    table_buffer_lookup_ready,
    input  logic                                                    table_buffer_lookup_rsp_valid,
    input  logic          [            MAX_FI-1:0]                  table_buffer_lookup_mask,
    input  pe_route_t     [            MAX_FI-1:0]                  route_buffer_table,
    // multicast rows given back and free rows, for the allowance
    output logic          [$clog2(PE_CELLS+1)-1:0]                  buffer_allow_freed,
    output logic          [$clog2(PE_CELLS+1)-1:0]                  buffer_allow_free_cells,
    // drops and refusals by output and class
    output logic          [         NUM_LINKS-1:0]                  buffer_refused_valid,
    output logic          [       CLASS_WIDTH-1:0]                  buffer_refused_class,
    output logic          [     SEG_LEN_WIDTH-1:0]                  buffer_refused_cells,
    output logic          [   (NUM_LINKS+7)/8-1:0]                  buffer_full_drop_valid,
    output pe_cell_desc_t [   (NUM_LINKS+7)/8-1:0]                  buffer_full_drop_desc,
    // queue state and picks, per output link
    output logic          [         NUM_LINKS-1:0][NUM_CLASSES-1:0] buffer_sched_uc_ready,
    output logic          [         NUM_LINKS-1:0][NUM_CLASSES-1:0] buffer_sched_mc_ready,
    output logic          [         NUM_LINKS-1:0][NUM_CLASSES-1:0] buffer_sched_mc_seg_end,
    input  logic          [         NUM_LINKS-1:0]                  sched_buffer_pick_valid,
    input  pe_pick_t      [         NUM_LINKS-1:0]                  sched_buffer_pick,
    output logic          [         NUM_LINKS-1:0]                  buffer_sched_pick_ready,
    // cells toward each output link
    input  logic          [         NUM_LINKS-1:0]                  link_buffer_up,
    input  logic          [         NUM_LINKS-1:0]                  link_buffer_cell_ready,
    output logic          [         NUM_LINKS-1:0]                  buffer_link_beat_valid,
    output cell_beat_t    [         NUM_LINKS-1:0]                  buffer_link_beat,
    output logic          [         NUM_LINKS-1:0]                  buffer_cell_sent,
    output logic          [         NUM_LINKS-1:0]                  buffer_cell_discarded
);

  localparam int ROWS = 64;
  localparam int ROW_WIDTH = $clog2(ROWS);
  localparam int CELL_GROUPS = PE_CELLS / ROWS;
  localparam int GROUP_INDEX_WIDTH = (CELL_GROUPS > 1) ? $clog2(CELL_GROUPS) : 1;
  localparam int PTR_WIDTH = GROUP_INDEX_WIDTH + ROW_WIDTH;
  localparam int COUNT_WIDTH = $clog2(PE_CELLS + 1);
  localparam int FREE_COUNT_WIDTH = $clog2(ROWS + 1);
  localparam int PHASES = 8;
  localparam int HISTORY = BEATS_PER_CELL + 1;
  localparam int PHASE_WIDTH = $clog2(PHASES);
  localparam int LANES = (NUM_LINKS + PHASES - 1) / PHASES;
  localparam int LANE_INDEX_WIDTH = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int OUTPUT_INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int PORT_WIDTH = LANE_INDEX_WIDTH;
  localparam int QUEUES_PER_OUTPUT = 2 * NUM_CLASSES;
  localparam int QUEUE_INDEX_WIDTH = $clog2(QUEUES_PER_OUTPUT);
  localparam int PER_LANE = (NUM_LINKS < PHASES) ? NUM_LINKS : PHASES;
  localparam int MC_QUEUE_DEPTH = 8;
  // Every segment in a lane's store holds a cell of the multicast cap,
  // which is at most half the buffer
  localparam int MC_LANE_SEGMENTS = PE_CELLS / 2 + 2 * PER_LANE;
  localparam int OPENS_WIDTH = $clog2(PHASES + 1);
  localparam int MC_ENTRY_COUNT_WIDTH = $clog2(MC_QUEUE_DEPTH + 1);
  localparam int CELL_WIDTH = $clog2(PE_CELLS + 1);
  localparam int FREED_WIDTH = $clog2(CELL_GROUPS + 2 * LANES + 2);
  localparam int READ_STAGES = (LANES > 2) ? LANES / 2 : 1;
  // Up to two lanes a write is given its group in its start cycle, after the
  // reads. With more lanes that search misses the clock, so writes take
  // groups chosen ahead and the reads keep off them.
  localparam bit WRITE_AHEAD = (LANES > 2);

  if (PE_CELLS % ROWS != 0 || CELL_GROUPS < LANES || (1 << GROUP_INDEX_WIDTH) != CELL_GROUPS ||
      NUM_LINKS > MAX_LINKS || (1 << OUTPUT_INDEX_WIDTH) != NUM_LINKS) begin : gen_size_check
    $error("ats_pe_buffer: unsupported NUM_LINKS and PE_CELLS");
  end

  // Lanes: in a data slot of phase p, lane j carries input p + 8j
  logic [PHASE_WIDTH-1:0] phase_now;
  logic [PHASE_WIDTH-1:0] ready_phase_next;
  logic [LANES-1:0] lane_write;
  pe_cell_desc_t [LANES-1:0] lane_desc;
  logic [LANES-1:0] lane_grant;
  logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] lane_group;
  logic [LANES-1:0][ROW_WIDTH-1:0] lane_row;
  logic [LANES-1:0] lane_drop;
  logic [READ_STAGES-1:0][LANES-1:0] held_write_valid;
  logic [READ_STAGES-1:0][LANES-1:0][GROUP_INDEX_WIDTH-1:0] held_write_group;
  logic [CELL_GROUPS-1:0] write_mask;
  logic [CELL_GROUPS-1:0] write_held;
  logic [CELL_GROUPS-1:0][PORT_WIDTH-1:0] write_port;
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] write_row;
  // Read flags are only watched by the bound checker, and the outputs show
  // a queue ready from its count less the picks they hold, not its flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CELL_GROUPS-1:0][FREE_COUNT_WIDTH-1:0] free_count;
  logic [CELL_GROUPS-1:0] group_read_valid;
  logic [NUM_LINKS-1:0][QUEUES_PER_OUTPUT-1:0] queue_nonempty;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] queue_uc_linked;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_LINKS-1:0][QUEUES_PER_OUTPUT-1:0][COUNT_WIDTH-1:0] queue_count;

  // Beats toward the slices, and finished writes
  logic [BEATS_PER_CELL-1:0][LANES-1:0][BEAT_WIDTH-1:0] lane_beat;
  // Writes in flight are only watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0][BEATS_PER_CELL-1:0] write_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0] commit_link;
  pe_cell_desc_t [LANES-1:0] commit_desc;
  logic [LANES-1:0][PTR_WIDTH-1:0] commit_ptr;
  logic [CELL_GROUPS-1:0] release_valid;
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] release_row;

  // Read lanes: group of the read each lane started d cycles ago
  logic [LANES-1:0] lane_read_valid;
  logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] lane_read_group;
  logic [LANES-1:0][HISTORY-1:0] lane_hist_valid_q;
  logic [GROUP_INDEX_WIDTH-1:0] lane_hist_group_q[LANES][HISTORY];
  logic [LANES-1:0][BEATS_PER_CELL-1:0][BEAT_WIDTH-1:0] lane_rdata;

  // Groups
  logic [CELL_GROUPS-1:0] group_start_valid;
  logic [CELL_GROUPS-1:0] group_start_write;
  logic [CELL_GROUPS-1:0] group_start_load;
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] group_start_row;
  logic [CELL_GROUPS-1:0][PORT_WIDTH-1:0] group_start_port;
  logic [CELL_GROUPS-1:0][BEATS_PER_CELL-1:0][BEAT_WIDTH-1:0] group_rdata;
  logic [CELL_GROUPS-1:0][PTR_WIDTH-1:0] group_read_next;
  logic [CELL_GROUPS-1:0] group_free_valid;
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] group_free_row;

  // Multicast segments of each input, replication and segment queues
  logic [LANES-1:0][OUTPUT_INDEX_WIDTH-1:0] lane_input_q;
  logic [LANES-1:0] mc_release;
  logic [LANES-1:0] commit_open;
  logic [LANES-1:0][GROUP_WIDTH-1:0] commit_group;
  logic [LANES-1:0] commit_close;
  logic [LANES-1:0] commit_whole;
  pe_mcast_seg_t [LANES-1:0] commit_seg;
  logic [LANES-1:0] repl_lane_room;
  logic [LANES-1:0][OPENS_WIDTH-1:0] lane_opens;
  logic [NUM_LINKS-1:0] repl_members;
  logic [CLASS_WIDTH-1:0] repl_class;
  pe_mcast_entry_t repl_entry;
  logic walk_valid;
  logic [PTR_WIDTH-1:0] walk_ptr;
  logic [PTR_WIDTH-1:0] walk_next;
  logic [GROUP_INDEX_WIDTH-1:0] walk_group;
  logic walk_ready;
  logic walk_free;
  logic [CELL_GROUPS-1:0][PTR_WIDTH-1:0] group_walk_next;
  logic [CELL_GROUPS-1:0] release_next_valid;
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] release_next_row;
  logic [CELL_GROUPS-1:0] group_release_valid;
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] group_release_row;
  logic [CELL_GROUPS-1:0] group_free_mcast;
  logic [CELL_GROUPS-1:0][PE_COPIES_WIDTH-1:0] group_start_copies;
  logic [CELL_GROUPS-1:0] group_start_mcast;
  logic [LANES-1:0][PE_COPIES_WIDTH-1:0] lane_read_copies;
  logic [LANES-1:0] lane_read_mcast;
  logic [NUM_LINKS-1:0][PE_COPIES_WIDTH-1:0] arb_copies;
  logic [NUM_LINKS-1:0] arb_mcast;
  logic [NUM_LINKS-1:0] deq_valid_uc;
  logic [NUM_LINKS-1:0] mc_cell;
  logic [NUM_LINKS-1:0] mc_pop;
  logic [NUM_LINKS-1:0][CLASS_WIDTH-1:0] mc_class;
  pe_mcast_entry_t [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_head;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_nonempty;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][MC_ENTRY_COUNT_WIDTH-1:0] mc_entries;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][COUNT_WIDTH-1:0] mc_cells;
  logic [CELL_WIDTH-1:0] free_total_q;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] uc_over_q;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_over_q;
  logic [FREED_WIDTH-1:0] freed_q;
  logic [LANES-1:0] full_drop_q;
  pe_cell_desc_t [LANES-1:0] full_desc_q;

  // Queues
  logic [LANES-1:0] queue_link_valid;
  logic [LANES-1:0][PTR_WIDTH-1:0] queue_link_ptr;
  logic [LANES-1:0][PTR_WIDTH-1:0] queue_link_next;
  logic [LANES-1:0] link_valid;
  logic [LANES-1:0][PTR_WIDTH-1:0] link_ptr;
  logic [LANES-1:0][PTR_WIDTH-1:0] link_next;
  logic [CELL_GROUPS-1:0][LANES-1:0] link_write_q;
  (* keep *) logic [CELL_GROUPS-1:0][LANES-1:0] link_forward_q;
  logic [LANES-1:0][ROW_WIDTH-1:0] link_row_q;
  logic [LANES-1:0][PTR_WIDTH-1:0] link_next_q;
  logic [NUM_LINKS-1:0][QUEUES_PER_OUTPUT-1:0][PTR_WIDTH-1:0] queue_head;

  // Outputs
  logic [NUM_LINKS-1:0] arb_req;
  logic [NUM_LINKS-1:0] arb_urgent;
  logic [NUM_LINKS-1:0][GROUP_INDEX_WIDTH-1:0] arb_group;
  logic [NUM_LINKS-1:0][GROUP_INDEX_WIDTH-1:0] arb_peer_group;
  logic [NUM_LINKS-1:0][ROW_WIDTH-1:0] arb_row;
  logic [NUM_LINKS-1:0] arb_chosen;
  logic [NUM_LINKS-1:0] arb_grant;
  logic [CELL_GROUPS-1:0] read_valid;
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] read_row;
  logic [NUM_LINKS-1:0] deq_valid;
  logic [NUM_LINKS-1:0][QUEUE_INDEX_WIDTH-1:0] deq_index;
  logic [NUM_LINKS-1:0][GROUP_INDEX_WIDTH-1:0] deq_group;
  logic [NUM_LINKS-1:0][PTR_WIDTH-1:0] deq_next;

  assign phase_now = frame.data_slot_index[PHASE_WIDTH-1:0];

  // Phase of the links that take a cell in the data slot after the next
  // cycle, three data slots ahead of their phase slot
  always_comb begin
    if (frame.control_slot) ready_phase_next = PHASE_WIDTH'(4);
    else if (frame.data_slot_index >= 5'd30) ready_phase_next = PHASE_WIDTH'(3);
    else ready_phase_next = phase_now + PHASE_WIDTH'(5);
  end

  ats_pe_buffer_write #(
      .NUM_LINKS         (NUM_LINKS),
      .LANES             (LANES),
      .CELL_GROUPS       (CELL_GROUPS),
      .GROUP_INDEX_WIDTH (GROUP_INDEX_WIDTH),
      .ROW_WIDTH         (ROW_WIDTH),
      .PTR_WIDTH         (PTR_WIDTH),
      .OPENS_WIDTH       (OPENS_WIDTH),
      .PHASE_WIDTH       (PHASE_WIDTH),
      .OUTPUT_INDEX_WIDTH(OUTPUT_INDEX_WIDTH)
  ) u_write (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .phase_now                 (phase_now),
      .ingress_buffer_start_valid(ingress_buffer_start_valid),
      .ingress_buffer_start      (ingress_buffer_start),
      .ingress_buffer_beat       (ingress_buffer_beat),
      .ingress_buffer_good       (ingress_buffer_good),
      .buffer_ingress_full_drop  (buffer_ingress_full_drop),
      .buffer_ingress_mcast_room (buffer_ingress_mcast_room),
      .ingress_buffer_mcast_open (ingress_buffer_mcast_open),
      .lane_write                (lane_write),
      .lane_desc                 (lane_desc),
      .lane_grant                (lane_grant),
      .lane_group                (lane_group),
      .lane_row                  (lane_row),
      .lane_drop                 (lane_drop),
      .lane_beat                 (lane_beat),
      .write_valid               (write_valid),
      .commit_link               (commit_link),
      .commit_desc               (commit_desc),
      .commit_ptr                (commit_ptr),
      .release_valid             (release_valid),
      .release_row               (release_row),
      .mc_release                (mc_release),
      .commit_open               (commit_open),
      .commit_group              (commit_group),
      .commit_close              (commit_close),
      .commit_whole              (commit_whole),
      .commit_seg                (commit_seg),
      .lane_input_q              (lane_input_q),
      .repl_lane_room            (repl_lane_room),
      .lane_opens                (lane_opens),
      .queue_link_valid          (queue_link_valid),
      .queue_link_ptr            (queue_link_ptr),
      .queue_link_next           (queue_link_next),
      .link_valid                (link_valid),
      .link_ptr                  (link_ptr),
      .link_next                 (link_next)
  );

  // Register the next pointer writes before they fan out to every group.
  // A write lands a cycle late, so the group forwards it to a read or walk
  // of its row in that cycle. Each write's group is decoded ahead of the
  // register, so that every group reads flags of its own, and the forwards
  // read a copy of those flags kept apart from the row write enables.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_write_q   <= '0;
      link_forward_q <= '0;
      link_row_q     <= '0;
      link_next_q    <= '0;
    end else begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          link_write_q[group][lane] <= link_valid[lane] &&
              link_ptr[lane][PTR_WIDTH-1:ROW_WIDTH] == GROUP_INDEX_WIDTH'(group);
          link_forward_q[group][lane] <= link_valid[lane] &&
              link_ptr[lane][PTR_WIDTH-1:ROW_WIDTH] == GROUP_INDEX_WIDTH'(group);
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (link_valid[lane]) begin
          link_row_q[lane]  <= link_ptr[lane][ROW_WIDTH-1:0];
          link_next_q[lane] <= link_next[lane];
        end
      end
    end
  end

  ats_pe_buffer_alloc #(
      .CELL_GROUPS      (CELL_GROUPS),
      .LANES            (LANES),
      .ROWS             (ROWS),
      .GROUP_INDEX_WIDTH(GROUP_INDEX_WIDTH),
      .ROW_WIDTH        (ROW_WIDTH),
      .FREE_COUNT_WIDTH (FREE_COUNT_WIDTH),
      .STAGES           (READ_STAGES),
      .AHEAD            (WRITE_AHEAD),
      .PORT_WIDTH       (PORT_WIDTH)
  ) u_alloc (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lane_alloc_req            (lane_write),
      .alloc_lane_grant          (lane_grant),
      .alloc_lane_group          (lane_group),
      .alloc_lane_row            (lane_row),
      .alloc_lane_drop           (lane_drop),
      .alloc_write_mask          (write_mask),
      .alloc_write_held          (write_held),
      .alloc_group_lane          (write_port),
      .alloc_group_row           (write_row),
      .arb_alloc_read_valid      (lane_read_valid),
      .arb_alloc_read_group      (lane_read_group),
      .alloc_arb_write_valid     (held_write_valid),
      .alloc_arb_write_group     (held_write_group),
      .group_alloc_free_valid    (group_free_valid),
      .group_alloc_free_row      (group_free_row),
      .commit_alloc_release_valid(group_release_valid),
      .commit_alloc_release_row  (group_release_row),
      .alloc_free_count          (free_count)
  );

  // Copies and kind of the read each lane starts, from its granted output
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_read_copies[lane] = '0;
      lane_read_mcast[lane]  = 1'b0;
      for (int step = 0; step < PER_LANE; step++) begin
        if (arb_grant[lane*PER_LANE+step]) begin
          lane_read_copies[lane] = lane_read_copies[lane] | arb_copies[lane*PER_LANE+step];
          lane_read_mcast[lane]  = lane_read_mcast[lane] | arb_mcast[lane*PER_LANE+step];
        end
      end
    end
  end

  // Access starts; a read and a write never start in one group. Reads keep
  // off a group held for a write, so its row and lane are chosen by the
  // hold, which is known before the lanes' requests.
  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      group_start_valid[group] = read_valid[group];
      group_start_write[group] = 1'b0;
      group_start_load[group] = read_valid[group] || write_held[group];
      group_start_row[group] = write_held[group] ? write_row[group] : read_row[group];
      group_start_port[group] = write_held[group] ? write_port[group] : '0;
      group_start_copies[group] = '0;
      group_start_mcast[group] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_read_valid[lane] && int'(lane_read_group[lane]) == group) begin
          group_start_copies[group] = lane_read_copies[lane];
          group_start_mcast[group]  = lane_read_mcast[lane];
        end
      end
      if (write_mask[group]) begin
        group_start_valid[group] = 1'b1;
        group_start_write[group] = 1'b1;
      end
    end
  end

  for (genvar group = 0; group < CELL_GROUPS; group++) begin : gen_group
    ats_pe_buffer_group #(
        .LANES            (LANES),
        .PORT_WIDTH       (PORT_WIDTH),
        .GROUP_INDEX_WIDTH(GROUP_INDEX_WIDTH),
        .ROWS             (ROWS),
        .ROW_WIDTH        (ROW_WIDTH),
        .PTR_WIDTH        (PTR_WIDTH)
    ) u_group (
        .clk               (clk),
        .rst_n             (rst_n),
        .start_valid       (group_start_valid[group]),
        .start_write       (group_start_write[group]),
        .start_load        (group_start_load[group]),
        .start_row         (group_start_row[group]),
        .start_port        (group_start_port[group]),
        .start_copies      (group_start_copies[group]),
        .start_mcast       (group_start_mcast[group]),
        .lane_group_beat   (lane_beat),
        .release_valid     (group_release_valid[group]),
        .release_row       (group_release_row[group]),
        .queue_link_write  (link_write_q[group]),
        .queue_link_forward(link_forward_q[group]),
        .queue_link_row    (link_row_q),
        .queue_link_next   (link_next_q),
        .group_slice_rdata (group_rdata[group]),
        .group_read_valid  (group_read_valid[group]),
        .group_read_next   (group_read_next[group]),
        .group_free_valid  (group_free_valid[group]),
        .group_free_mcast  (group_free_mcast[group]),
        .group_free_row    (group_free_row[group]),
        .walk_row          (walk_ptr[ROW_WIDTH-1:0]),
        .walk_next         (group_walk_next[group])
    );
  end

  // Rows of a segment that no output takes go back through the release
  // port of their group, in a cycle with no bad cell released there
  assign walk_group = walk_ptr[PTR_WIDTH-1:ROW_WIDTH];
  assign walk_next  = group_walk_next[walk_group];
  assign walk_ready = !release_valid[walk_group];
  assign walk_free  = walk_valid && walk_ready;

  always_comb begin
    release_next_valid = release_valid;
    release_next_row   = release_row;
    if (walk_free) begin
      release_next_valid[walk_group] = 1'b1;
      release_next_row[walk_group]   = walk_ptr[ROW_WIDTH-1:0];
    end
  end

  // Register the releases before they fan out into the groups and the free
  // rings. A released row was never linked, so nothing reads it meanwhile.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_release_valid <= '0;
      group_release_row   <= '0;
    end else begin
      if (release_next_valid != '0 || group_release_valid != '0) begin
        group_release_valid <= release_next_valid;
      end
      for (int group = 0; group < CELL_GROUPS; group++) begin
        if (release_next_valid[group]) group_release_row[group] <= release_next_row[group];
      end
    end
  end

  // Next pointer for each dequeue
  always_comb begin
    for (int out = 0; out < NUM_LINKS; out++) deq_next[out] = group_read_next[deq_group[out]];
  end

  ats_pe_buffer_queues #(
      .NUM_OUTPUTS      (NUM_LINKS),
      .LANES            (LANES),
      .PTR_WIDTH        (PTR_WIDTH),
      .COUNT_WIDTH      (COUNT_WIDTH),
      .QUEUES_PER_OUTPUT(QUEUES_PER_OUTPUT),
      .QUEUE_INDEX_WIDTH(QUEUE_INDEX_WIDTH)
  ) u_queues (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lane_queue_valid      (commit_link),
      .lane_queue_desc       (commit_desc),
      .lane_queue_ptr        (commit_ptr),
      .output_queue_deq_valid(deq_valid_uc),
      .output_queue_deq_index(deq_index),
      .group_queue_deq_next  (deq_next),
      .queue_link_valid      (queue_link_valid),
      .queue_link_ptr        (queue_link_ptr),
      .queue_link_next       (queue_link_next),
      .queue_nonempty        (queue_nonempty),
      .queue_uc_linked       (queue_uc_linked),
      .queue_head            (queue_head),
      .queue_count           (queue_count)
  );

  // Multicast dequeues move the output's segment cursor, not a linked queue
  always_comb begin
    for (int out = 0; out < NUM_LINKS; out++) begin
      deq_valid_uc[out] = deq_valid[out] && !deq_index[out][QUEUE_INDEX_WIDTH-1];
    end
  end

  ats_pe_buffer_mcast_queues #(
      .NUM_OUTPUTS(NUM_LINKS),
      .DEPTH      (MC_QUEUE_DEPTH),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_mcast_queues (
      .clk               (clk),
      .rst_n             (rst_n),
      .repl_queue_members(repl_members),
      .repl_queue_class  (repl_class),
      .repl_queue_entry  (repl_entry),
      .output_queue_cell (mc_cell),
      .output_queue_pop  (mc_pop),
      .output_queue_class(mc_class),
      .queue_mc_head     (mc_head),
      .queue_mc_nonempty (mc_nonempty),
      .queue_mc_entries  (mc_entries),
      .queue_mc_cells    (mc_cells)
  );

  ats_pe_buffer_replicate #(
      .NUM_LINKS    (NUM_LINKS),
      .LANES        (LANES),
      .PTR_WIDTH    (PTR_WIDTH),
      .QUEUE_DEPTH  (MC_QUEUE_DEPTH),
      .LANE_SEGMENTS(MC_LANE_SEGMENTS),
      .OPENS_WIDTH  (OPENS_WIDTH)
  ) u_replicate (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ingress_repl_opens         (lane_opens),
      .commit_repl_open           (commit_open),
      .commit_repl_input          (lane_input_q),
      .commit_repl_group          (commit_group),
      .commit_repl_valid          (commit_close),
      .commit_repl_seg            (commit_seg),
      .commit_repl_whole          (commit_whole),
      .repl_lane_room             (repl_lane_room),
      .repl_table_lookup_valid    (buffer_table_lookup_valid),
      .repl_table_lookup_group    (buffer_table_lookup_group),
      .table_repl_lookup_ready    (table_buffer_lookup_ready),
      .table_repl_lookup_rsp_valid(table_buffer_lookup_rsp_valid),
      .table_repl_lookup_mask     (table_buffer_lookup_mask),
      .route_repl_table           (route_buffer_table),
      .link_repl_up               (link_buffer_up),
      .queue_repl_mc_over         (mc_over_q),
      .queue_repl_mc_entries      (mc_entries),
      .repl_queue_members         (repl_members),
      .repl_queue_class           (repl_class),
      .repl_queue_entry           (repl_entry),
      .repl_refused_valid         (buffer_refused_valid),
      .repl_refused_class         (buffer_refused_class),
      .repl_refused_cells         (buffer_refused_cells),
      .repl_walk_valid            (walk_valid),
      .repl_walk_ptr              (walk_ptr),
      .walk_repl_next             (walk_next),
      .walk_repl_ready            (walk_ready)
  );

  always_comb begin
    for (int out = 0; out < NUM_LINKS; out++) begin
      buffer_sched_mc_ready[out] = mc_nonempty[out];
    end
  end

  // Free rows in all, two cycles old
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_total_q <= '0;
    end else begin
      logic [CELL_WIDTH-1:0] sum;
      sum = '0;
      for (int group = 0; group < CELL_GROUPS; group++) sum = sum + CELL_WIDTH'(free_count[group]);
      free_total_q <= sum;
    end
  end

  // Dynamic thresholds: a queue is at its threshold once it holds the free
  // rows shifted right by its class's alpha
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uc_over_q <= '0;
      mc_over_q <= '0;
    end else begin
      for (int out = 0; out < NUM_LINKS; out++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          logic [CELL_WIDTH-1:0] limit;
          limit = free_total_q >> cfg_alpha_shift[class_index];
          uc_over_q[out][class_index] <= CELL_WIDTH'(queue_count[out][class_index]) >= limit;
          mc_over_q[out][class_index] <= CELL_WIDTH'(mc_cells[out][class_index]) >= limit;
        end
      end
    end
  end

  assign buffer_ingress_uc_over  = uc_over_q;
  assign buffer_allow_free_cells = free_total_q;

  // Multicast rows given back: freed by their last read, by the walk, or
  // released after a bad CRC, and multicast cells that found no row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= '0;
    end else begin
      logic [FREED_WIDTH-1:0] count;
      count = FREED_WIDTH'(walk_free);
      for (int group = 0; group < CELL_GROUPS; group++) begin
        count = count + FREED_WIDTH'(group_free_valid[group] && group_free_mcast[group]);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        count = count + FREED_WIDTH'(mc_release[lane]) +
            FREED_WIDTH'(full_drop_q[lane] && full_desc_q[lane].mcast);
      end
      freed_q <= count;
    end
  end

  assign buffer_allow_freed = CELL_WIDTH'(freed_q);

  // Register the drops for the statistics, because the group choice ends late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_drop_q <= '0;
      for (int lane = 0; lane < LANES; lane++) full_desc_q[lane] <= '0;
    end else begin
      if (lane_drop != '0 || full_drop_q != '0) full_drop_q <= lane_drop;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_drop[lane]) full_desc_q[lane] <= lane_desc[lane];
      end
    end
  end

  assign buffer_full_drop_valid = full_drop_q;
  assign buffer_full_drop_desc  = full_desc_q;

  ats_pe_buffer_read_arb #(
      .NUM_OUTPUTS      (NUM_LINKS),
      .LANES            (LANES),
      .CELL_GROUPS      (CELL_GROUPS),
      .ROW_WIDTH        (ROW_WIDTH),
      .GROUP_INDEX_WIDTH(GROUP_INDEX_WIDTH),
      .STAGES           (READ_STAGES),
      .PHASE_WIDTH      (PHASE_WIDTH)
  ) u_read_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_arb_ready_phase (ready_phase_next),
      .output_arb_req       (arb_req),
      .output_arb_urgent    (arb_urgent),
      .output_arb_group     (arb_group),
      .output_arb_peer_group(arb_peer_group),
      .output_arb_row       (arb_row),
      .arb_output_chosen    (arb_chosen),
      .arb_output_grant     (arb_grant),
      .alloc_arb_write_valid(held_write_valid),
      .alloc_arb_write_group(held_write_group),
      .arb_group_valid      (read_valid),
      .arb_group_row        (read_row),
      .arb_lane_valid       (lane_read_valid),
      .arb_lane_group       (lane_read_group)
  );

  // Read lane history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_hist_valid_q <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int age = 0; age < HISTORY; age++) lane_hist_group_q[lane][age] <= '0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_read_valid[lane] || lane_hist_valid_q[lane] != '0) begin
          lane_hist_valid_q[lane] <= {lane_hist_valid_q[lane][HISTORY-2:0], lane_read_valid[lane]};
        end
        if (lane_read_valid[lane]) lane_hist_group_q[lane][0] <= lane_read_group[lane];
        for (int age = 1; age < HISTORY; age++) begin
          if (lane_hist_valid_q[lane][age-1]) begin
            lane_hist_group_q[lane][age] <= lane_hist_group_q[lane][age-1];
          end
        end
      end
    end
  end

  // Slice b of each lane comes from the group its read started b + 1 cycles ago
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int beat = 0; beat < BEATS_PER_CELL; beat++) begin
        lane_rdata[lane][beat] = group_rdata[lane_hist_group_q[lane][beat+1]][beat];
      end
    end
  end

  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_output
    ats_pe_buffer_output #(
        .CELL_GROUPS      (CELL_GROUPS),
        .GROUP_INDEX_WIDTH(GROUP_INDEX_WIDTH),
        .ROW_WIDTH        (ROW_WIDTH),
        .PTR_WIDTH        (PTR_WIDTH),
        .QUEUES_PER_OUTPUT(QUEUES_PER_OUTPUT),
        .QUEUE_INDEX_WIDTH(QUEUE_INDEX_WIDTH),
        .COUNT_WIDTH      (COUNT_WIDTH)
    ) u_output (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .sched_output_pick_valid(sched_buffer_pick_valid[out]),
        .sched_output_pick      (sched_buffer_pick[out]),
        .output_sched_pick_ready(buffer_sched_pick_ready[out]),
        .queue_output_head      (queue_head[out]),
        .queue_output_uc_count  (queue_count[out][NUM_CLASSES-1:0]),
        .queue_output_uc_linked (queue_uc_linked[out]),
        .output_sched_uc_ready  (buffer_sched_uc_ready[out]),
        .queue_output_mc_head   (mc_head[out]),
        .output_sched_mc_seg_end(buffer_sched_mc_seg_end[out]),
        .output_arb_req         (arb_req[out]),
        .output_arb_urgent      (arb_urgent[out]),
        .output_arb_group       (arb_group[out]),
        .output_arb_peer_group  (arb_peer_group[out]),
        .output_arb_row         (arb_row[out]),
        .output_arb_copies      (arb_copies[out]),
        .output_arb_mcast       (arb_mcast[out]),
        .arb_output_chosen      (arb_chosen[out]),
        .arb_output_grant       (arb_grant[out]),
        .output_queue_deq_valid (deq_valid[out]),
        .output_queue_deq_index (deq_index[out]),
        .output_queue_deq_group (deq_group[out]),
        .group_output_deq_next  (deq_next[out]),
        .output_mc_cell         (mc_cell[out]),
        .output_mc_pop          (mc_pop[out]),
        .output_mc_class        (mc_class[out]),
        .lane_output_rdata      (lane_rdata[out/PER_LANE]),
        .link_output_up         (link_buffer_up[out]),
        .link_output_cell_ready (link_buffer_cell_ready[out]),
        .output_link_beat_valid (buffer_link_beat_valid[out]),
        .output_link_beat       (buffer_link_beat[out]),
        .output_cell_sent       (buffer_cell_sent[out]),
        .output_cell_discarded  (buffer_cell_discarded[out])
    );
  end

endmodule
