// VOQ buffer manager cell ownership and queue order

module ats_formal_bm #(
    parameter int VOQ_CELLS = 8,
    parameter int NUM_QUEUES = 2
) (
    input logic                                    clk,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0]      pop_request,
    input logic                                    splice_request,
    input logic [1:0]                              splice_lane,
    input logic [$clog2(NUM_QUEUES)-1:0]           splice_queue,
    input logic                                    deq_request,
    input logic [$clog2(NUM_QUEUES)-1:0]           deq_queue,
    input logic                                    free_request,
    input logic [$clog2(VOQ_CELLS)-1:0]            free_cell
);

  import ats_pkg::*;

  localparam int LANES = NUM_HOST_PORTS;
  localparam int LANE_BITS = $clog2(LANES);
  localparam int PTR_WIDTH = $clog2(VOQ_CELLS);
  localparam int LANE_CELLS = VOQ_CELLS / LANES;
  localparam int POOL_COUNT_WIDTH = $clog2(LANE_CELLS + 1);
  localparam int OPEN_WIDTH = $clog2(VOQ_CELLS + 1);
  localparam int QUEUE_WIDTH = $clog2(NUM_QUEUES);
  localparam int LIST_WIDTH = $clog2(VOQ_CELLS + 1);
  localparam int SUBLISTS = BM_SUBLISTS;

  if (NUM_QUEUES < 2) begin : gen_queue_check
    $error("ats_formal_bm needs two queues or more");
  end

  typedef enum logic [1:0] {
    OWNER_POOL   = 2'd0,
    OWNER_PACKER = 2'd1,
    OWNER_QUEUE  = 2'd2,
    OWNER_READ   = 2'd3
  } owner_e;

  logic init_q = 1'b1;
  logic rst_n;

  always @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Unit under proof: the pools and the linked lists
  logic [LANES-1:0] pool_valid;
  logic [LANES-1:0][PTR_WIDTH-1:0] pool_cell;
  logic [LANES-1:0][POOL_COUNT_WIDTH-1:0] pool_count;
  logic pool_init_done;
  logic [LANES-1:0] pool_pop;
  logic free_valid;

  logic splice_valid;
  packer_bm_splice_t splice;
  logic [LANES-1:0] link_valid;
  packer_bm_link_t [LANES-1:0] link;
  logic [LANES-1:0][LANES-1:0] link_ready;
  logic deq_valid;
  dequeue_req_t deq;
  logic rsp_valid;
  dequeue_rsp_t rsp;
  logic seg_valid;
  seg_enqueue_t seg;
  logic [NUM_QUEUES-1:0] queue_over;
  logic [NUM_CLASSES-1:0] class_over;
  logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] class_count;
  logic [CELL_COUNT_WIDTH-1:0] queued_total;
  logic [CELL_COUNT_WIDTH-1:0] stat_queue_count;

  ats_fi_voq_bm_pool #(
      .VOQ_CELLS  (VOQ_CELLS),
      .COUNT_WIDTH(POOL_COUNT_WIDTH)
  ) u_pool (
      .clk       (clk),
      .rst_n     (rst_n),
      .free_valid(free_valid),
      .free_cell (free_cell),
      .pop       (pool_pop),
      .cell_valid(pool_valid),
      .cell_ptr  (pool_cell),
      .count     (pool_count),
      .init_done (pool_init_done)
  );

  ats_fi_voq_bm_queues #(
      .NUM_FI    (4),
      .VOQ_CELLS (VOQ_CELLS),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_queues (
      .clk             (clk),
      .rst_n           (rst_n),
      .splice_valid    (splice_valid),
      .splice          (splice),
      .link_valid      (link_valid),
      .link            (link),
      .link_ready      (link_ready),
      .count_event     ('0),
      .deq_valid       (deq_valid),
      .deq             (deq),
      .deq_read_voq    (deq.voq),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp),
      .seg_valid       (seg_valid),
      .seg             (seg),
      .queue_limit     ('1),
      .class_limit     ('1),
      .stop_margin     ('0),
      .stop_hysteresis ('0),
      .queue_over      (queue_over),
      .host_stop       (),
      .class_over      (class_over),
      .class_count     (class_count),
      .queued_total    (queued_total),
      .stat_queue_index('0),
      .stat_queue_count(stat_queue_count)
  );

  // Ghost state: owner and queue of every cell, order and marks of two watched cells
  logic [PTR_WIDTH-1:0] watch_first;
  logic [PTR_WIDTH-1:0] watch_second;

  owner_e owner_q[VOQ_CELLS];
  logic [QUEUE_WIDTH-1:0] queue_of_q[VOQ_CELLS];
  logic [PTR_WIDTH-1:0] open_cell_q[LANES][VOQ_CELLS];
  logic [OPEN_WIDTH-1:0] open_len_q[LANES];
  logic [LIST_WIDTH-1:0] announced_q[NUM_QUEUES];
  logic watch_start_q;
  logic watch_end_q;
  logic watch_ahead_q;
  logic [LANES-1:0][1:0] link_age_q;

  // Hold the watched cells from an open initial value
  always @(posedge clk) begin
    watch_first  <= watch_first;
    watch_second <= watch_second;
  end

  initial begin
    for (int lane = 0; lane < LANES; lane++) link_age_q[lane] = 2'd2;
    for (int index = 0; index < VOQ_CELLS; index++) owner_q[index] = OWNER_POOL;
    for (int lane = 0; lane < LANES; lane++) open_len_q[lane] = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) announced_q[queue] = '0;
    watch_ahead_q = 1'b0;
  end

  // Packer model: pops extend the open segment of the port, and a splice
  // hands it over two cycles after the port's last link at the earliest, as
  // the packer's close queue and the manager's splice register do. A new
  // cell is linked behind the cell SUBLISTS places back. The segment that
  // leaves is the open one with the cell popped in the same cycle, which
  // the packer's rule keeps empty.
  logic [LANES-1:0] pop_taken;
  logic [LANES-1:0] pop_link_ok;
  logic [LANES-1:0] link_due;
  logic [PTR_WIDTH-1:0] seg_cell[LANES][VOQ_CELLS];
  logic [OPEN_WIDTH-1:0] seg_len[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_pop
    assign link_due[lane] = open_len_q[lane] >= OPEN_WIDTH'(SUBLISTS);
    assign pop_link_ok[lane] = !link_due[lane] ||
        link_ready[lane][open_cell_q[lane][open_len_q[lane]-SUBLISTS][LANE_BITS-1:0]];
  end

  assign pool_pop = rst_n ? (pop_request & pop_link_ok) : '0;
  assign pop_taken = pool_pop & pool_valid;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      seg_len[lane] = open_len_q[lane] + OPEN_WIDTH'(pop_taken[lane]);
      for (int slot = 0; slot < VOQ_CELLS; slot++) begin
        seg_cell[lane][slot] = (slot < int'(open_len_q[lane])) ? open_cell_q[lane][slot] :
            pool_cell[lane];
      end
    end
  end

  assign splice_valid = rst_n && splice_request && seg_len[splice_lane] != '0 &&
      link_age_q[splice_lane] != 2'd0 &&
      !pop_taken[splice_lane];

  always_comb begin
    splice = '0;
    splice.voq.traffic_class = CLASS_WIDTH'(splice_queue);
    for (int k = 0; k < SUBLISTS; k++) begin
      if (k < int'(seg_len[splice_lane])) begin
        splice.head[k] = CELL_PTR_WIDTH'(seg_cell[splice_lane][k]);
        splice.tail[k] = CELL_PTR_WIDTH'(seg_cell[splice_lane][int'(seg_len[splice_lane])-1-k]);
      end
    end
    splice.cells = SEG_LEN_WIDTH'(seg_len[splice_lane]);
  end

  // Link the popped cell
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_link
    assign link_valid[lane] = pop_taken[lane] && link_due[lane];
    assign link[lane].cell_ptr = CELL_PTR_WIDTH'(open_cell_q[lane][open_len_q[lane]-SUBLISTS]);
    assign link[lane].next_ptr = CELL_PTR_WIDTH'(pool_cell[lane]);
  end

  // Scheduler: dequeue only cells announced by segment notices
  assign deq_valid = rst_n && deq_request && announced_q[deq_queue] != '0;

  always_comb begin
    deq = '0;
    deq.voq.traffic_class = CLASS_WIDTH'(deq_queue);
  end

  // Spray: free only cells it has read
  assign free_valid = rst_n && free_request && owner_q[free_cell] == OWNER_READ;

  // Track owners, open segments and queue contents
  logic [QUEUE_WIDTH-1:0] rsp_queue;
  logic [QUEUE_WIDTH-1:0] seg_queue;

  assign rsp_queue = QUEUE_WIDTH'(rsp.voq.traffic_class);
  assign seg_queue = QUEUE_WIDTH'(seg.voq.traffic_class);

  // Splice holding the second watched cell, behind the first
  logic splice_holds_second;
  logic splice_queue_holds_first;

  always_comb begin
    logic first_seen;
    splice_holds_second = 1'b0;
    first_seen = owner_q[watch_first] == OWNER_QUEUE && queue_of_q[watch_first] == splice_queue &&
        !(rsp_valid && rsp.cell_ptr[PTR_WIDTH-1:0] == watch_first);
    splice_queue_holds_first = 1'b0;
    for (int slot = 0; slot < VOQ_CELLS; slot++) begin
      if (slot < int'(seg_len[splice_lane])) begin
        if (seg_cell[splice_lane][slot] == watch_second) begin
          splice_holds_second = 1'b1;
          splice_queue_holds_first = first_seen;
        end
        if (seg_cell[splice_lane][slot] == watch_first) first_seen = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (free_valid) owner_q[free_cell] <= OWNER_POOL;

      for (int lane = 0; lane < LANES; lane++) begin
        if (link_valid[lane]) link_age_q[lane] <= 2'd0;
        else if (link_age_q[lane] != 2'd2) link_age_q[lane] <= link_age_q[lane] + 1'b1;
        if (pop_taken[lane]) owner_q[pool_cell[lane]] <= OWNER_PACKER;
        if (splice_valid && splice_lane == LANE_BITS'(lane)) begin
          open_len_q[lane] <= '0;
        end else if (pop_taken[lane]) begin
          open_cell_q[lane][open_len_q[lane]] <= pool_cell[lane];
          open_len_q[lane] <= open_len_q[lane] + 1'b1;
        end
      end

      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        announced_q[queue] <= announced_q[queue] +
            ((seg_valid && seg_queue == QUEUE_WIDTH'(queue)) ? LIST_WIDTH'(seg.cells) : '0) -
            LIST_WIDTH'(deq_valid && deq_queue == QUEUE_WIDTH'(queue));
      end

      // Splice: the segment joins its queue in chain order
      if (splice_valid) begin
        for (int slot = 0; slot < VOQ_CELLS; slot++) begin
          if (slot < int'(seg_len[splice_lane])) begin
            owner_q[seg_cell[splice_lane][slot]] <= OWNER_QUEUE;
            queue_of_q[seg_cell[splice_lane][slot]] <= splice_queue;
            if (seg_cell[splice_lane][slot] == watch_first) begin
              watch_start_q <= (slot == 0);
              watch_end_q   <= (slot == int'(seg_len[splice_lane]) - 1);
            end
          end
        end
      end

      // The first watched cell is ahead of the second once both sit in one queue in that order
      if (rsp_valid && rsp.cell_ptr[PTR_WIDTH-1:0] == watch_first) begin
        watch_ahead_q <= 1'b0;
      end else if (splice_valid && splice_holds_second && splice_queue_holds_first) begin
        watch_ahead_q <= 1'b1;
      end

      if (rsp_valid) owner_q[rsp.cell_ptr[PTR_WIDTH-1:0]] <= OWNER_READ;
    end
  end

  // Pool contents
  logic [POOL_COUNT_WIDTH-1:0] pool_owned[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pool_owned[lane] = '0;
      for (int index = 0; index < VOQ_CELLS; index++) begin
        if (index % LANES == lane && owner_q[index] == OWNER_POOL) pool_owned[lane] += 1'b1;
      end
    end
  end

  // Reachability targets, each run as a check that must fail
`ifdef REACH_REFILL
  always @(posedge clk) if (rst_n) reach_target : assert (!(free_valid && free_cell == watch_first));
`endif
`ifdef REACH_ORDER
  always @(posedge clk) begin
    if (rst_n) begin
      reach_target : assert (!(rsp_valid && rsp.cell_ptr[PTR_WIDTH-1:0] == watch_second &&
                owner_q[watch_first] == OWNER_READ && queue_of_q[watch_first] == rsp_queue));
    end
  end
`endif

`ifdef REACH_PREFETCH
  // A dequeue whose head the next-cell read of the dequeue two ahead found
  always @(posedge clk) begin
    if (rst_n) reach_target : assert (!(u_queues.d1_valid_q && u_queues.d1_from_next &&
                                            u_queues.d3_in_segment_q));
  end
`endif

  // A spliced segment has given every link inside it a cycle before its
  // splice or earlier, which the read timing of the next-cell table needs
  logic [VOQ_CELLS-1:0] linked_q;

  initial linked_q = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (pop_taken[lane]) linked_q[pool_cell[lane]] <= 1'b0;
        if (link_valid[lane]) linked_q[link[lane].cell_ptr[PTR_WIDTH-1:0]] <= 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < VOQ_CELLS; slot++) begin : gen_linked
    always @(posedge clk) begin
      if (rst_n && splice_valid && slot + SUBLISTS < int'(seg_len[splice_lane])) begin
        a_splice_linked : assert (linked_q[seg_cell[splice_lane][slot]]);
      end
    end
  end

  // A next-cell read finds its link in the table: not written in the same
  // cycle and no longer waiting in a port's slot
  logic [LANE_BITS-1:0] read_lane;
  logic [PTR_WIDTH-LANE_BITS-1:0] read_index;

  assign read_lane  = u_queues.u_links.read_cell[LANE_BITS-1:0];
  assign read_index = u_queues.u_links.read_cell[PTR_WIDTH-1:LANE_BITS];

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_landed
    always @(posedge clk) begin
      if (rst_n && u_queues.u_links.read_valid && read_lane == LANE_BITS'(lane)) begin
        if (u_queues.u_links.lane_write[lane]) begin
          a_no_relink : assert (u_queues.u_links.lane_write_index[lane] != read_index);
        end
      end
    end

    for (genvar port = 0; port < LANES; port++) begin : gen_port
      always @(posedge clk) begin
        if (rst_n && u_queues.u_links.read_valid && read_lane == LANE_BITS'(lane)) begin
          if (u_queues.u_links.slot_valid[port][lane]) begin
            a_link_landed : assert (u_queues.u_links.slot_index[port][lane] != read_index);
          end
        end
      end
    end
  end

  // Properties
  always @(posedge clk) begin
    assume (watch_first != watch_second);
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        // A popped cell is free
        if (pop_taken[lane]) assert (owner_q[pool_cell[lane]] == OWNER_POOL);

        // No free cell is lost or counted twice
        if (pool_init_done) begin
          assert (pool_count[lane] == pool_owned[lane]);
        end
      end

      // A dequeue returns the queue head in splice order with its segment marks
      if (rsp_valid) begin
        a_rsp_owned : assert (owner_q[rsp.cell_ptr[PTR_WIDTH-1:0]] == OWNER_QUEUE);
        a_rsp_queue : assert (queue_of_q[rsp.cell_ptr[PTR_WIDTH-1:0]] == rsp_queue);
        a_rsp_order : assert (!(rsp.cell_ptr[PTR_WIDTH-1:0] == watch_second && watch_ahead_q));
        if (rsp.cell_ptr[PTR_WIDTH-1:0] == watch_first) begin
          a_rsp_start : assert (rsp.seg_start == watch_start_q);
          a_rsp_end : assert (rsp.seg_end == watch_end_q);
        end
      end
    end
  end

endmodule
