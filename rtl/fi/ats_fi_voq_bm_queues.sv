// VOQ linked lists

module ats_fi_voq_bm_queues #(
    parameter int NUM_FI = 64,
    parameter int VOQ_CELLS = 1024,
    parameter int NUM_QUEUES = NUM_FI * ats_pkg::NUM_CLASSES + ats_pkg::NUM_CLASSES,
    parameter int BANK_CELLS = 2048,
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
    input ats_pkg::voq_id_t deq_read_voq,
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

  localparam int SUBLISTS = BM_SUBLISTS;
  localparam int SUB_BITS = $clog2(SUBLISTS);
  localparam int SHORT_WIDTH = $clog2(SUBLISTS + 2);
  localparam int QUEUE_SLOTS = 1 << QUEUE_WIDTH;

  if (SUBLISTS < 2 || (1 << SUB_BITS) != SUBLISTS) begin : gen_sublist_check
    $error("ats_fi_voq_bm_queues needs a power of two from 2 up for BM_SUBLISTS");
  end

  // Head of a sub-list: its cell, the cells left in that cell's segment, and
  // whether the cell starts its segment
  typedef struct packed {
    logic [PTR_WIDTH-1:0]     head;
    logic [SEG_LEN_WIDTH-1:0] left;
    logic                     first;
  } head_state_t;

  function automatic logic [QUEUE_WIDTH-1:0] queue_index(voq_id_t voq);
    if (voq.mcast) return QUEUE_WIDTH'(NUM_FI * NUM_CLASSES) + QUEUE_WIDTH'(voq.traffic_class);
    return QUEUE_WIDTH'({voq.dst_fi, voq.traffic_class});
  endfunction

  // Per queue: the cells spliced and not yet past d2, that count clamped at
  // SUBLISTS + 1, the sub-lists of the next dequeue and of the next spliced
  // cell, and the sub-lists whose head waits in the restart table
  logic [CELL_COUNT_WIDTH-1:0] count_q[NUM_QUEUES];
  logic [SHORT_WIDTH-1:0] short_q[NUM_QUEUES];
  logic [SUB_BITS-1:0] deq_turn_q[NUM_QUEUES];
  logic [SUB_BITS-1:0] tail_turn_q[NUM_QUEUES];
  logic [SUBLISTS-1:0] stale_q[NUM_QUEUES];
  logic d2_valid_q;
  logic [QUEUE_WIDTH-1:0] d2_queue_q;

  // Pad the flags to every index value, so a read by queue number is a plain
  // balanced multiplexer with nothing past the end
  logic [SHORT_WIDTH-1:0] short_slots[QUEUE_SLOTS];
  logic [SUB_BITS-1:0] deq_turn_slots[QUEUE_SLOTS];
  logic [SUB_BITS-1:0] tail_turn_slots[QUEUE_SLOTS];
  logic [SUBLISTS-1:0] stale_slots[QUEUE_SLOTS];

  always_comb begin
    for (int queue = 0; queue < QUEUE_SLOTS; queue++) begin
      if (queue < NUM_QUEUES) begin
        short_slots[queue] = short_q[queue];
        deq_turn_slots[queue] = deq_turn_q[queue];
        tail_turn_slots[queue] = tail_turn_q[queue];
        stale_slots[queue] = stale_q[queue];
      end else begin
        short_slots[queue] = '0;
        deq_turn_slots[queue] = '0;
        tail_turn_slots[queue] = '0;
        stale_slots[queue] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Splice segments
  // ---------------------------------------------------------------------------
  // Sub-chain k of a segment joins sub-list (tail turn + k) of its queue. A
  // sub-list whose last cell has not passed d2 takes it through the segment
  // link of that cell, and any other through its restart entry.
  logic [QUEUE_WIDTH-1:0] s0_queue;
  logic s1_valid_q;
  packer_bm_splice_t s1_q;
  logic [QUEUE_WIDTH-1:0] s1_queue_q;
  logic [SUBLISTS-1:0][PTR_WIDTH-1:0] tail_rdata;
  logic [SUBLISTS-1:0][PTR_WIDTH-1:0] s1_tails;
  logic [SUBLISTS-1:0][PTR_WIDTH-1:0] s1_new_tails;
  logic tail_read;

  logic last_tail_valid_q;
  logic [QUEUE_WIDTH-1:0] last_tail_queue_q;
  logic [SUBLISTS-1:0][PTR_WIDTH-1:0] last_tails_q;

  assign s0_queue  = queue_index(splice.voq);

  // Skip a read of the tails being written, the forward covers it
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
      .DATA_WIDTH(SUBLISTS * PTR_WIDTH),
      .DEPTH     (NUM_QUEUES)
  ) u_tail_ram (
      .clk    (clk),
      .rd_en  (tail_read),
      .rd_addr(s0_queue),
      .rd_data(tail_rdata),
      .wr_en  (s1_valid_q),
      .wr_addr(s1_queue_q),
      .wr_data(s1_new_tails)
  );

  // Forward the tails written in the last cycle
  assign s1_tails = (last_tail_valid_q && last_tail_queue_q == s1_queue_q) ? last_tails_q : tail_rdata;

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
      last_tails_q      <= s1_new_tails;
    end
  end

  // Find the queue's turn and short count for s1 a cycle early, with the
  // splice in s1 and the dequeue in d2 of the same queue added in, as their
  // flags take them only at the end of this cycle. A count clamped one above
  // SUBLISTS stays exact at SUBLISTS after one cell leaves.
  logic [SHORT_WIDTH-1:0] s1_short;
  logic [SUB_BITS-1:0] s1_turn;
  logic [SUBLISTS-1:0] link_write;
  logic [SUBLISTS-1:0] restart_write;
  head_state_t s1_entry[SUBLISTS];

  always_ff @(posedge clk) begin
    if (splice_valid) begin
      logic same_splice;
      logic same_read;
      logic [SHORT_WIDTH:0] short_count;
      same_splice = s1_valid_q && s1_queue_q == s0_queue;
      same_read   = d2_valid_q && d2_queue_q == s0_queue;
      short_count = (SHORT_WIDTH + 1)'(short_slots[s0_queue]);
      if (same_splice) begin
        short_count = short_count + ((s1_q.cells > SEG_LEN_WIDTH'(SUBLISTS)) ?
            (SHORT_WIDTH + 1)'(SUBLISTS + 1) : (SHORT_WIDTH + 1)'(s1_q.cells));
      end
      if (same_read) short_count = short_count - 1'b1;
      if (short_count > (SHORT_WIDTH + 1)'(SUBLISTS)) short_count = (SHORT_WIDTH + 1)'(SUBLISTS);
      s1_short <= SHORT_WIDTH'(short_count);
      s1_turn  <= same_splice ? s1_turn + SUB_BITS'(s1_q.cells) : tail_turn_slots[s0_queue];
    end
  end

  for (genvar sub = 0; sub < SUBLISTS; sub++) begin : gen_splice_sub
    logic [SUB_BITS-1:0] chain;
    logic [SUB_BITS-1:0] last_index;
    logic has_cell;
    logic live;

    assign chain = SUB_BITS'(sub) - s1_turn;
    assign has_cell = SEG_LEN_WIDTH'(chain) < s1_q.cells;
    assign live = s1_short > SHORT_WIDTH'(SUBLISTS - 1 - int'(chain));
    assign last_index = SUB_BITS'(s1_q.cells - SEG_LEN_WIDTH'(1) - SEG_LEN_WIDTH'(chain));

    assign s1_entry[sub] = '{
            head: s1_q.head[chain][PTR_WIDTH-1:0],
            left: s1_q.cells - SEG_LEN_WIDTH'(chain),
            first: chain == '0
        };
    assign link_write[sub] = s1_valid_q && has_cell && live;
    assign restart_write[sub] = s1_valid_q && has_cell && !live;
    assign s1_new_tails[sub] = has_cell ? s1_q.tail[last_index][PTR_WIDTH-1:0] : s1_tails[sub];
  end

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
  // d0 reads the heads of the queue, d1 picks the sub-list of its turn,
  // answers and asks for the next cell of that sub-list, d2 reads it from a
  // registered address, and d3 writes it back as the sub-list's new head. Dequeues of
  // one queue alternate sub-lists, so a sub-list's next dequeue comes two
  // cycles later at the earliest and takes the new head straight from d3.
  logic [QUEUE_WIDTH-1:0] d0_queue;
  logic [QUEUE_WIDTH-1:0] d0_read_queue;
  logic d1_valid_q;
  voq_id_t d1_voq_q;
  logic [QUEUE_WIDTH-1:0] d1_queue_q;
  logic d1_follow_q;
  logic [SUB_BITS-1:0] d1_turn_flag_q;
  logic [SUBLISTS-1:0] d1_stale_flags_q;
  logic [SUB_BITS-1:0] d1_turn;
  logic d1_stale;
  logic [SUB_BITS-1:0] d2_turn_q;
  logic [PTR_WIDTH-1:0] d2_cell_q;
  logic [SEG_LEN_WIDTH-1:0] d2_left_q;
  logic d2_in_segment_q;
  logic d3_valid_q;
  logic [QUEUE_WIDTH-1:0] d3_queue_q;
  logic [SUB_BITS-1:0] d3_turn_q;
  logic [SEG_LEN_WIDTH-1:0] d3_left_q;
  logic d3_in_segment_q;
  logic d3_splice_hit_q;
  logic d3_write_hit_q;
  head_state_t d3_next;
  logic last_valid_q;
  logic [QUEUE_WIDTH-1:0] last_queue_q;
  logic [SUB_BITS-1:0] last_turn_q;
  head_state_t last_head_q;
  head_state_t splice_link_q;
  head_state_t write_link_q;

  // The head reads take the queue from a copy of the request, because the
  // address pins of their macros loaded the request's net more than all the
  // lookups together
  assign d0_queue = queue_index(deq.voq);
  assign d0_read_queue = queue_index(deq_read_voq);


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q   <= 1'b0;
      d2_valid_q   <= 1'b0;
      d3_valid_q   <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      d1_valid_q   <= deq_valid;
      d2_valid_q   <= d1_valid_q;
      d3_valid_q   <= d2_valid_q;
      last_valid_q <= d3_valid_q;
    end
  end

  // Load d1 in every cycle, as only d1_valid_q marks a dequeue there. The
  // request's valid comes late from the scheduler's commit, and as the enable
  // of these registers it passed a gate of high fan-out.
  always_ff @(posedge clk) begin
    d1_voq_q         <= deq.voq;
    d1_queue_q       <= d0_queue;
    d1_follow_q      <= d1_valid_q && d1_queue_q == d0_queue;
    d1_turn_flag_q   <= deq_turn_slots[d0_queue];
    d1_stale_flags_q <= stale_slots[d0_queue];
  end

  // The turn of a dequeue right behind one of the same queue follows that
  // one's, which is not in the flag yet. Both stale flags are read at d0,
  // and the dequeue ahead can only clear the other one.
  assign d1_turn  = d1_follow_q ? d2_turn_q + 1'b1 : d1_turn_flag_q;
  assign d1_stale = d1_stale_flags_q[d1_turn];

  // Heads and restart entries of every sub-list of the queue
  head_state_t head_rdata[SUBLISTS];
  head_state_t restart_rdata[SUBLISTS];

  for (genvar sub = 0; sub < SUBLISTS; sub++) begin : gen_head
    logic head_write;
    logic head_read;
    logic restart_read;

    // Reads that meet a write of the same entry are skipped, and the forward
    // from the last write or the restart rule covers them
    assign head_write = d3_valid_q && d3_turn_q == SUB_BITS'(sub);
    assign head_read = deq_valid && !(head_write && d3_queue_q == d0_queue);
    assign restart_read = deq_valid && !(restart_write[sub] && s1_queue_q == d0_queue);

    ats_ram_1r1w #(
        .DATA_WIDTH($bits(head_state_t)),
        .DEPTH     (NUM_QUEUES)
    ) u_head_ram (
        .clk    (clk),
        .rd_en  (head_read),
        .rd_addr(d0_read_queue),
        .rd_data(head_rdata[sub]),
        .wr_en  (head_write),
        .wr_addr(d3_queue_q),
        .wr_data(d3_next)
    );

    ats_ram_1r1w #(
        .DATA_WIDTH($bits(head_state_t)),
        .DEPTH     (NUM_QUEUES)
    ) u_restart_ram (
        .clk    (clk),
        .rd_en  (restart_read),
        .rd_addr(d0_read_queue),
        .rd_data(restart_rdata[sub]),
        .wr_en  (restart_write[sub]),
        .wr_addr(s1_queue_q),
        .wr_data(s1_entry[sub])
    );
  end

  // Current head: the restart entry of a stale sub-list, else the new head
  // from d3 or from the last write, else the RAM. The head from d3 comes
  // last, as it closes the two-cycle loop through the next-cell read.
  head_state_t d1_early;
  head_state_t d1_state;
  logic d1_from_next;
  logic d1_from_last;

  assign d1_from_next = !d1_stale && d3_valid_q && d3_queue_q == d1_queue_q && d3_turn_q == d1_turn;
  assign d1_from_last = last_valid_q && last_queue_q == d1_queue_q && last_turn_q == d1_turn;

  always_comb begin
    if (d1_stale) begin
      d1_early = restart_rdata[d1_turn];
    end else if (d1_from_last) begin
      d1_early = last_head_q;
    end else begin
      d1_early = head_rdata[d1_turn];
    end
  end

  assign d1_state = d1_from_next ? d3_next : d1_early;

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

  // Ask for the next cell of the sub-list: a link inside the segment while
  // it has more than SUBLISTS cells left, else the segment link of the cell.
  // The tables register the request, read at d2 and answer at d3.
  logic d1_in_segment;

  assign d1_in_segment = d1_state.left > SEG_LEN_WIDTH'(SUBLISTS);

  always_ff @(posedge clk) begin
    if (d1_valid_q) begin
      d2_queue_q      <= d1_queue_q;
      d2_turn_q       <= d1_turn;
      d2_cell_q       <= d1_state.head;
      d2_left_q       <= d1_state.left;
      d2_in_segment_q <= d1_in_segment;
    end
  end

  logic [PTR_WIDTH-1:0] next_rdata;

  ats_fi_voq_bm_links #(
      .VOQ_CELLS (VOQ_CELLS),
      .BANK_CELLS(BANK_CELLS)
  ) u_links (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_valid(link_valid),
      .link      (link),
      .link_ready(link_ready),
      .read_valid(d1_valid_q && d1_in_segment),
      .read_cell (d1_state.head),
      .read_next (next_rdata)
  );

  // Segment links, one table per sub-list, each written at that sub-list's
  // tail and read at its cell. The table writes a cycle after the splice, so
  // a splice in the cycle of d2 or the one before is forwarded.
  head_state_t seg_link_rdata[SUBLISTS];
  logic [SUBLISTS-1:0] s2_link_write_q;
  logic [PTR_WIDTH-1:0] s2_link_cell_q[SUBLISTS];
  head_state_t s2_link_entry_q[SUBLISTS];

  for (genvar sub = 0; sub < SUBLISTS; sub++) begin : gen_seg_link
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s2_link_write_q[sub] <= 1'b0;
      end else begin
        s2_link_write_q[sub] <= link_write[sub];
      end
    end

    always_ff @(posedge clk) begin
      if (link_write[sub]) begin
        s2_link_cell_q[sub]  <= s1_tails[sub];
        s2_link_entry_q[sub] <= s1_entry[sub];
      end
    end

    ats_fi_voq_bm_table #(
        .DATA_WIDTH($bits(head_state_t)),
        .DEPTH     (VOQ_CELLS),
        .BANK_DEPTH(BANK_CELLS)
    ) u_seg_link_table (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (link_write[sub]),
        .wr_addr(s1_tails[sub]),
        .wr_data(s1_entry[sub]),
        .rd_en  (d1_valid_q && !d1_in_segment && d1_turn == SUB_BITS'(sub)),
        .rd_addr(d1_state.head),
        .rd_data(seg_link_rdata[sub])
    );
  end

  always_ff @(posedge clk) begin
    if (d2_valid_q) begin
      d3_queue_q <= d2_queue_q;
      d3_turn_q <= d2_turn_q;
      d3_left_q <= d2_left_q;
      d3_in_segment_q <= d2_in_segment_q;
      d3_splice_hit_q <= link_write[d2_turn_q] && s1_tails[d2_turn_q] == d2_cell_q;
      d3_write_hit_q  <= s2_link_write_q[d2_turn_q] && s2_link_cell_q[d2_turn_q] == d2_cell_q;
      splice_link_q   <= s1_entry[d2_turn_q];
      write_link_q    <= s2_link_entry_q[d2_turn_q];
    end
  end

  // Find the new head of the sub-list
  head_state_t d3_link;

  assign d3_link = d3_splice_hit_q ? splice_link_q : d3_write_hit_q ? write_link_q :
      seg_link_rdata[d3_turn_q];

  always_comb begin
    if (d3_in_segment_q) begin
      d3_next = '{head: next_rdata, left: d3_left_q - SEG_LEN_WIDTH'(SUBLISTS), first: 1'b0};
    end else begin
      d3_next = d3_link;
    end
  end

  // Keep the last head written for the dequeue whose read it skipped
  always_ff @(posedge clk) begin
    if (d3_valid_q) begin
      last_queue_q <= d3_queue_q;
      last_turn_q  <= d3_turn_q;
      last_head_q  <= d3_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Keep the list state of every queue
  // ---------------------------------------------------------------------------
  // The count takes a segment at s1 and gives a cell back at d2, so a splice
  // sees as live exactly the sub-lists whose last cell has not read its next
  // cell yet. Events are decoded a cycle early.
  logic [NUM_QUEUES-1:0] s1_hit_q;
  logic [NUM_QUEUES-1:0] d1_hit_q;
  logic [NUM_QUEUES-1:0] d2_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_hit_q <= '0;
      d1_hit_q <= '0;
      d2_hit_q <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        s1_hit_q[queue] <= splice_valid && s0_queue == QUEUE_WIDTH'(queue);
        d1_hit_q[queue] <= deq_valid && d0_queue == QUEUE_WIDTH'(queue);
      end
      d2_hit_q <= d1_hit_q;
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : gen_list
    logic [CELL_COUNT_WIDTH-1:0] added;
    logic [CELL_COUNT_WIDTH-1:0] count_next;

    assign added = s1_hit_q[queue] ? CELL_COUNT_WIDTH'(s1_q.cells) : '0;
    assign count_next = count_q[queue] + added - CELL_COUNT_WIDTH'(d2_hit_q[queue]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[queue] <= '0;
        short_q[queue] <= '0;
      end else if (s1_hit_q[queue] || d2_hit_q[queue]) begin
        count_q[queue] <= count_next;
        short_q[queue] <= (count_next > CELL_COUNT_WIDTH'(SUBLISTS)) ? SHORT_WIDTH'(SUBLISTS + 1) :
            SHORT_WIDTH'(count_next);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_turn_q[queue] <= '0;
      end else if (s1_hit_q[queue]) begin
        tail_turn_q[queue] <= tail_turn_q[queue] + SUB_BITS'(s1_q.cells);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deq_turn_q[queue] <= '0;
      end else if (d1_hit_q[queue]) begin
        deq_turn_q[queue] <= d1_turn + 1'b1;
      end
    end

    // A restart marks its sub-list stale until the dequeue that takes it
    for (genvar sub = 0; sub < SUBLISTS; sub++) begin : gen_stale
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stale_q[queue][sub] <= 1'b0;
        end else if (s1_hit_q[queue] && restart_write[sub]) begin
          stale_q[queue][sub] <= 1'b1;
        end else if (d1_hit_q[queue] && d1_turn == SUB_BITS'(sub)) begin
          stale_q[queue][sub] <= 1'b0;
        end
      end
    end
  end

  // Cells spliced and not yet dequeued, for statistics and the checkers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_total <= '0;
    end else if (s1_valid_q || d1_valid_q) begin
      queued_total <= queued_total + (s1_valid_q ? CELL_COUNT_WIDTH'(s1_q.cells) : '0) -
          CELL_COUNT_WIDTH'(d1_valid_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Count occupancy and stop the hosts
  // ---------------------------------------------------------------------------
  ats_fi_voq_bm_count #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_count (
      .clk             (clk),
      .rst_n           (rst_n),
      .count_event     (count_event),
      .deq_hit         (d1_hit_q),
      .deq_valid       (d1_valid_q),
      .deq_class       (d1_voq_q.traffic_class),
      .queue_limit     (queue_limit),
      .class_limit     (class_limit),
      .stop_margin     (stop_margin),
      .stop_hysteresis (stop_hysteresis),
      .queue_over      (queue_over),
      .host_stop       (host_stop),
      .class_over      (class_over),
      .class_count     (class_count),
      .stat_queue_index(stat_queue_index),
      .stat_queue_count(stat_queue_count)
  );

endmodule
