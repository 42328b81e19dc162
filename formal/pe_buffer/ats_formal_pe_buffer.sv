// PE shared buffer row ownership and queue order

module ats_formal_pe_buffer
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 2,
    parameter int PE_CELLS  = 128
) (
    input logic                          clk,
    input logic          [NUM_LINKS-1:0] start_valid,
    input pe_cell_desc_t [NUM_LINKS-1:0] start,
    input logic          [NUM_LINKS-1:0] good,
    input logic          [NUM_LINKS-1:0] pick_valid,
    input pe_pick_t      [NUM_LINKS-1:0] pick,
    input logic          [NUM_LINKS-1:0] link_up,
    input logic          [NUM_LINKS-1:0] link_cell_ready
);

  localparam int ROWS = 64;
  localparam int ROW_WIDTH = $clog2(ROWS);
  localparam int CELL_GROUPS = PE_CELLS / ROWS;
  localparam int GROUP_INDEX_WIDTH = (CELL_GROUPS > 1) ? $clog2(CELL_GROUPS) : 1;
  localparam int PTR_WIDTH = GROUP_INDEX_WIDTH + ROW_WIDTH;
  localparam int FREE_COUNT_WIDTH = $clog2(ROWS + 1);
  localparam int OUTPUT_INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int QUEUE_WIDTH = OUTPUT_INDEX_WIDTH + 1 + CLASS_WIDTH;
  localparam int RELEASE_DELAY = 2;

  typedef enum logic [1:0] {
    OWNER_FREE  = 2'd0,
    OWNER_QUEUE = 2'd1,
    OWNER_READ  = 2'd2
  } owner_e;

  logic init_q = 1'b1;
  logic rst_n;

  always @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Frame timer: 32 data slots, then the control slot
  logic [5:0] frame_cycle_q;
  frame_t frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_cycle_q <= '0;
    else frame_cycle_q <= (frame_cycle_q == 6'(FRAME_CYCLES - 1)) ? '0 : frame_cycle_q + 1'b1;
  end

  always_comb begin
    frame = '0;
    frame.frame_cycle = frame_cycle_q;
    frame.control_slot = (frame_cycle_q == 6'(CONTROL_SLOT_CYCLE));
    frame.data_slot = (frame_cycle_q < 6'(DATA_SLOTS_PER_FRAME));
    frame.data_slot_index = frame_cycle_q[4:0];
  end

  // Unit under proof
  logic [NUM_LINKS-1:0] full_drop;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] uc_ready;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_ready;
  logic [NUM_LINKS-1:0] pick_ready;
  logic [NUM_LINKS-1:0] beat_valid;
  cell_beat_t [NUM_LINKS-1:0] beat;
  logic [NUM_LINKS-1:0] cell_sent;
  logic [NUM_LINKS-1:0] cell_discarded;
  logic [NUM_LINKS-1:0] pick_offered;
  // The proof covers unicast only, so the multicast and statistics outputs are left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] uc_over;
  logic [NUM_LINKS-1:0] mcast_room;
  logic lookup_valid;
  logic [GROUP_WIDTH-1:0] lookup_group;
  logic [$clog2(PE_CELLS+1)-1:0] allow_freed;
  logic [$clog2(PE_CELLS+1)-1:0] free_cells;
  logic [NUM_LINKS-1:0] refused_valid;
  logic [CLASS_WIDTH-1:0] refused_class;
  logic [SEG_LEN_WIDTH-1:0] refused_cells;
  logic [(NUM_LINKS+7)/8-1:0] lane_full_drop;
  pe_cell_desc_t [(NUM_LINKS+7)/8-1:0] lane_full_desc;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_seg_end;
  /* verilator lint_on UNUSEDSIGNAL */

  ats_pe_buffer #(
      .NUM_LINKS(NUM_LINKS),
      .PE_CELLS (PE_CELLS)
  ) u_buffer (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .frame                        (frame),
      .ingress_buffer_start_valid   (start_valid),
      .ingress_buffer_start         (start),
      .ingress_buffer_beat          ('0),
      .ingress_buffer_good          (good),
      .buffer_ingress_full_drop     (full_drop),
      .cfg_alpha_shift              ('0),
      .buffer_ingress_uc_over       (uc_over),
      .buffer_ingress_mcast_room    (mcast_room),
      .ingress_buffer_mcast_open    ('0),
      .buffer_table_lookup_valid    (lookup_valid),
      .buffer_table_lookup_group    (lookup_group),
      .table_buffer_lookup_ready    (1'b0),
      .table_buffer_lookup_rsp_valid(1'b0),
      .table_buffer_lookup_mask     ('0),
      .route_buffer_table           ('0),
      .buffer_allow_freed           (allow_freed),
      .buffer_allow_free_cells      (free_cells),
      .buffer_refused_valid         (refused_valid),
      .buffer_refused_class         (refused_class),
      .buffer_refused_cells         (refused_cells),
      .buffer_full_drop_valid       (lane_full_drop),
      .buffer_full_drop_desc        (lane_full_desc),
      .buffer_sched_uc_ready        (uc_ready),
      .buffer_sched_mc_ready        (mc_ready),
      .buffer_sched_mc_seg_end      (mc_seg_end),
      .sched_buffer_pick_valid      (pick_offered),
      .sched_buffer_pick            (pick),
      .buffer_sched_pick_ready      (pick_ready),
      .link_buffer_up               (link_up),
      .link_buffer_cell_ready       (link_cell_ready),
      .buffer_link_beat_valid       (beat_valid),
      .buffer_link_beat             (beat),
      .buffer_cell_sent             (cell_sent),
      .buffer_cell_discarded        (cell_discarded)
  );

  // Inputs route to existing links, the scheduler picks only queues with cells
  always @(posedge clk) begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      assume (int'(start[link].out_link) < NUM_LINKS);
      assume (!start[link].mcast && !start[link].close_only);
    end
  end

  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_pick
    assign pick_offered[out] = rst_n && pick_valid[out] &&
        (pick[out].mcast ? mc_ready[out][pick[out].traffic_class] :
                           uc_ready[out][pick[out].traffic_class]);
  end

  // Events inside the unit
  logic write_valid;
  logic [PTR_WIDTH-1:0] write_cell;
  logic [QUEUE_WIDTH-1:0] write_queue;
  logic [NUM_LINKS-1:0] read_valid;
  logic [NUM_LINKS-1:0][PTR_WIDTH-1:0] read_cell;
  logic [NUM_LINKS-1:0][QUEUE_WIDTH-1:0] read_queue;
  logic [CELL_GROUPS-1:0] release_valid;
  logic [CELL_GROUPS-1:0][PTR_WIDTH-1:0] release_cell;
  logic [CELL_GROUPS-1:0] bad_valid;
  logic [CELL_GROUPS-1:0][PTR_WIDTH-1:0] bad_cell;

  assign write_valid = u_buffer.lane_grant[0];
  assign write_cell = {u_buffer.lane_group[0], u_buffer.lane_row[0]};
  assign write_queue = {
    u_buffer.lane_desc[0].out_link[OUTPUT_INDEX_WIDTH-1:0],
    u_buffer.lane_desc[0].mcast,
    u_buffer.lane_desc[0].traffic_class
  };

  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_read
    assign read_valid[out] = u_buffer.arb_grant[out];
    assign read_cell[out] = {u_buffer.arb_group[out], u_buffer.arb_row[out]};
    assign read_queue[out] = {
      OUTPUT_INDEX_WIDTH'(out), u_buffer.gen_output[out].u_output.grant_index
    };
  end

  for (genvar group = 0; group < CELL_GROUPS; group++) begin : gen_release
    assign release_valid[group] = u_buffer.group_free_valid[group];
    assign release_cell[group] = {GROUP_INDEX_WIDTH'(group), u_buffer.group_free_row[group]};
    assign bad_valid[group] = u_buffer.group_release_valid[group];
    assign bad_cell[group] = {GROUP_INDEX_WIDTH'(group), u_buffer.group_release_row[group]};
  end

  // Ghost state: owner and queue of every row, order of two watched rows
  logic [PTR_WIDTH-1:0] watch_first;
  logic [PTR_WIDTH-1:0] watch_second;
  owner_e owner_q[PE_CELLS];
  logic [QUEUE_WIDTH-1:0] queue_of_q[PE_CELLS];
  logic watch_ahead_q;

  initial begin
    for (int index = 0; index < PE_CELLS; index++) owner_q[index] = OWNER_FREE;
    watch_ahead_q = 1'b0;
  end

  // Hold the watched rows from an open initial value
  always @(posedge clk) begin
    watch_first  <= watch_first;
    watch_second <= watch_second;
  end

  logic first_read_now;
  logic [NUM_LINKS-1:0] read_past_q[RELEASE_DELAY];
  logic [NUM_LINKS-1:0][PTR_WIDTH-1:0] read_past_cell_q[RELEASE_DELAY];

  initial begin
    for (int stage = 0; stage < RELEASE_DELAY; stage++) read_past_q[stage] = '0;
  end

  // Delay the reads to the cycle of their release
  always @(posedge clk) begin
    read_past_q[0]      <= rst_n ? read_valid : '0;
    read_past_cell_q[0] <= read_cell;
    for (int stage = 1; stage < RELEASE_DELAY; stage++) begin
      read_past_q[stage]      <= rst_n ? read_past_q[stage-1] : '0;
      read_past_cell_q[stage] <= read_past_cell_q[stage-1];
    end
  end

  always_comb begin
    first_read_now = 1'b0;
    for (int out = 0; out < NUM_LINKS; out++) begin
      if (read_valid[out] && read_cell[out] == watch_first) first_read_now = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        if (release_valid[group]) owner_q[release_cell[group]] <= OWNER_FREE;
        if (bad_valid[group]) owner_q[bad_cell[group]] <= OWNER_FREE;
      end
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (read_valid[out]) owner_q[read_cell[out]] <= OWNER_READ;
      end
      if (write_valid) begin
        owner_q[write_cell]    <= OWNER_QUEUE;
        queue_of_q[write_cell] <= write_queue;
      end

      if (first_read_now) begin
        watch_ahead_q <= 1'b0;
      end else if (write_valid && write_cell == watch_second &&
                   owner_q[watch_first] == OWNER_QUEUE && queue_of_q[watch_first] == write_queue) begin
        watch_ahead_q <= 1'b1;
      end
    end
  end

  // Free rows per group
  logic [FREE_COUNT_WIDTH-1:0] free_owned[CELL_GROUPS];

  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      free_owned[group] = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (owner_q[group*ROWS+row] == OWNER_FREE) free_owned[group] += 1'b1;
      end
    end
  end

  // Reachability targets, each run as a check that must fail
`ifdef REACH_RELEASE
  always @(posedge clk) begin
    if (rst_n) begin
      reach_target :
      assert (!(release_valid[watch_first[PTR_WIDTH-1:ROW_WIDTH]] &&
                release_cell[watch_first[PTR_WIDTH-1:ROW_WIDTH]] == watch_first));
    end
  end
`endif

  // Properties
  always @(posedge clk) begin
    assume (watch_first != watch_second);
    if (rst_n) begin
      // A write takes a free row
      if (write_valid) begin
        a_write_free : assert (owner_q[write_cell] == OWNER_FREE);
      end

      for (int out = 0; out < NUM_LINKS; out++) begin
        if (read_valid[out]) begin
          // A read takes a queued row of its own queue, and never passes an older row
          assert (owner_q[read_cell[out]] == OWNER_QUEUE);
          assert (queue_of_q[read_cell[out]] == read_queue[out]);
          assert (!(read_cell[out] == watch_second && watch_ahead_q));
        end
      end

      // A unicast read is its row's last reference, so the row is freed two
      // cycles after the read grant, once slice 0 has compared the count
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (read_past_q[RELEASE_DELAY-1][out]) begin
          assert (release_valid[read_past_cell_q[RELEASE_DELAY-1][out][PTR_WIDTH-1:ROW_WIDTH]] &&
                  release_cell[read_past_cell_q[RELEASE_DELAY-1][out][PTR_WIDTH-1:ROW_WIDTH]] ==
                  read_past_cell_q[RELEASE_DELAY-1][out]);
        end
      end

      for (int group = 0; group < CELL_GROUPS; group++) begin
        // A row goes back only after its read, or as a bad cell's row that
        // was never linked, and the free count matches
        if (release_valid[group]) begin
          assert (owner_q[release_cell[group]] == OWNER_READ);
        end
        if (bad_valid[group]) begin
          assert (owner_q[bad_cell[group]] == OWNER_QUEUE);
        end
        assert (u_buffer.free_count[group] == free_owned[group]);
      end
    end
  end

endmodule
