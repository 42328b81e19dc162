// Scheduler segment intake and step lists

module ats_fi_voq_sched_seg
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NODES = 33292,
    parameter int STEP_LIMIT = 32,
    parameter int NUM_UNICAST = NUM_FI * NUM_CLASSES,
    parameter int NUM_QUEUES = NUM_UNICAST + NUM_CLASSES,
    parameter int QUEUE_WIDTH = $clog2(NUM_QUEUES),
    parameter int NODE_WIDTH = $clog2(NODES)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             seg_valid,
    input  seg_enqueue_t                     seg,
    // Open steps
    input  logic                             take_ahead_valid,
    input  logic         [  QUEUE_WIDTH-1:0] take_ahead_voq,
    output logic         [SEG_LEN_WIDTH-1:0] take_cells,
    input  logic         [  QUEUE_WIDTH-1:0] open_read_voq,
    output logic         [SEG_LEN_WIDTH-1:0] open_read_cells,
    output logic                             touch_valid,
    output logic         [  QUEUE_WIDTH-1:0] touch_voq,
    output logic                             touch_next_valid,
    output logic         [  QUEUE_WIDTH-1:0] touch_next_voq,
    // Step list links
    output logic                             node_write_valid,
    output logic         [   NODE_WIDTH-1:0] node_write_addr,
    output logic         [   NODE_WIDTH-1:0] node_write_next,
    output logic         [SEG_LEN_WIDTH-1:0] node_write_cells,
    output logic         [  GROUP_WIDTH-1:0] node_write_group,
    // Tail read by the engine, one cycle after the request
    input  logic                             tail_read_valid,
    input  logic         [  QUEUE_WIDTH-1:0] tail_read_voq,
    output logic         [   NODE_WIDTH-1:0] tail_read_node,
    // Free nodes
    input  logic                             free_valid,
    input  logic         [   NODE_WIDTH-1:0] free_node,
    output logic                             free_take,
    output logic                             fresh_left,
    // Service wanted
    output logic                             want_valid,
    output logic         [  QUEUE_WIDTH-1:0] want_voq
);

  localparam int SUM_WIDTH = SEG_LEN_WIDTH + 1;

  logic [     NUM_UNICAST-1:0][SEG_LEN_WIDTH-1:0] open_q;
  logic [      NUM_QUEUES-1:0]                    tail_valid_q;
  logic [(1<<QUEUE_WIDTH)-1:0]                    tail_valid_padded;
  logic                                           tail_known_q;
  logic [      NODE_WIDTH-1:0]                    fresh_q;

  logic [     QUEUE_WIDTH-1:0]                    in_voq;
  logic                                           seg_valid_q;
  logic [     QUEUE_WIDTH-1:0]                    seg_voq_q;
  logic                                           seg_mcast_q;
  logic [   SEG_LEN_WIDTH-1:0]                    seg_cells_q;
  logic [     GROUP_WIDTH-1:0]                    seg_group_q;
  logic                                           own_bypass_q;
  logic [      NODE_WIDTH-1:0]                    own_bypass_node_q;
  logic [      NODE_WIDTH-1:0]                    own_tail_rdata;
  logic [      NODE_WIDTH-1:0]                    tail;

  logic [   SEG_LEN_WIDTH-1:0]                    open_old;
  logic [   SEG_LEN_WIDTH-1:0]                    open_old_q;
  logic [   SEG_LEN_WIDTH-1:0]                    open_write;
  logic [   SEG_LEN_WIDTH-1:0]                    open_ahead;
  logic                                           taken_here;
  logic                                           close;
  logic [      NODE_WIDTH-1:0]                    new_node;
  logic [       SUM_WIDTH-1:0]                    merged;

  logic [     QUEUE_WIDTH-1:0]                    engine_voq_q;
  logic                                           engine_tail_valid_q;
  logic                                           engine_bypass_q;
  logic [      NODE_WIDTH-1:0]                    engine_bypass_node_q;
  logic [      NODE_WIDTH-1:0]                    engine_tail_rdata;

  // Register the engine's take here, because it decodes into every open step
  logic                                           take_valid;
  logic [     QUEUE_WIDTH-1:0]                    take_voq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) take_valid <= 1'b0;
    else take_valid <= take_ahead_valid;
  end

  always_ff @(posedge clk) begin
    if (take_ahead_valid) take_voq <= take_ahead_voq;
  end

  // Queue index: destination-major unicast VOQs, then one multicast queue
  // per class
  assign in_voq = seg.voq.mcast ? QUEUE_WIDTH'(NUM_UNICAST + int'(seg.voq.traffic_class))
                                : QUEUE_WIDTH'({seg.voq.dst_fi, seg.voq.traffic_class});

  // Own tail copy, read a cycle ahead
  ats_ram_1r1w #(
      .DATA_WIDTH(NODE_WIDTH),
      .DEPTH     (NUM_QUEUES)
  ) u_tail (
      .clk    (clk),
      .rd_en  (seg_valid && !(node_write_valid && (in_voq == seg_voq_q))),
      .rd_addr(in_voq),
      .rd_data(own_tail_rdata),
      .wr_en  (node_write_valid),
      .wr_addr(seg_voq_q),
      .wr_data(new_node)
  );

  // Copy for the engine
  ats_ram_1r1w #(
      .DATA_WIDTH(NODE_WIDTH),
      .DEPTH     (NUM_QUEUES)
  ) u_engine_tail (
      .clk    (clk),
      .rd_en  (tail_read_valid && !(node_write_valid && (tail_read_voq == seg_voq_q))),
      .rd_addr(tail_read_voq),
      .rd_data(engine_tail_rdata),
      .wr_en  (node_write_valid),
      .wr_addr(seg_voq_q),
      .wr_data(new_node)
  );


  // Registered segment, and the tail written under it in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q  <= 1'b0;
      own_bypass_q <= 1'b0;
      tail_known_q <= 1'b0;
    end else begin
      seg_valid_q  <= seg_valid;
      own_bypass_q <= seg_valid && node_write_valid && (in_voq == seg_voq_q);
      tail_known_q <= tail_valid_padded[in_voq] || (close && in_voq == seg_voq_q);
    end
  end

  always_ff @(posedge clk) begin
    if (seg_valid) begin
      seg_voq_q         <= in_voq;
      seg_mcast_q       <= seg.voq.mcast;
      seg_cells_q       <= seg.cells;
      seg_group_q       <= seg.group;
      own_bypass_node_q <= new_node;
      open_old_q        <= open_ahead;
    end
  end

  // A queue that has never closed a step still points at its sentinel node,
  // which is numbered like the queue
  assign tail_valid_padded = (1 << QUEUE_WIDTH)'(tail_valid_q);
  assign tail = !tail_known_q ? NODE_WIDTH'(seg_voq_q)
              : own_bypass_q ? own_bypass_node_q : own_tail_rdata;

  // Merge into the open step while it stays within the step limit, else close
  // it. The engine may take the open step in this same cycle, and then the
  // segment starts a new one.
  assign open_old = seg_mcast_q ? '0 : open_old_q;
  assign taken_here = take_valid && (take_voq == seg_voq_q);
  assign merged = SUM_WIDTH'(open_old) + SUM_WIDTH'(seg_cells_q);
  assign close = seg_valid_q && (seg_mcast_q ||
      (!taken_here && (open_old != '0) && (merged > SUM_WIDTH'(STEP_LIMIT))));

  assign open_write = (taken_here || close || open_old == '0) ? seg_cells_q : SEG_LEN_WIDTH'(merged);

  // Read the open step a cycle ahead, with the writes of this cycle forwarded
  always_comb begin
    open_ahead = open_q[in_voq[$clog2(NUM_UNICAST)-1:0]];
    if (take_valid && take_voq == in_voq) open_ahead = '0;
    if (seg_valid_q && !seg_mcast_q && seg_voq_q == in_voq) open_ahead = open_write;
  end

  assign new_node = free_valid ? free_node : fresh_q;
  assign free_take = close && free_valid;
  assign fresh_left = (fresh_q != NODE_WIDTH'(NODES - 1));

  assign node_write_valid = close;
  assign node_write_addr = tail;
  assign node_write_next = new_node;
  assign node_write_cells = seg_mcast_q ? seg_cells_q : open_old;
  assign node_write_group = seg_mcast_q ? seg_group_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= '0;
      tail_valid_q <= '0;
      fresh_q      <= NODE_WIDTH'(NUM_QUEUES);
    end else begin
      if (take_valid && !(seg_valid_q && taken_here) && (int'(take_voq) < NUM_UNICAST)) begin
        open_q[take_voq[$clog2(NUM_UNICAST)-1:0]] <= '0;
      end
      if (seg_valid_q && !seg_mcast_q) begin
        open_q[seg_voq_q[$clog2(NUM_UNICAST)-1:0]] <= open_write;
      end
      if (close) tail_valid_q[seg_voq_q] <= 1'b1;
      if (close && !free_valid) fresh_q <= fresh_q + 1'b1;
    end
  end

  assign take_cells = (int'(take_voq) < NUM_UNICAST) ? open_q[take_voq[$clog2(
      NUM_UNICAST
  )-1:0]] : '0;
  assign open_read_cells = (int'(open_read_voq) < NUM_UNICAST) ? open_q[open_read_voq[$clog2(
      NUM_UNICAST
  )-1:0]] : '0;

  assign touch_valid = seg_valid_q;
  assign touch_voq = seg_voq_q;
  assign touch_next_valid = seg_valid;
  assign touch_next_voq = in_voq;
  assign want_valid = seg_valid_q;
  assign want_voq = seg_voq_q;

  // Engine tail read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_tail_valid_q <= 1'b0;
      engine_bypass_q     <= 1'b0;
    end else begin
      engine_tail_valid_q <= tail_valid_padded[tail_read_voq];
      engine_bypass_q     <= tail_read_valid && node_write_valid && (tail_read_voq == seg_voq_q);
    end
  end

  always_ff @(posedge clk) begin
    if (tail_read_valid) begin
      engine_voq_q         <= tail_read_voq;
      engine_bypass_node_q <= new_node;
    end
  end

  assign tail_read_node = engine_bypass_q ? engine_bypass_node_q
                        : !engine_tail_valid_q ? NODE_WIDTH'(engine_voq_q) : engine_tail_rdata;

endmodule
