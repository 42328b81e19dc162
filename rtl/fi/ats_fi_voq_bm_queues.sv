// VOQ linked lists

module ats_fi_voq_bm_queues #(
    parameter int NUM_FI = 64,
    parameter int VOQ_CELLS = 1024,
    parameter int NUM_QUEUES = NUM_FI * ats_pkg::NUM_CLASSES + ats_pkg::NUM_CLASSES,
    parameter int PTR_WIDTH = $clog2(VOQ_CELLS),
    parameter int QUEUE_WIDTH = $clog2(NUM_QUEUES)
) (
    input logic clk,
    input logic rst_n,
    input logic splice_valid,
    input ats_pkg::packer_bm_splice_t splice,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] link_valid,
    input ats_pkg::packer_bm_link_t [ats_pkg::NUM_HOST_PORTS-1:0] link,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::NUM_HOST_PORTS-1:0] link_ready,
    input ats_pkg::packer_bm_count_t [ats_pkg::NUM_HOST_PORTS-1:0] count_event,
    input logic deq_valid,
    input ats_pkg::dequeue_req_t deq,
    output logic rsp_valid,
    output ats_pkg::dequeue_rsp_t rsp,
    output logic seg_valid,
    output ats_pkg::seg_enqueue_t seg,
    input logic [ats_pkg::CELL_COUNT_WIDTH-1:0] queue_limit,
    input logic [ats_pkg::NUM_CLASSES-1:0][ats_pkg::CELL_COUNT_WIDTH-1:0] class_limit,
    input logic [ats_pkg::CELL_COUNT_WIDTH-1:0] stop_margin,
    input logic [ats_pkg::CELL_COUNT_WIDTH-1:0] stop_hysteresis,
    output logic [NUM_QUEUES-1:0] queue_over,
    output logic [NUM_QUEUES-1:0] host_stop,
    output logic [ats_pkg::NUM_CLASSES-1:0] class_over,
    output logic [ats_pkg::NUM_CLASSES-1:0][ats_pkg::CELL_COUNT_WIDTH-1:0] class_count,
    output logic [ats_pkg::CELL_COUNT_WIDTH-1:0] queued_total,
    input logic [QUEUE_WIDTH-1:0] stat_queue_index,
    output logic [ats_pkg::CELL_COUNT_WIDTH-1:0] stat_queue_count
);

  import ats_pkg::*;

  localparam int LANES = NUM_HOST_PORTS;
  localparam int LANE_BITS = $clog2(LANES);
  localparam int LANE_CELLS = VOQ_CELLS / LANES;
  localparam int INDEX_WIDTH = PTR_WIDTH - LANE_BITS;
  localparam int NEXT_FLOP_BITS = 4096;
  localparam int QUEUE_SLOTS = 1 << QUEUE_WIDTH;

  typedef struct packed {
    logic [PTR_WIDTH-1:0]     head;
    logic [SEG_LEN_WIDTH-1:0] cells;
  } seg_ref_t;

  // Head of a queue: cell, cells left in its segment, first of its segment
  typedef struct packed {
    logic [PTR_WIDTH-1:0]     head;
    logic [SEG_LEN_WIDTH-1:0] left;
    logic                     first;
  } head_state_t;

  function automatic logic [QUEUE_WIDTH-1:0] queue_index(voq_id_t voq);
    if (voq.mcast) return QUEUE_WIDTH'(NUM_FI * NUM_CLASSES) + QUEUE_WIDTH'(voq.traffic_class);
    return QUEUE_WIDTH'({voq.dst_fi, voq.traffic_class});
  endfunction

  // Occupancy per queue, and a queue emptied and spliced again since its head was read
  logic [CELL_COUNT_WIDTH-1:0] count_q[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] empty_q;
  logic [NUM_QUEUES-1:0] stale_q;

  // Per-queue flags padded to every index value, so a read by queue number
  // is a plain balanced multiplexer with nothing past the end
  logic [QUEUE_SLOTS-1:0] empty_slots;
  logic [QUEUE_SLOTS-1:0] stale_slots;

  assign empty_slots = {{(QUEUE_SLOTS - NUM_QUEUES) {1'b1}}, empty_q};
  assign stale_slots = {{(QUEUE_SLOTS - NUM_QUEUES) {1'b0}}, stale_q};

  // ---------------------------------------------------------------------------
  // Splice segments
  // ---------------------------------------------------------------------------
  logic [QUEUE_WIDTH-1:0] s0_queue;
  logic s1_valid_q;
  packer_bm_splice_t s1_q;
  logic [QUEUE_WIDTH-1:0] s1_queue_q;
  logic [PTR_WIDTH-1:0] tail_rdata;
  logic [PTR_WIDTH-1:0] s1_tail;
  logic s1_empty;
  logic tail_read;

  logic last_tail_valid_q;
  logic [QUEUE_WIDTH-1:0] last_tail_queue_q;
  logic [PTR_WIDTH-1:0] last_tail_cell_q;

  assign s0_queue  = queue_index(splice.voq);

  // Skip a read of the tail being written, the forward covers it
  assign tail_read = splice_valid && !(s1_valid_q && s1_queue_q == s0_queue);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= splice_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (splice_valid) begin
      s1_q       <= splice;
      s1_queue_q <= s0_queue;
    end
  end

  ats_ram_1r1w #(
      .DATA_WIDTH(PTR_WIDTH),
      .DEPTH     (NUM_QUEUES)
  ) u_tail_ram (
      .clk    (clk),
      .rd_en  (tail_read),
      .rd_addr(s0_queue),
      .rd_data(tail_rdata),
      .wr_en  (s1_valid_q),
      .wr_addr(s1_queue_q),
      .wr_data(s1_q.tail[PTR_WIDTH-1:0])
  );

  // Forward the tail written in the last cycle
  assign s1_tail = (last_tail_valid_q && last_tail_queue_q == s1_queue_q) ? last_tail_cell_q : tail_rdata;
  assign s1_empty = empty_slots[s1_queue_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tail_valid_q <= 1'b0;
    end else begin
      last_tail_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      last_tail_queue_q <= s1_queue_q;
      last_tail_cell_q  <= s1_q.tail[PTR_WIDTH-1:0];
    end
  end

  // A splice onto an empty queue leaves the segment in the restart table,
  // otherwise it links the segment behind the old tail
  logic restart_write;
  logic link_write;
  seg_ref_t s1_ref;

  assign restart_write = s1_valid_q && s1_empty;
  assign link_write = s1_valid_q && !s1_empty;
  assign s1_ref = '{head: s1_q.head[PTR_WIDTH-1:0], cells: s1_q.cells};

  // Tell the scheduler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid <= 1'b0;
    end else begin
      seg_valid <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      seg.voq   <= s1_q.voq;
      seg.cells <= s1_q.cells;
      seg.group <= s1_q.voq.mcast ? s1_q.group : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Dequeue cells
  // ---------------------------------------------------------------------------
  logic [QUEUE_WIDTH-1:0] d0_queue;
  logic d1_valid_q;
  voq_id_t d1_voq_q;
  logic [QUEUE_WIDTH-1:0] d1_queue_q;
  logic d2_valid_q;
  logic [QUEUE_WIDTH-1:0] d2_queue_q;
  logic [SEG_LEN_WIDTH-1:0] d2_left_q;
  head_state_t d2_next;

  head_state_t last_head_q;

  seg_ref_t last_restart_q;

  seg_ref_t last_link_q;

  head_state_t head_rdata;
  seg_ref_t restart_rdata;
  logic head_read;
  logic restart_read;

  assign d0_queue = queue_index(deq.voq);

  // Reads that meet a write of the same entry are skipped and forwarded
  assign head_read = deq_valid && !(d2_valid_q && d2_queue_q == d0_queue);
  assign restart_read = deq_valid && !(restart_write && s1_queue_q == d0_queue);

  // Decide where the head comes from a cycle early, so the next-cell read
  // address at d1 is one multiplexer away from its sources
  logic d0_stale;
  logic d1_stale_q;
  logic d1_from_d2_q;
  logic d1_from_last_head_q;
  logic d1_from_last_restart_q;

  always_comb begin
    d0_stale = stale_slots[d0_queue];
    if (restart_write && s1_queue_q == d0_queue) begin
      d0_stale = 1'b1;
    end else if (d1_valid_q && d1_queue_q == d0_queue) begin
      d0_stale = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= deq_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (deq_valid) begin
      d1_voq_q               <= deq.voq;
      d1_queue_q             <= d0_queue;
      d1_stale_q             <= d0_stale;
      d1_from_d2_q           <= d1_valid_q && d1_queue_q == d0_queue && !d0_stale;
      d1_from_last_head_q    <= d2_valid_q && d2_queue_q == d0_queue;
      d1_from_last_restart_q <= restart_write && s1_queue_q == d0_queue;
    end
  end

  ats_ram_1r1w #(
      .DATA_WIDTH($bits(head_state_t)),
      .DEPTH     (NUM_QUEUES)
  ) u_head_ram (
      .clk    (clk),
      .rd_en  (head_read),
      .rd_addr(d0_queue),
      .rd_data(head_rdata),
      .wr_en  (d2_valid_q),
      .wr_addr(d2_queue_q),
      .wr_data(d2_next)
  );

  ats_ram_1r1w #(
      .DATA_WIDTH($bits(seg_ref_t)),
      .DEPTH     (NUM_QUEUES)
  ) u_restart_ram (
      .clk    (clk),
      .rd_en  (restart_read),
      .rd_addr(d0_queue),
      .rd_data(restart_rdata),
      .wr_en  (restart_write),
      .wr_addr(s1_queue_q),
      .wr_data(s1_ref)
  );

  // Current head: a restarted queue first, then the dequeue one or two ahead
  head_state_t d1_state;
  seg_ref_t d1_restart;

  assign d1_restart = d1_from_last_restart_q ? last_restart_q : restart_rdata;

  // The dequeue one ahead comes last, as it closes the loop from the
  // next-cell read
  always_comb begin
    if (d1_from_d2_q) begin
      d1_state = d2_next;
    end else if (d1_stale_q) begin
      d1_state = '{head: d1_restart.head, left: d1_restart.cells, first: 1'b1};
    end else if (d1_from_last_head_q) begin
      d1_state = last_head_q;
    end else begin
      d1_state = head_rdata;
    end
  end

  // Next cell inside the segment, or the next segment at its end. The read
  // address comes straight from the last read's data on back-to-back
  // dequeues of one queue, the one RAM-to-RAM path of the unit.
  logic d1_in_segment;
  logic [LANE_BITS-1:0] d1_lane;
  logic [INDEX_WIDTH-1:0] d1_index;
  logic [PTR_WIDTH-1:0] next_rdata[LANES];
  logic [LANE_BITS-1:0] d2_lane_q;
  logic d2_in_segment_q;
  logic d2_link_hit_q;

  assign d1_in_segment = (d1_state.left > SEG_LEN_WIDTH'(1));
  assign d1_lane = d1_state.head[LANE_BITS-1:0];
  assign d1_index = d1_state.head[PTR_WIDTH-1:LANE_BITS];

  // Segment links by lane, like the next cells, so the loop of back-to-back
  // dequeues never passes a macro's output multiplexer at the tested sizes
  logic [LANES-1:0][PTR_WIDTH-1:0] seg_head_rdata;
  logic [LANES-1:0][SEG_LEN_WIDTH-1:0] seg_cells_rdata;
  logic [LANE_BITS-1:0] s1_tail_lane;
  logic [INDEX_WIDTH-1:0] s1_tail_index;

  assign s1_tail_lane  = s1_tail[LANE_BITS-1:0];
  assign s1_tail_index = s1_tail[PTR_WIDTH-1:LANE_BITS];

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_seg_link
    logic write;

    assign write = link_write && s1_tail_lane == LANE_BITS'(lane);

    // Heads and lengths sit in separate tables to keep each within the flop limit
    if (LANE_CELLS * PTR_WIDTH <= NEXT_FLOP_BITS) begin : gen_flops
      logic [PTR_WIDTH-1:0] head_q[LANE_CELLS];
      logic [SEG_LEN_WIDTH-1:0] cells_q[LANE_CELLS];
      logic [PTR_WIDTH-1:0] head_read_q;
      logic [SEG_LEN_WIDTH-1:0] cells_read_q;

      always_ff @(posedge clk) begin
        if (write) begin
          head_q[s1_tail_index]  <= s1_ref.head;
          cells_q[s1_tail_index] <= s1_ref.cells;
        end
      end

      always_ff @(posedge clk) begin
        if (d1_valid_q) begin
          head_read_q  <= head_q[d1_index];
          cells_read_q <= cells_q[d1_index];
        end
      end

      assign seg_head_rdata[lane]  = head_read_q;
      assign seg_cells_rdata[lane] = cells_read_q;
    end else begin : gen_ram
      logic read;

      assign read = d1_valid_q && !(write && s1_tail_index == d1_index);

      ats_ram_1r1w #(
          .DATA_WIDTH($bits(seg_ref_t)),
          .DEPTH     (LANE_CELLS)
      ) u_seg_link_ram (
          .clk    (clk),
          .rd_en  (read),
          .rd_addr(d1_index),
          .rd_data({seg_head_rdata[lane], seg_cells_rdata[lane]}),
          .wr_en  (write),
          .wr_addr(s1_tail_index),
          .wr_data(s1_ref)
      );
    end
  end

  // Hold each port's links in one slot per lane, and write lane L from port
  // L - turn, so every lane takes one link per cycle and any port may link a
  // cell of any lane. A link waits at most four cycles. The first dequeue
  // that reads it comes at least five cycles after the port wrote it, because
  // its segment is spliced only after the beat that made the link has left
  // stage W, and the splice takes four cycles to reach d1.
  logic [LANE_BITS-1:0] link_turn_q;
  logic [LANES-1:0][LANES-1:0] slot_valid;
  logic [INDEX_WIDTH-1:0] slot_index[LANES][LANES];
  logic [PTR_WIDTH-1:0] slot_next[LANES][LANES];
  logic [LANES-1:0] lane_write;
  logic [INDEX_WIDTH-1:0] lane_write_index[LANES];
  logic [PTR_WIDTH-1:0] lane_write_next[LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_turn_q <= '0;
    end else begin
      link_turn_q <= link_turn_q + 1'b1;
    end
  end

  for (genvar port = 0; port < LANES; port++) begin : gen_link_slot
    logic [LANE_BITS-1:0] own_lane;
    logic [LANE_BITS-1:0] link_lane;

    assign own_lane  = LANE_BITS'(port) + link_turn_q;
    assign link_lane = link[port].cell_ptr[LANE_BITS-1:0];

    for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
      logic fill;
      logic valid_q;
      logic [INDEX_WIDTH-1:0] index_q;
      logic [PTR_WIDTH-1:0] next_q;

      assign fill = link_valid[port] && link_lane == LANE_BITS'(lane);
      assign link_ready[port][lane] = !valid_q || own_lane == LANE_BITS'(lane);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else if (fill) begin
          valid_q <= 1'b1;
        end else if (own_lane == LANE_BITS'(lane)) begin
          valid_q <= 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (fill) begin
          index_q <= link[port].cell_ptr[PTR_WIDTH-1:LANE_BITS];
          next_q  <= link[port].next_ptr[PTR_WIDTH-1:0];
        end
      end

      assign slot_valid[port][lane] = valid_q;
      assign slot_index[port][lane] = index_q;
      assign slot_next[port][lane]  = next_q;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [LANE_BITS-1:0] writer;
      writer = LANE_BITS'(lane) - link_turn_q;
      lane_write[lane] = slot_valid[writer][lane];
      lane_write_index[lane] = slot_index[writer][lane];
      lane_write_next[lane] = slot_next[writer][lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_next
    logic read;

    // Read every lane, and let d2 pick, so the enable waits on nothing late
    assign read = d1_valid_q && !(lane_write[lane] && lane_write_index[lane] == d1_index);

    // Keep a small table in flops of its own, read by a plain index. It
    // closes the loop of back-to-back dequeues, which missed the clock by
    // 189 ps in synthesis when the same table sat in ats_ram_1r1w.
    if (LANE_CELLS * PTR_WIDTH <= NEXT_FLOP_BITS) begin : gen_flops
      logic [PTR_WIDTH-1:0] next_q [LANE_CELLS];
      logic [PTR_WIDTH-1:0] read_q;

      always_ff @(posedge clk) begin
        if (lane_write[lane]) next_q[lane_write_index[lane]] <= lane_write_next[lane];
      end

      always_ff @(posedge clk) begin
        if (read) read_q <= next_q[d1_index];
      end

      assign next_rdata[lane] = read_q;
    end else begin : gen_ram
      ats_ram_1r1w #(
          .DATA_WIDTH(PTR_WIDTH),
          .DEPTH     (LANE_CELLS)
      ) u_next_ram (
          .clk    (clk),
          .rd_en  (read),
          .rd_addr(d1_index),
          .rd_data(next_rdata[lane]),
          .wr_en  (lane_write[lane]),
          .wr_addr(lane_write_index[lane]),
          .wr_data(lane_write_next[lane])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid_q <= 1'b0;
    end else begin
      d2_valid_q <= d1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d1_valid_q) begin
      d2_queue_q      <= d1_queue_q;
      d2_left_q       <= d1_state.left;
      d2_in_segment_q <= d1_in_segment;
      d2_lane_q       <= d1_lane;
      d2_link_hit_q   <= link_write && s1_tail == d1_state.head;
    end
  end

  // Find the new head
  seg_ref_t d2_link;

  assign d2_link = d2_link_hit_q ? last_link_q : '{
          head: seg_head_rdata[d2_lane_q],
          cells: seg_cells_rdata[d2_lane_q]
      };

  always_comb begin
    if (d2_in_segment_q) begin
      d2_next = '{head: next_rdata[d2_lane_q], left: d2_left_q - 1'b1, first: 1'b0};
    end else begin
      d2_next = '{head: d2_link.head, left: d2_link.cells, first: 1'b1};
    end
  end

  // Keep the last writes for forwarding
  always_ff @(posedge clk) begin
    if (d2_valid_q) last_head_q <= d2_next;
    if (restart_write) last_restart_q <= s1_ref;
    if (link_write) last_link_q <= s1_ref;
  end

  // Answer the dequeue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= d1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d1_valid_q) begin
      rsp.voq       <= d1_voq_q;
      rsp.cell_ptr  <= CELL_PTR_WIDTH'(d1_state.head);
      rsp.seg_start <= d1_state.first;
      rsp.seg_end   <= (d1_state.left == SEG_LEN_WIDTH'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Count occupancy
  // ---------------------------------------------------------------------------
  // A queue's list count covers its spliced cells and only decides whether
  // the list is empty. Its occupancy counts every cell taken for it, open and
  // pending cells included, and sets the limits and the stop. Decode every
  // event a cycle early and let each queue add its own change, so no count
  // passes a 520-way multiplexer.
  logic [NUM_QUEUES-1:0] s1_hit_q;
  logic [NUM_QUEUES-1:0] d1_hit_q;
  logic [LANES-1:0][NUM_QUEUES-1:0] take_hit_q;
  logic [LANES-1:0][NUM_QUEUES-1:0] release_hit_q;
  logic [CELL_COUNT_WIDTH-1:0] occupancy_q[NUM_QUEUES];
  packer_bm_count_t [LANES-1:0] count_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_event_q <= '0;
    end else begin
      count_event_q <= count_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_hit_q      <= '0;
      d1_hit_q      <= '0;
      take_hit_q    <= '0;
      release_hit_q <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        s1_hit_q[queue] <= splice_valid && s0_queue == QUEUE_WIDTH'(queue);
        d1_hit_q[queue] <= deq_valid && d0_queue == QUEUE_WIDTH'(queue);
        for (int port = 0; port < LANES; port++) begin
          take_hit_q[port][queue] <= count_event[port].take_valid &&
              count_event[port].take_queue == FI_QUEUE_WIDTH'(queue);
          release_hit_q[port][queue] <= count_event[port].release_valid &&
              count_event[port].release_queue == FI_QUEUE_WIDTH'(queue);
        end
      end
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : gen_count
    logic splice_hit;
    logic deq_hit;
    logic [CELL_COUNT_WIDTH-1:0] added;
    logic [CELL_COUNT_WIDTH-1:0] count_next;
    logic [2:0] taken;
    logic [2:0] given_back;

    assign splice_hit = s1_hit_q[queue];
    assign deq_hit = d1_hit_q[queue];
    assign added = splice_hit ? CELL_COUNT_WIDTH'(s1_q.cells) : '0;
    assign count_next = count_q[queue] + added - CELL_COUNT_WIDTH'(deq_hit);

    always_comb begin
      taken = '0;
      given_back = 3'(deq_hit);
      for (int port = 0; port < LANES; port++) begin
        taken = taken + 3'(take_hit_q[port][queue]);
        given_back = given_back + 3'(release_hit_q[port][queue]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[queue]     <= '0;
        empty_q[queue]     <= 1'b1;
        stale_q[queue]     <= 1'b0;
        occupancy_q[queue] <= '0;
        queue_over[queue]  <= 1'b0;
      end else begin
        if (splice_hit || deq_hit) begin
          count_q[queue] <= count_next;
          empty_q[queue] <= (count_next == '0);
        end
        if (restart_write && splice_hit) begin
          stale_q[queue] <= 1'b1;
        end else if (deq_hit) begin
          stale_q[queue] <= 1'b0;
        end
        if (taken != given_back) begin
          occupancy_q[queue] <= occupancy_q[queue] + CELL_COUNT_WIDTH'(taken) -
              CELL_COUNT_WIDTH'(given_back);
        end
        queue_over[queue] <= (occupancy_q[queue] >= queue_limit);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stop the hosts short of the limits
  // ---------------------------------------------------------------------------
  // A level is the limit less the margin, and a stop is lowered below the
  // level less the hysteresis. Both levels hold at zero, and the lower one is
  // taken from the registered upper one to keep one subtraction per cycle.
  function automatic logic [CELL_COUNT_WIDTH-1:0] level_below(logic [CELL_COUNT_WIDTH-1:0] limit,
                                                              logic [CELL_COUNT_WIDTH-1:0] amount);
    return (limit > amount) ? limit - amount : '0;
  endfunction

  logic [CELL_COUNT_WIDTH-1:0] queue_raise_q;
  logic [CELL_COUNT_WIDTH-1:0] queue_lower_q;
  logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] class_raise_q;
  logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] class_lower_q;
  logic [NUM_QUEUES-1:0] queue_stop_q;
  logic [NUM_CLASSES-1:0] class_stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_raise_q <= '1;
      queue_lower_q <= '1;
      class_raise_q <= '1;
      class_lower_q <= '1;
    end else begin
      queue_raise_q <= level_below(queue_limit, stop_margin);
      queue_lower_q <= level_below(queue_raise_q, stop_hysteresis);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_raise_q[c] <= level_below(class_limit[c], stop_margin);
        class_lower_q[c] <= level_below(class_raise_q[c], stop_hysteresis);
      end
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : gen_stop
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_stop_q[queue] <= 1'b0;
      end else if (occupancy_q[queue] >= queue_raise_q) begin
        queue_stop_q[queue] <= 1'b1;
      end else if (occupancy_q[queue] < queue_lower_q) begin
        queue_stop_q[queue] <= 1'b0;
      end
    end

    assign host_stop[queue] = queue_stop_q[queue] || class_stop_q[queue%NUM_CLASSES];
  end

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : gen_class_stop
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_stop_q[class_index] <= 1'b0;
      end else if (class_count[class_index] >= class_raise_q[class_index]) begin
        class_stop_q[class_index] <= 1'b1;
      end else if (class_count[class_index] < class_lower_q[class_index]) begin
        class_stop_q[class_index] <= 1'b0;
      end
    end
  end

  // Count classes the same way
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : gen_class
    logic [2:0] taken;
    logic [2:0] given_back;

    always_comb begin
      taken = '0;
      given_back = 3'(d1_valid_q && d1_voq_q.traffic_class == CLASS_WIDTH'(class_index));
      for (int port = 0; port < LANES; port++) begin
        taken = taken + 3'(count_event_q[port].take_valid &&
            count_event_q[port].take_queue[CLASS_WIDTH-1:0] == CLASS_WIDTH'(class_index));
        given_back = given_back + 3'(count_event_q[port].release_valid &&
            count_event_q[port].release_queue[CLASS_WIDTH-1:0] == CLASS_WIDTH'(class_index));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_count[class_index] <= '0;
        class_over[class_index]  <= 1'b0;
      end else begin
        class_count[class_index] <= class_count[class_index] + CELL_COUNT_WIDTH'(taken) -
            CELL_COUNT_WIDTH'(given_back);
        class_over[class_index]  <= (class_count[class_index] >= class_limit[class_index]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_total <= '0;
    end else if (s1_valid_q || d1_valid_q) begin
      queued_total <= queued_total + (s1_valid_q ? CELL_COUNT_WIDTH'(s1_q.cells) : '0) -
          CELL_COUNT_WIDTH'(d1_valid_q);
    end
  end

  // Read one count for statistics
  logic [QUEUE_SLOTS-1:0][CELL_COUNT_WIDTH-1:0] count_slots;
  logic [CELL_COUNT_WIDTH-1:0] stat_count;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) count_slots[queue] = occupancy_q[queue];
    for (int queue = NUM_QUEUES; queue < QUEUE_SLOTS; queue++) count_slots[queue] = '0;
  end

  assign stat_count = count_slots[stat_queue_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_queue_count <= '0;
    end else begin
      stat_queue_count <= stat_count;
    end
  end

endmodule
