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
    input logic deq_valid,
    input ats_pkg::dequeue_req_t deq,
    output logic rsp_valid,
    output ats_pkg::dequeue_rsp_t rsp,
    output logic seg_valid,
    output ats_pkg::seg_enqueue_t seg,
    input logic [ats_pkg::CELL_COUNT_WIDTH-1:0] queue_limit,
    input logic [ats_pkg::NUM_CLASSES-1:0][ats_pkg::CELL_COUNT_WIDTH-1:0] class_limit,
    output logic [NUM_QUEUES-1:0] queue_over,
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
  logic [NUM_QUEUES-1:0] stale_q;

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
  assign s1_empty = (32'(s1_queue_q) >= NUM_QUEUES) || (count_q[s1_queue_q] == '0);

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

  logic last_head_valid_q;
  logic [QUEUE_WIDTH-1:0] last_head_queue_q;
  head_state_t last_head_q;

  logic last_restart_valid_q;
  logic [QUEUE_WIDTH-1:0] last_restart_queue_q;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= deq_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (deq_valid) begin
      d1_voq_q   <= deq.voq;
      d1_queue_q <= d0_queue;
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

  assign d1_restart = (last_restart_valid_q && last_restart_queue_q == d1_queue_q) ?
      last_restart_q : restart_rdata;

  always_comb begin
    if ((32'(d1_queue_q) < NUM_QUEUES) && stale_q[d1_queue_q]) begin
      d1_state = '{head: d1_restart.head, left: d1_restart.cells, first: 1'b1};
    end else if (d2_valid_q && d2_queue_q == d1_queue_q) begin
      d1_state = d2_next;
    end else if (last_head_valid_q && last_head_queue_q == d1_queue_q) begin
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
  logic seg_link_read;
  seg_ref_t seg_link_rdata;
  logic [PTR_WIDTH-1:0] next_rdata[LANES];
  logic [LANE_BITS-1:0] d2_lane_q;
  logic d2_link_hit_q;

  assign d1_in_segment = (d1_state.left > SEG_LEN_WIDTH'(1));
  assign d1_lane = d1_state.head[LANE_BITS-1:0];
  assign d1_index = d1_state.head[PTR_WIDTH-1:LANE_BITS];
  assign seg_link_read = d1_valid_q && !d1_in_segment && !(link_write && s1_tail == d1_state.head);

  ats_ram_1r1w #(
      .DATA_WIDTH($bits(seg_ref_t)),
      .DEPTH     (VOQ_CELLS)
  ) u_seg_link_ram (
      .clk    (clk),
      .rd_en  (seg_link_read),
      .rd_addr(d1_state.head),
      .rd_data(seg_link_rdata),
      .wr_en  (link_write),
      .wr_addr(s1_tail),
      .wr_data(s1_ref)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_next
    logic read;
    logic [INDEX_WIDTH-1:0] write_index;

    assign write_index = link[lane].cell_ptr[PTR_WIDTH-1:LANE_BITS];
    assign read = d1_valid_q && d1_in_segment && d1_lane == LANE_BITS'(lane) &&
        !(link_valid[lane] && write_index == d1_index);

    ats_ram_1r1w #(
        .DATA_WIDTH(PTR_WIDTH),
        .DEPTH     (LANE_CELLS)
    ) u_next_ram (
        .clk    (clk),
        .rd_en  (read),
        .rd_addr(d1_index),
        .rd_data(next_rdata[lane]),
        .wr_en  (link_valid[lane]),
        .wr_addr(write_index),
        .wr_data(link[lane].next_ptr[PTR_WIDTH-1:0])
    );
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
      d2_queue_q    <= d1_queue_q;
      d2_left_q     <= d1_state.left;
      d2_lane_q     <= d1_lane;
      d2_link_hit_q <= link_write && s1_tail == d1_state.head;
    end
  end

  // Find the new head
  seg_ref_t d2_link;

  assign d2_link = d2_link_hit_q ? last_link_q : seg_link_rdata;

  always_comb begin
    if (d2_left_q > SEG_LEN_WIDTH'(1)) begin
      d2_next = '{head: next_rdata[d2_lane_q], left: d2_left_q - 1'b1, first: 1'b0};
    end else begin
      d2_next = '{head: d2_link.head, left: d2_link.cells, first: 1'b1};
    end
  end

  // Keep the last writes for forwarding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_head_valid_q    <= 1'b0;
      last_restart_valid_q <= 1'b0;
    end else begin
      last_head_valid_q    <= d2_valid_q;
      last_restart_valid_q <= restart_write;
    end
  end

  always_ff @(posedge clk) begin
    if (d2_valid_q) begin
      last_head_queue_q <= d2_queue_q;
      last_head_q       <= d2_next;
    end
    if (restart_write) begin
      last_restart_queue_q <= s1_queue_q;
      last_restart_q       <= s1_ref;
    end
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
  logic [CELL_COUNT_WIDTH-1:0] splice_count_next;
  logic [CELL_COUNT_WIDTH-1:0] deq_count_next;
  logic same_queue;

  assign same_queue = d1_valid_q && d1_queue_q == s1_queue_q;
  assign splice_count_next = count_q[s1_queue_q] + CELL_COUNT_WIDTH'(s1_q.cells) -
      CELL_COUNT_WIDTH'(same_queue);
  assign deq_count_next = count_q[d1_queue_q] - 1'b1;

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : gen_count
    logic splice_hit;
    logic deq_hit;

    assign splice_hit = s1_valid_q && s1_queue_q == QUEUE_WIDTH'(queue);
    assign deq_hit = d1_valid_q && d1_queue_q == QUEUE_WIDTH'(queue);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[queue]    <= '0;
        stale_q[queue]    <= 1'b0;
        queue_over[queue] <= 1'b0;
      end else begin
        if (splice_hit) begin
          count_q[queue] <= splice_count_next;
        end else if (deq_hit) begin
          count_q[queue] <= deq_count_next;
        end
        if (restart_write && splice_hit) begin
          stale_q[queue] <= 1'b1;
        end else if (deq_hit) begin
          stale_q[queue] <= 1'b0;
        end
        queue_over[queue] <= (count_q[queue] >= queue_limit);
      end
    end
  end

  // Count classes and the total
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : gen_class
    logic [CELL_COUNT_WIDTH-1:0] add;
    logic sub;

    assign add = (s1_valid_q && s1_q.voq.traffic_class == CLASS_WIDTH'(class_index)) ?
        CELL_COUNT_WIDTH'(s1_q.cells) : '0;
    assign sub = d1_valid_q && d1_voq_q.traffic_class == CLASS_WIDTH'(class_index);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_count[class_index] <= '0;
        class_over[class_index]  <= 1'b0;
      end else begin
        class_count[class_index] <= class_count[class_index] + add - CELL_COUNT_WIDTH'(sub);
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_queue_count <= '0;
    end else begin
      stat_queue_count <= (32'(stat_queue_index) < NUM_QUEUES) ? count_q[stat_queue_index] : '0;
    end
  end

endmodule
