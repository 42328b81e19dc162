// PE shared buffer

module ats_pe_buffer
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int PE_CELLS  = 256
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Only the slot flag and phase are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                                         frame,
    /* verilator lint_on UNUSEDSIGNAL */
    // cell writes, per input link
    input  logic          [NUM_LINKS-1:0]                  ingress_buffer_start_valid,
    input  pe_cell_desc_t [NUM_LINKS-1:0]                  ingress_buffer_start,
    input  logic          [NUM_LINKS-1:0][ BEAT_WIDTH-1:0] ingress_buffer_beat,
    input  logic          [NUM_LINKS-1:0]                  ingress_buffer_good,
    output logic          [NUM_LINKS-1:0]                  buffer_ingress_full_drop,
    // queue state and picks, per output link
    output logic          [NUM_LINKS-1:0][NUM_CLASSES-1:0] buffer_sched_uc_ready,
    output logic          [NUM_LINKS-1:0][NUM_CLASSES-1:0] buffer_sched_mc_ready,
    input  logic          [NUM_LINKS-1:0]                  sched_buffer_pick_valid,
    input  pe_pick_t      [NUM_LINKS-1:0]                  sched_buffer_pick,
    output logic          [NUM_LINKS-1:0]                  buffer_sched_pick_ready,
    // cells toward each output link
    input  logic          [NUM_LINKS-1:0]                  link_buffer_up,
    input  logic          [NUM_LINKS-1:0]                  link_buffer_cell_ready,
    output logic          [NUM_LINKS-1:0]                  buffer_link_beat_valid,
    output cell_beat_t    [NUM_LINKS-1:0]                  buffer_link_beat,
    output logic          [NUM_LINKS-1:0]                  buffer_cell_sent,
    output logic          [NUM_LINKS-1:0]                  buffer_cell_discarded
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

  if (PE_CELLS % ROWS != 0 || CELL_GROUPS < LANES || (1 << GROUP_INDEX_WIDTH) != CELL_GROUPS ||
      NUM_LINKS > MAX_LINKS || (1 << OUTPUT_INDEX_WIDTH) != NUM_LINKS) begin : gen_size_check
    $error("ats_pe_buffer: unsupported NUM_LINKS and PE_CELLS");
  end

  // Lanes: in a data slot of phase p, lane j carries input p + 8j
  logic [PHASE_WIDTH-1:0] phase_now;
  logic [LANES-1:0] lane_req;
  pe_cell_desc_t [LANES-1:0] lane_desc;
  logic [LANES-1:0] lane_grant;
  logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] lane_group;
  logic [LANES-1:0][ROW_WIDTH-1:0] lane_row;
  logic [LANES-1:0] lane_drop;
  logic [LANES-1:0][PTR_WIDTH-1:0] lane_ptr;
  // Free counts, write and read flags and queue counts are only watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CELL_GROUPS-1:0] write_mask;
  logic [CELL_GROUPS-1:0][FREE_COUNT_WIDTH-1:0] free_count;
  logic [CELL_GROUPS-1:0] group_read_valid;
  logic [NUM_LINKS-1:0][QUEUES_PER_OUTPUT-1:0][COUNT_WIDTH-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Phase of the start of the write at each slice
  logic [PHASE_WIDTH-1:0] beat_phase_q[BEATS_PER_CELL];
  logic [BEATS_PER_CELL-1:0][LANES-1:0][BEAT_WIDTH-1:0] lane_beat;

  // Writes in flight, linked or released once their last beat is in
  logic [LANES-1:0][BEATS_PER_CELL-1:0] write_valid_q;
  pe_cell_desc_t write_desc_q[LANES][BEATS_PER_CELL];
  logic [PTR_WIDTH-1:0] write_ptr_q[LANES][BEATS_PER_CELL];
  logic [LANES-1:0] lane_good;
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
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] group_start_row;
  logic [CELL_GROUPS-1:0][PORT_WIDTH-1:0] group_start_port;
  logic [CELL_GROUPS-1:0][BEATS_PER_CELL-1:0][BEAT_WIDTH-1:0] group_rdata;
  logic [CELL_GROUPS-1:0][PTR_WIDTH-1:0] group_read_next;
  logic [CELL_GROUPS-1:0] group_free_valid;
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] group_free_row;

  // Queues
  logic [LANES-1:0] link_valid;
  logic [LANES-1:0][PTR_WIDTH-1:0] link_ptr;
  logic [LANES-1:0][PTR_WIDTH-1:0] link_next;
  logic [NUM_LINKS-1:0][QUEUES_PER_OUTPUT-1:0] queue_nonempty;
  logic [NUM_LINKS-1:0][QUEUES_PER_OUTPUT-1:0][PTR_WIDTH-1:0] queue_head;

  // Outputs
  logic [NUM_LINKS-1:0] arb_req;
  logic [NUM_LINKS-1:0] arb_urgent;
  logic [NUM_LINKS-1:0][GROUP_INDEX_WIDTH-1:0] arb_group;
  logic [NUM_LINKS-1:0][ROW_WIDTH-1:0] arb_row;
  logic [NUM_LINKS-1:0] arb_grant;
  logic [CELL_GROUPS-1:0] read_valid;
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] read_row;
  logic [NUM_LINKS-1:0] deq_valid;
  logic [NUM_LINKS-1:0][QUEUE_INDEX_WIDTH-1:0] deq_index;
  logic [NUM_LINKS-1:0][GROUP_INDEX_WIDTH-1:0] deq_group;
  logic [NUM_LINKS-1:0][PTR_WIDTH-1:0] deq_next;

  assign phase_now = frame.data_slot_index[PHASE_WIDTH-1:0];

  // Gather the inputs that start in this slot. An input starts only in its
  // own phase slot, so the lane takes the OR of its inputs and the frame
  // stays off this path.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_req[lane]  = 1'b0;
      lane_desc[lane] = '0;
      for (int phase = 0; phase < PHASES; phase++) begin
        if (phase + PHASES * lane < NUM_LINKS && ingress_buffer_start_valid[phase+PHASES*lane]) begin
          lane_req[lane]  = 1'b1;
          lane_desc[lane] = lane_desc[lane] | ingress_buffer_start[phase+PHASES*lane];
        end
      end
    end
  end

  // Hand drops back to their inputs
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        if (phase + PHASES * lane < NUM_LINKS) begin
          buffer_ingress_full_drop[phase+PHASES*lane] = ingress_buffer_start_valid[phase+PHASES*lane]
              && lane_drop[lane];
        end
      end
      lane_ptr[lane] = {lane_group[lane], lane_row[lane]};
    end
  end

  ats_pe_buffer_alloc #(
      .CELL_GROUPS      (CELL_GROUPS),
      .LANES            (LANES),
      .ROWS             (ROWS),
      .GROUP_INDEX_WIDTH(GROUP_INDEX_WIDTH),
      .ROW_WIDTH        (ROW_WIDTH),
      .FREE_COUNT_WIDTH (FREE_COUNT_WIDTH)
  ) u_alloc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lane_alloc_req        (lane_req),
      .alloc_lane_grant      (lane_grant),
      .alloc_lane_group      (lane_group),
      .alloc_lane_row        (lane_row),
      .alloc_lane_drop       (lane_drop),
      .alloc_write_mask          (write_mask),
      .arb_alloc_read_mask       (read_valid),
      .group_alloc_free_valid    (group_free_valid),
      .group_alloc_free_row      (group_free_row),
      .commit_alloc_release_valid(release_valid),
      .commit_alloc_release_row  (release_row),
      .alloc_free_count          (free_count)
  );

  // Track the phase behind each slice so the beats can be steered. The
  // phase moves every cycle, so the shift has no enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int beat = 0; beat < BEATS_PER_CELL; beat++) beat_phase_q[beat] <= '0;
    end else begin
      beat_phase_q[0] <= phase_now;
      for (int beat = 1; beat < BEATS_PER_CELL; beat++) beat_phase_q[beat] <= beat_phase_q[beat-1];
    end
  end

  // Beat of every lane at every slice
  always_comb begin
    for (int beat = 0; beat < BEATS_PER_CELL; beat++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_beat[beat][lane] = '0;
        for (int phase = 0; phase < PHASES; phase++) begin
          if (phase + PHASES * lane < NUM_LINKS && int'(beat_phase_q[beat]) == phase) begin
            lane_beat[beat][lane] = ingress_buffer_beat[phase+PHASES*lane];
          end
        end
      end
    end
  end

  // Write pipeline; the verdict of a cell comes with its last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int beat = 0; beat < BEATS_PER_CELL; beat++) begin
          write_desc_q[lane][beat] <= '0;
          write_ptr_q[lane][beat]  <= '0;
        end
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_grant[lane] || write_valid_q[lane] != '0) begin
          write_valid_q[lane] <= {write_valid_q[lane][BEATS_PER_CELL-2:0], lane_grant[lane]};
        end
        if (lane_grant[lane]) begin
          write_desc_q[lane][0] <= lane_desc[lane];
          write_ptr_q[lane][0]  <= lane_ptr[lane];
        end
        for (int beat = 1; beat < BEATS_PER_CELL; beat++) begin
          if (write_valid_q[lane][beat-1]) begin
            write_desc_q[lane][beat] <= write_desc_q[lane][beat-1];
            write_ptr_q[lane][beat]  <= write_ptr_q[lane][beat-1];
          end
        end
      end
    end
  end

  // Link a good cell into its queue, release the row of a bad one
  always_comb begin
    release_valid = '0;
    for (int group = 0; group < CELL_GROUPS; group++) release_row[group] = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [PTR_WIDTH-1:0] ptr;
      lane_good[lane] = 1'b0;
      for (int phase = 0; phase < PHASES; phase++) begin
        if (phase + PHASES * lane < NUM_LINKS && int'(beat_phase_q[BEATS_PER_CELL-1]) == phase) begin
          lane_good[lane] = ingress_buffer_good[phase+PHASES*lane];
        end
      end
      ptr = write_ptr_q[lane][BEATS_PER_CELL-1];
      commit_link[lane] = write_valid_q[lane][BEATS_PER_CELL-1] && lane_good[lane];
      commit_desc[lane] = write_desc_q[lane][BEATS_PER_CELL-1];
      commit_ptr[lane]  = ptr;
      if (write_valid_q[lane][BEATS_PER_CELL-1] && !lane_good[lane]) begin
        release_valid[ptr[PTR_WIDTH-1:ROW_WIDTH]] = 1'b1;
        release_row[ptr[PTR_WIDTH-1:ROW_WIDTH]]   = ptr[ROW_WIDTH-1:0];
      end
    end
  end

  // Access starts: reads take their groups first, and writes are given
  // groups that no read starts in
  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      group_start_valid[group] = read_valid[group];
      group_start_write[group] = 1'b0;
      group_start_row[group]   = read_row[group];
      group_start_port[group]  = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_grant[lane] && int'(lane_group[lane]) == group) begin
          group_start_valid[group] = 1'b1;
          group_start_write[group] = 1'b1;
          group_start_row[group]   = lane_row[lane];
          group_start_port[group]  = PORT_WIDTH'(lane);
        end
      end
    end
  end

  for (genvar group = 0; group < CELL_GROUPS; group++) begin : gen_group
    ats_pe_buffer_group #(
        .GROUP_INDEX      (group),
        .LANES            (LANES),
        .PORT_WIDTH       (PORT_WIDTH),
        .GROUP_INDEX_WIDTH(GROUP_INDEX_WIDTH),
        .ROWS             (ROWS),
        .ROW_WIDTH        (ROW_WIDTH),
        .PTR_WIDTH        (PTR_WIDTH)
    ) u_group (
        .clk              (clk),
        .rst_n            (rst_n),
        .start_valid      (group_start_valid[group]),
        .start_write      (group_start_write[group]),
        .start_row        (group_start_row[group]),
        .start_port       (group_start_port[group]),
        .lane_group_beat  (lane_beat),
        .release_valid    (release_valid[group]),
        .release_row      (release_row[group]),
        .queue_link_valid (link_valid),
        .queue_link_ptr   (link_ptr),
        .queue_link_next  (link_next),
        .group_slice_rdata(group_rdata[group]),
        .group_read_valid (group_read_valid[group]),
        .group_read_next  (group_read_next[group]),
        .group_free_valid (group_free_valid[group]),
        .group_free_row   (group_free_row[group])
    );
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
      .output_queue_deq_valid(deq_valid),
      .output_queue_deq_index(deq_index),
      .group_queue_deq_next  (deq_next),
      .queue_link_valid      (link_valid),
      .queue_link_ptr        (link_ptr),
      .queue_link_next       (link_next),
      .queue_nonempty        (queue_nonempty),
      .queue_head            (queue_head),
      .queue_count           (queue_count)
  );

  always_comb begin
    for (int out = 0; out < NUM_LINKS; out++) begin
      buffer_sched_uc_ready[out] = queue_nonempty[out][NUM_CLASSES-1:0];
      buffer_sched_mc_ready[out] = queue_nonempty[out][QUEUES_PER_OUTPUT-1:NUM_CLASSES];
    end
  end

  ats_pe_buffer_read_arb #(
      .NUM_OUTPUTS      (NUM_LINKS),
      .LANES            (LANES),
      .CELL_GROUPS      (CELL_GROUPS),
      .ROW_WIDTH        (ROW_WIDTH),
      .GROUP_INDEX_WIDTH(GROUP_INDEX_WIDTH)
  ) u_read_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .output_arb_req   (arb_req),
      .output_arb_urgent(arb_urgent),
      .output_arb_group (arb_group),
      .output_arb_row   (arb_row),
      .arb_output_grant (arb_grant),
      .arb_group_valid  (read_valid),
      .arb_group_row    (read_row),
      .arb_lane_valid   (lane_read_valid),
      .arb_lane_group   (lane_read_group)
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
        .QUEUE_INDEX_WIDTH(QUEUE_INDEX_WIDTH)
    ) u_output (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .sched_output_pick_valid(sched_buffer_pick_valid[out]),
        .sched_output_pick      (sched_buffer_pick[out]),
        .output_sched_pick_ready(buffer_sched_pick_ready[out]),
        .queue_output_head      (queue_head[out]),
        .output_arb_req         (arb_req[out]),
        .output_arb_urgent      (arb_urgent[out]),
        .output_arb_group       (arb_group[out]),
        .output_arb_row         (arb_row[out]),
        .arb_output_grant       (arb_grant[out]),
        .output_queue_deq_valid (deq_valid[out]),
        .output_queue_deq_index (deq_index[out]),
        .output_queue_deq_group (deq_group[out]),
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
