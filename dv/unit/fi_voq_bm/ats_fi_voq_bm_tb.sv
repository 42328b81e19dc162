// VOQ buffer manager testbench, driving the packer port directly

module ats_fi_voq_bm_tb #(
    parameter int NUM_FI = 4,
    parameter int VOQ_CELLS = 1024
);

  import ats_pkg::*;

  localparam int NUM_PLANES = 8;
  localparam int PORTS = NUM_HOST_PORTS;
  localparam int NUM_QUEUES = NUM_FI * NUM_CLASSES + NUM_CLASSES;
  localparam int QUEUE_WIDTH = $clog2(NUM_QUEUES);
  localparam int SUBLISTS = BM_SUBLISTS;

  logic   clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic   rst_n;
  /* verilator lint_on SYNCASYNCNET */
  frame_t frame;
  longint cycle;
  longint data_slots;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ats_frame_timer u_frame (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_cycle    (frame.frame_cycle),
      .control_slot   (frame.control_slot),
      .data_slot      (frame.data_slot),
      .data_slot_index(frame.data_slot_index)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && frame.data_slot) data_slots <= data_slots + 1;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  fi_cfg_t cfg;
  packer_bm_write_t [PORTS-1:0] write;
  logic [PORTS-1:0][CELL_COLUMNS-1:0] write_ready;
  logic [PORTS-1:0] link_valid;
  packer_bm_link_t [PORTS-1:0] link;
  logic [PORTS-1:0] splice_valid;
  packer_bm_splice_t [PORTS-1:0] splice;
  logic [PORTS-1:0] splice_ready;
  logic [PORTS-1:0] pool_valid;
  logic [PORTS-1:0][CELL_PTR_WIDTH-1:0] pool_cell;
  logic [PORTS-1:0] pool_pop;
  logic [CELL_COUNT_WIDTH-1:0] free_count;
  logic [PORTS-1:0][PORTS-1:0] link_ready;
  packer_bm_count_t [PORTS-1:0] count_event;
  logic [NUM_QUEUES-1:0] queue_over;
  logic [NUM_CLASSES-1:0] class_over;
  logic [NUM_QUEUES-1:0] host_stop;
  logic seg_valid;
  seg_enqueue_t seg;
  logic deq_valid;
  dequeue_req_t deq;
  logic rsp_valid;
  dequeue_rsp_t rsp;
  logic [NUM_PLANES-1:0] read_valid;
  cell_read_t [NUM_PLANES-1:0] read;
  logic [NUM_PLANES-1:0] beat_valid;
  cell_beat_t [NUM_PLANES-1:0] beat;
  logic free_valid;
  cell_read_t free;
  logic init_done;
  logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] stat_class_count;
  logic [CELL_COUNT_WIDTH-1:0] stat_free_count;
  logic [CELL_COUNT_WIDTH-1:0] stat_queued_count;
  logic [CELL_COUNT_WIDTH-1:0] stat_in_read_count;
  logic [PORTS-1:0][CELL_COUNT_WIDTH-1:0] stat_held_count;
  logic [QUEUE_WIDTH-1:0] stat_queue_index;
  logic [CELL_COUNT_WIDTH-1:0] stat_queue_count;

  ats_fi_voq_bm #(
      .NUM_FI    (NUM_FI),
      .VOQ_CELLS (VOQ_CELLS),
      .NUM_PLANES(NUM_PLANES)
  ) u_bm (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .frame                 (frame),
      .cfg                   (cfg),
      .packer_bm_write       (write),
      .bm_packer_write_ready (write_ready),
      .packer_bm_link_valid  (link_valid),
      .packer_bm_link        (link),
      .bm_packer_link_ready  (link_ready),
      .packer_bm_count       (count_event),
      .packer_bm_splice_valid(splice_valid),
      .packer_bm_splice      (splice),
      .bm_packer_splice_ready(splice_ready),
      .bm_packer_pool_valid  (pool_valid),
      .bm_packer_pool_cell   (pool_cell),
      .packer_bm_pool_pop    (pool_pop),
      .bm_packer_free_count  (free_count),
      .bm_packer_queue_over  (queue_over),
      .bm_packer_class_over  (class_over),
      .bm_host_stop          (host_stop),
      .bm_sched_seg_valid    (seg_valid),
      .bm_sched_seg          (seg),
      .sched_bm_deq_valid    (deq_valid),
      .sched_bm_deq          (deq),
      .sched_bm_deq_read_voq (deq.voq),
      .bm_sched_deq_valid    (rsp_valid),
      .bm_sched_deq          (rsp),
      .spray_bm_read_valid   (read_valid),
      .spray_bm_read         (read),
      .bm_spray_beat_valid   (beat_valid),
      .bm_spray_beat         (beat),
      .spray_bm_free_valid   (free_valid),
      .spray_bm_free         (free),
      .init_done             (init_done),
      .stat_class_count      (stat_class_count),
      .stat_free_count       (stat_free_count),
      .stat_queued_count     (stat_queued_count),
      .stat_in_read_count    (stat_in_read_count),
      .stat_held_count       (stat_held_count),
      .stat_queue_index      (stat_queue_index),
      .stat_queue_count      (stat_queue_count)
  );

  // ---------------------------------------------------------------------------
  // Settings and counters
  // ---------------------------------------------------------------------------
  string test_name;
  int seed;
  int errors;
  bit traffic_on;
  int segments_to_send[PORTS];
  int max_cells;
  int min_cells;
  int mcast_percent;
  bit rotate_queues;
  bit cycle_queues;
  int next_queue;
  int queue_span;
  int write_percent;
  int deq_percent;
  int same_percent;
  int read_percent;
  bit sched_on;
  bit chase_splices;
  int link_wait;
  int splice_delay;
  longint last_link_cycle[PORTS];
  bit manual_reads;
  int cells_checked;
  int segments_spliced;
  int deq_back_to_back;
  int splice_deq_same;
  int splice_read_same;
  int link_forwards;
  longint deq_cycles;
  bit dequeued_queues[NUM_QUEUES];
  int min_free;
  int conflicts;

  function automatic voq_id_t voq_of(int queue);
    voq_id_t voq;
    voq.mcast = (queue >= NUM_FI * NUM_CLASSES);
    voq.dst_fi = voq.mcast ? '0 : 6'(queue / NUM_CLASSES);
    voq.traffic_class = 3'(queue % NUM_CLASSES);
    return voq;
  endfunction

  // Set a cell's chunk count, and the cell as it reads back: every chunk past
  // the count is zero, whatever was written there
  function automatic logic [CELL_BYTES*8-1:0] with_chunk_count(logic [CELL_BYTES*8-1:0] data,
                                                               int chunks);
    cell_header_t header;
    header = data[CHUNK_WIDTH-1:0];
    header.num_chunks = CHUNK_INDEX_WIDTH'(chunks);
    data[CHUNK_WIDTH-1:0] = header;
    return data;
  endfunction

  function automatic logic [CELL_BYTES*8-1:0] visible(logic [CELL_BYTES*8-1:0] data);
    cell_header_t header;
    header = data[CHUNK_WIDTH-1:0];
    for (int column = 1; column < CELL_COLUMNS; column++) begin
      if (column > int'(header.num_chunks)) data[CHUNK_WIDTH*column+:CHUNK_WIDTH] = '0;
    end
    return data;
  endfunction

  function automatic int queue_of(voq_id_t voq);
    return voq.mcast ? NUM_FI * NUM_CLASSES + int'(voq.traffic_class) :
        int'(voq.dst_fi) * NUM_CLASSES + int'(voq.traffic_class);
  endfunction

  // ---------------------------------------------------------------------------
  // Packer side: each port builds segments of whole cells in random column order
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [CELL_PTR_WIDTH-1:0] cell_ptr;
    logic [CELL_BYTES*8-1:0] data;
    bit seg_start;
    bit seg_end;
  } cell_t;

  cell_t expected[NUM_QUEUES][$];
  bit building[PORTS];
  int build_queue[PORTS];
  int build_cells[PORTS];
  cell_t build_list[PORTS][$];
  logic [CELL_COLUMNS-1:0] build_written[PORTS][$];
  int links_done[PORTS];
  int segments_sent[PORTS];
  int model_count[NUM_QUEUES];

  // Cycles from a link given now to the write of its lane slot into the
  // table. Lane L takes port L - turn, and a slot filled in its own turn
  // waits for the next one.
  function automatic int slot_wait(int port, logic [CELL_PTR_WIDTH-1:0] cell_ptr);
    int wait_cycles;
    wait_cycles = (int'(cell_ptr[1:0]) - port - int'(u_bm.u_queues.u_links.link_turn_q)) & (PORTS - 1);
    return (wait_cycles == 0) ? PORTS : wait_cycles;
  endfunction

  function automatic bit segment_written(int port);
    if (build_list[port].size() != build_cells[port]) return 1'b0;
    foreach (build_written[port][k]) if (build_written[port][k] != '1) return 1'b0;
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      write[port] = '0;
      link_valid[port] = 1'b0;
      link[port] = '0;
      pool_pop[port] = 1'b0;
      count_event[port] = '0;
      if (!rst_n) begin
        building[port] = 1'b0;
        build_list[port].delete();
        build_written[port].delete();
      end else if (traffic_on) begin
        // Start a segment
        if (!building[port] && segments_sent[port] < segments_to_send[port]) begin
          building[port] = 1'b1;
          build_queue[port] = $urandom_range(queue_span - 1);
          if ($urandom_range(99) < mcast_percent) build_queue[port] = NUM_FI * NUM_CLASSES + $urandom_range(7);
          if (cycle_queues) begin
            build_queue[port] = next_queue;
            next_queue = (next_queue + 1) % NUM_QUEUES;
          end
          build_cells[port] = $urandom_range(max_cells, min_cells);
          links_done[port]  = 0;
        end
        // Take a cell
        if (building[port] && build_list[port].size() < build_cells[port] && pool_valid[port]) begin
          cell_t item;
          pool_pop[port] = 1'b1;
          count_event[port].take_valid = 1'b1;
          count_event[port].take_queue = FI_QUEUE_WIDTH'(build_queue[port]);
          item.cell_ptr  = pool_cell[port];
          for (int i = 0; i < CELL_BYTES / 4; i++) item.data[32*i+:32] = $urandom;
          item.data = with_chunk_count(item.data, $urandom_range(PAYLOAD_CHUNKS, 1));
          item.seg_start = (build_list[port].size() == 0);
          item.seg_end = (build_list[port].size() == build_cells[port] - 1);
          build_list[port].push_back(item);
          build_written[port].push_back('0);
        end
        // Write columns, at most one per column, in random cells
        foreach (build_written[port][k]) begin
          for (int column = 0; column < CELL_COLUMNS; column++) begin
            if (!build_written[port][k][column] && !write[port].valid[column] &&
                write_ready[port][column] && $urandom_range(
                    99
                ) < write_percent) begin
              write[port].valid[column] = 1'b1;
              write[port].cell_ptr[column] = build_list[port][k].cell_ptr;
              write[port].data[column] = build_list[port][k].data[CHUNK_WIDTH*column+:CHUNK_WIDTH];
              build_written[port][k][column] = 1'b1;
            end
          end
        end
        // Link each cell to the one SUBLISTS places on, when its lane slot has
        // room. With a set wait, the link goes out once the cells are written
        // and only in a cycle where its slot holds it that many cycles.
        if (links_done[port] < build_list[port].size() - SUBLISTS &&
            link_ready[port][build_list[port][links_done[port]].cell_ptr[1:0]] &&
            (link_wait == 0 || (segment_written(port) &&
             slot_wait(port, build_list[port][links_done[port]].cell_ptr) == link_wait))) begin
          link_valid[port] = 1'b1;
          link[port].cell_ptr = build_list[port][links_done[port]].cell_ptr;
          link[port].next_ptr = build_list[port][links_done[port]+SUBLISTS].cell_ptr;
          links_done[port]++;
          last_link_cycle[port] = cycle;
        end
      end
    end
  end

  // Splice once every column of every cell is out, holding the request until granted
  always @(negedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      splice_valid[port] = rst_n && building[port] && segment_written(port) &&
          links_done[port] == ((build_cells[port] > SUBLISTS) ? build_cells[port] - SUBLISTS : 0) &&
          (splice_delay == 0 || cycle - last_link_cycle[port] >= longint'(splice_delay));
      splice[port] = '0;
      if (splice_valid[port]) begin
        splice[port].voq = voq_of(build_queue[port]);
        for (int k = 0; k < SUBLISTS && k < build_cells[port]; k++) begin
          splice[port].head[k] = build_list[port][k].cell_ptr;
          splice[port].tail[k] = build_list[port][build_cells[port]-1-k].cell_ptr;
        end
        splice[port].cells = 7'(build_cells[port]);
        splice[port].group = 12'(build_queue[port] * 3);
      end
    end
  end

  int avail[NUM_QUEUES];
  int splice_queue_now;

  // A queue counts every cell taken for it
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        if (count_event[port].take_valid) model_count[int'(count_event[port].take_queue)]++;
      end
    end
  end

  always @(posedge clk) begin
    splice_queue_now = -1;
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        if (splice_valid[port] && splice_ready[port]) begin
          int queue;
          queue = build_queue[port];
          foreach (build_list[port][k]) expected[queue].push_back(build_list[port][k]);
          build_list[port].delete();
          build_written[port].delete();
          building[port] = 1'b0;
          segments_sent[port]++;
          segments_spliced++;
          splice_queue_now = queue;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler: random, and a dequeue chasing each splice onto a busy queue
  // ---------------------------------------------------------------------------
  int last_queue;
  int chase_queue;
  int pending_queue[$];

  always @(negedge clk) begin
    deq_valid = 1'b0;
    deq = '0;
    if (rst_n && sched_on) begin
      int choice;
      choice = -1;
      if (chase_splices && chase_queue >= 0 && avail[chase_queue] > 0) begin
        choice = chase_queue;
      end else if ($urandom_range(99) < deq_percent) begin
        if (last_queue >= 0 && avail[last_queue] > 0 && $urandom_range(99) < same_percent) begin
          choice = last_queue;
        end else if (rotate_queues) begin
          for (int i = 1; i <= NUM_QUEUES; i++) begin
            if (choice < 0 && avail[(last_queue+i)%NUM_QUEUES] > 0) choice = (last_queue + i) % NUM_QUEUES;
          end
        end else begin
          int start;
          start = $urandom_range(NUM_QUEUES - 1);
          for (int i = 0; i < NUM_QUEUES; i++) begin
            if (choice < 0 && avail[(start+i)%NUM_QUEUES] > 0) choice = (start + i) % NUM_QUEUES;
          end
        end
      end
      if (choice >= 0) begin
        deq_valid = 1'b1;
        deq.voq   = voq_of(choice);
        avail[choice]--;
        last_queue = choice;
      end
    end
    chase_queue = -1;
  end

  always @(posedge clk) begin
    if (rst_n && splice_queue_now >= 0) chase_queue = splice_queue_now;
    if (rst_n && u_bm.u_queues.d1_valid_q && deq_valid && queue_of(
            deq.voq
        ) == int'(u_bm.u_queues.d1_queue_q)) begin
      deq_back_to_back++;
    end
    if (rst_n && u_bm.u_queues.d1_valid_q && u_bm.u_queues.s1_valid_q &&
        u_bm.u_queues.d1_queue_q == u_bm.u_queues.s1_queue_q) begin
      splice_deq_same++;
    end
    if (rst_n && u_bm.u_queues.d2_valid_q && u_bm.u_queues.s1_valid_q &&
        u_bm.u_queues.d2_queue_q == u_bm.u_queues.s1_queue_q) begin
      splice_read_same++;
    end
    if (rst_n && u_bm.u_queues.d3_valid_q && !u_bm.u_queues.d3_in_segment_q &&
        (u_bm.u_queues.d3_splice_hit_q || u_bm.u_queues.d3_write_hit_q)) begin
      link_forwards++;
    end
    if (rst_n && deq_valid) begin
      deq_cycles++;
      dequeued_queues[queue_of(deq.voq)] = 1'b1;
    end
    if (rst_n && int'(stat_free_count) < min_free) min_free = int'(stat_free_count);
  end

  // Dequeue rate over a window: cycles, dequeues and answers inside it
  bit rate_watch;
  longint rate_start;
  longint rate_last;
  longint rate_deqs;
  longint rate_rsps;
  longint rate_gaps;
  int rate_queue;

  always @(posedge clk) begin
    if (rst_n && rate_watch) begin
      bit counted;
      counted = deq_valid && (rate_queue < 0 || queue_of(deq.voq) == rate_queue);
      if (counted) begin
        if (rate_deqs == 0) rate_start = cycle;
        else rate_gaps += cycle - rate_last - 1;
        rate_last = cycle;
        rate_deqs++;
      end
      if (rsp_valid && rate_deqs != 0) rate_rsps++;
    end
  end

  // ---------------------------------------------------------------------------
  // Notices, responses, plane reads, frees
  // ---------------------------------------------------------------------------
  typedef struct {
    int queue;
    cell_t wanted;
    logic [CELL_PTR_WIDTH-1:0] cell_ptr;
  } work_t;

  work_t work[$];
  work_t plane_work[NUM_PLANES][$];
  longint plane_start[NUM_PLANES][$];
  longint plane_last_start[NUM_PLANES];
  int plane_beats[NUM_PLANES];
  logic [CELL_BYTES*8-1:0] plane_cell[NUM_PLANES];
  logic [CELL_PTR_WIDTH-1:0] free_fifo[$];

  always @(posedge clk) begin
    if (rst_n && seg_valid) avail[queue_of(seg.voq)] += int'(seg.cells);
    if (rst_n && deq_valid) pending_queue.push_back(queue_of(deq.voq));
    if (rst_n && rsp_valid) begin
      work_t item;
      item.queue = pending_queue.pop_front();
      if (expected[item.queue].size() == 0) begin
        $display("ERROR queue %0d dequeued with nothing expected", item.queue);
        errors++;
      end else begin
        item.wanted   = expected[item.queue].pop_front();
        item.cell_ptr = rsp.cell_ptr;
        model_count[item.queue]--;
        if (queue_of(
                rsp.voq
            ) != item.queue || rsp.cell_ptr != item.wanted.cell_ptr ||
                rsp.seg_start != item.wanted.seg_start || rsp.seg_end != item.wanted.seg_end) begin
          $display("ERROR queue %0d dequeued cell %0d (%0d%0d), expected %0d (%0d%0d)", item.queue,
                   rsp.cell_ptr, rsp.seg_start, rsp.seg_end, item.wanted.cell_ptr,
                   item.wanted.seg_start, item.wanted.seg_end);
          errors++;
        end
        work.push_back(item);
      end
    end
  end

  always @(negedge clk) begin
    read_valid = '0;
    read = '0;
    if (rst_n && frame.data_slot) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (int'(frame.data_slot_index) % BEATS_PER_CELL == plane &&
            data_slots - plane_last_start[plane] >= longint'(BEATS_PER_CELL) &&
            work.size() != 0 && $urandom_range(
                99
            ) < read_percent) begin
          read_valid[plane] = 1'b1;
          read[plane].cell_ptr = work[0].cell_ptr;
          plane_work[plane].push_back(work.pop_front());
          plane_start[plane].push_back(data_slots);
          plane_last_start[plane] = data_slots;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (rst_n && beat_valid[plane] && !manual_reads) begin
        int expect_beat;
        expect_beat = (plane_start[plane].size() == 0) ? -1 :
            int'(data_slots - plane_start[plane][0]) - int'(BM_READ_LATENCY);
        if (expect_beat != plane_beats[plane] || beat[plane].sop != (plane_beats[plane] == 0) ||
            beat[plane].eop != (plane_beats[plane] == BEATS_PER_CELL - 1)) begin
          $display("ERROR plane %0d beat %0d out of place", plane, plane_beats[plane]);
          errors++;
        end
        plane_cell[plane][BEAT_WIDTH*plane_beats[plane]+:BEAT_WIDTH] = beat[plane].data;
        plane_beats[plane]++;
        if (plane_beats[plane] == BEATS_PER_CELL) begin
          work_t item;
          item = plane_work[plane].pop_front();
          void'(plane_start[plane].pop_front());
          plane_beats[plane] = 0;
          cells_checked++;
          if (plane_cell[plane] != visible(item.wanted.data)) begin
            $display("ERROR cell %0d of queue %0d read back wrong", item.cell_ptr, item.queue);
            errors++;
          end
          free_fifo.push_back(item.cell_ptr);
        end
      end
    end
  end

  always @(negedge clk) begin
    free_valid = 1'b0;
    free = '0;
    if (rst_n && free_fifo.size() != 0) begin
      free_valid = 1'b1;
      free.cell_ptr = free_fifo.pop_front();
    end
  end

  logic [CELL_COLUMNS-1:0] port0_queued;
  logic [CELL_COLUMNS-1:0] bank0_parked;

  for (genvar column = 0; column < CELL_COLUMNS; column++) begin : gen_conflicts
    always @(posedge clk) begin
      if (rst_n) begin
        conflicts += $countones(u_bm.u_cellbuf.gen_column[column].u_column.queued &
                                u_bm.u_cellbuf.gen_column[column].u_column.head_live &
                                ~u_bm.u_cellbuf.gen_column[column].u_column.head_free);
      end
    end
    assign port0_queued[column] = (u_bm.u_cellbuf.gen_column[column].u_column.queue_count_q[0] != 0);
    assign bank0_parked[column] = u_bm.u_cellbuf.gen_column[column].u_column.stage_valid_q[0];
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic clear_state();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      expected[queue].delete();
      avail[queue] = 0;
      model_count[queue] = 0;
    end
    for (int port = 0; port < PORTS; port++) begin
      segments_sent[port] = 0;
      segments_to_send[port] = 0;
    end
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      plane_work[plane].delete();
      plane_start[plane].delete();
      plane_last_start[plane] = -100;
      plane_beats[plane] = 0;
    end
    work.delete();
    free_fifo.delete();
    pending_queue.delete();
    last_queue  = -1;
    chase_queue = -1;
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] initialized after %0d cycles", cycle, waited);
    if (waited > VOQ_CELLS / PORTS + 8) begin
      $display("ERROR initialization took %0d cycles", waited);
      errors++;
    end
    repeat (4) @(posedge clk);
    if (int'(free_count) != VOQ_CELLS) begin
      $display("ERROR %0d free cells after initialization", free_count);
      errors++;
    end
  endtask

  function automatic bit all_sent();
    for (int port = 0; port < PORTS; port++) begin
      if (segments_sent[port] < segments_to_send[port]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Occupancy and thresholds against the model, with traffic paused
  task automatic check_counts(string phase);
    int free_total;
    int limit;
    int saved_read;

    @(negedge clk);
    traffic_on = 1'b0;
    sched_on = 1'b0;
    saved_read = read_percent;
    read_percent = 0;
    // Let reads and frees in flight finish, so the pools stand still
    repeat (40) @(posedge clk);
    free_total = int'(free_count);
    limit = free_total >> cfg.voq_alpha_shift;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      @(negedge clk);
      stat_queue_index = QUEUE_WIDTH'(queue);
      @(posedge clk);
      @(negedge clk);
      if (int'(stat_queue_count) != model_count[queue] ||
          queue_over[queue] != (model_count[queue] >= limit)) begin
        $display("ERROR %s: queue %0d holds %0d (model %0d), over %0b with limit %0d", phase,
                 queue, stat_queue_count, model_count[queue], queue_over[queue], limit);
        errors++;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int total;
      total = 0;
      for (int queue = 0; queue < NUM_QUEUES; queue++)
      if (queue % NUM_CLASSES == c) total += model_count[queue];
      if (int'(stat_class_count[c]) != total || class_over[c] != (total >= int'(cfg.class_threshold[c]))) begin
        $display("ERROR %s: class %0d holds %0d (model %0d), over %0b", phase, c,
                 stat_class_count[c], total, class_over[c]);
        errors++;
      end
    end
    $display("[%0d] %s: counts checked, %0d free cells, queue limit %0d", cycle, phase, free_total,
             limit);
    @(negedge clk);
    traffic_on = 1'b1;
    sched_on = 1'b1;
    read_percent = saved_read;
  endtask

  task automatic drain(string phase);
    longint start;
    start = cycle;
    while (!all_sent() || work.size() != 0 || free_fifo.size() != 0 ||
           stat_free_count != CELL_COUNT_WIDTH'(VOQ_CELLS) || stat_queued_count != 0) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        $display("ERROR %s: drain stuck, %0d free", phase, stat_free_count);
        errors++;
        return;
      end
    end
    repeat (20) @(posedge clk);
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (expected[queue].size() != 0) begin
        $display("ERROR %s: queue %0d still expects %0d cells", phase, queue,
                 expected[queue].size());
        errors++;
      end
    end
    $display(
        "[%0d] %s: %0d segments, %0d cells checked, back-to-back %0d, splice with dequeue %0d and %0d, links forwarded %0d, held write cycles %0d",
        cycle, phase, segments_spliced, cells_checked, deq_back_to_back, splice_deq_same,
        splice_read_same, link_forwards, conflicts);
  endtask

  task automatic run(int count, int cells, int span, int writes, string phase);
    @(negedge clk);
    for (int port = 0; port < PORTS; port++) segments_to_send[port] = count;
    max_cells = cells;
    queue_span = span;
    write_percent = writes;
    traffic_on = 1'b1;
    sched_on = 1'b1;
    repeat (count * 2) @(posedge clk);
    check_counts(phase);
    drain(phase);
  endtask

  // A next-cell link read one cycle after it lands in the table. One
  // three-cell segment at a time goes to an empty queue and is dequeued at
  // once, for every wait of its link in the lane slot and every splice delay
  // after the link, so the closest pairing comes up whatever the seed.
  task automatic test_linkslot();
    int reads_before;
    min_cells = 3;
    max_cells = 3;
    queue_span = 4;
    mcast_percent = 0;
    write_percent = 100;
    deq_percent = 100;
    same_percent = 100;
    for (int wait_cycles = 1; wait_cycles <= PORTS; wait_cycles++) begin
      for (int delay = 1; delay <= 3; delay++) begin
        int port;
        port = (wait_cycles + delay) % PORTS;
        reads_before = u_bm.u_queues.u_links.u_links_chk.close_reads;
        @(negedge clk);
        link_wait = wait_cycles;
        splice_delay = delay;
        segments_to_send[port] = segments_sent[port] + 1;
        traffic_on = 1'b1;
        sched_on = 1'b1;
        drain("link slot");
        $display("[%0d] link slot: port %0d, slot wait %0d, splice %0d after the link: %0d close reads",
                 cycle, port, wait_cycles, delay,
                 u_bm.u_queues.u_links.u_links_chk.close_reads - reads_before);
      end
    end
    link_wait = 0;
    splice_delay = 0;
    $display("[%0d] link slot: %0d link reads one cycle after landing, closest %0d", cycle,
             u_bm.u_queues.u_links.u_links_chk.close_reads,
             u_bm.u_queues.u_links.u_links_chk.closest_gap);
    if (u_bm.u_queues.u_links.u_links_chk.close_reads == 0) begin
      $display("ERROR link slot: no link was read one cycle after landing");
      errors++;
    end
  endtask

  // A read of a cell whose chunks all wait behind reads of the same bank must
  // see them. Every plane reads cell 0 while port 0 writes cell 16 and then
  // cell 8, all in bank 0, so cell 16's chunks park in each column's bank
  // stage and cell 8's wait behind them in the port's queues. Plane 0 then
  // reads cell 8 and plane 1 cell 16 in the same frame. The cells stay in
  // their pool, which no one draws from during this test.
  logic [CELL_BYTES*8-1:0] forward_cell[2];
  int forward_beats[2];
  int forward_queued;
  int forward_parked;

  for (genvar plane = 0; plane < 2; plane++) begin : gen_forward_capture
    always @(posedge clk) begin
      if (manual_reads && beat_valid[plane] && forward_beats[plane] >= 0 &&
          forward_beats[plane] < BEATS_PER_CELL) begin
        forward_cell[plane][BEAT_WIDTH*forward_beats[plane]+:BEAT_WIDTH] = beat[plane].data;
        forward_beats[plane]++;
      end
    end
  end

  task automatic test_forward();
    logic [CELL_BYTES*8-1:0] data[2];
    int forward_ptr[2];
    forward_ptr = '{8, 16};
    for (int index = 0; index < 2; index++) begin
      for (int i = 0; i < CELL_BYTES / 4; i++) data[index][32*i+:32] = $urandom;
      data[index] = with_chunk_count(data[index], PAYLOAD_CHUNKS);
      forward_beats[index] = -1;
    end
    read_percent = 0;
    manual_reads = 1'b1;
    forward_queued = 0;
    forward_parked = 0;
    // Start of a frame
    @(negedge clk);
    while (!(frame.data_slot && frame.data_slot_index == 5'd0)) @(negedge clk);
    for (int slot = 0; slot < 32; slot++) begin
      if (slot != 0) @(negedge clk);
      #1;
      read_valid = '0;
      read = '0;
      if (slot < 24) begin
        read_valid[slot%BEATS_PER_CELL] = 1'b1;
        if (slot == 16) read[0].cell_ptr = CELL_PTR_WIDTH'(forward_ptr[0]);
        if (slot == 17) read[1].cell_ptr = CELL_PTR_WIDTH'(forward_ptr[1]);
      end
      write[0] = '0;
      if (slot == 9 || slot == 10) begin
        write[0].valid = '1;
        for (int column = 0; column < CELL_COLUMNS; column++) begin
          write[0].cell_ptr[column] = CELL_PTR_WIDTH'(forward_ptr[10-slot]);
          write[0].data[column] = data[10-slot][CHUNK_WIDTH*column+:CHUNK_WIDTH];
        end
      end
      if (slot == 17) begin
        forward_queued = $countones(port0_queued);
        forward_parked = $countones(bank0_parked);
      end
      if (slot == 19) forward_beats[0] = 0;
      if (slot == 20) forward_beats[1] = 0;
    end
    @(negedge clk);
    #1;
    read_valid = '0;
    write[0]   = '0;
    repeat (20) @(posedge clk);
    $display("[%0d] forward: %0d columns with a queued chunk and %0d with a parked one when the reads began, %0d and %0d beats read",
             cycle, forward_queued, forward_parked, forward_beats[0], forward_beats[1]);
    if (forward_queued == 0 || forward_parked == 0) begin
      $display("ERROR forward: no chunk was queued or parked, so the reads never needed one");
      errors++;
    end
    for (int index = 0; index < 2; index++) begin
      if (forward_beats[index] != BEATS_PER_CELL || forward_cell[index] != data[index]) begin
        $display("ERROR forward: cell %0d read back wrong", forward_ptr[index]);
        errors++;
      end
      cells_checked++;
    end
    manual_reads = 1'b0;
    read_percent = 100;
  endtask

  // ---------------------------------------------------------------------------
  // Stop reference: a queue counts a cell taken and a dequeue from the second
  // cycle after the event, the
  // levels step through their registers from the free count, and each bit is
  // registered once more
  // ---------------------------------------------------------------------------
  int stop_taken[2][NUM_QUEUES];
  int stop_dequeued[2][NUM_QUEUES];
  int stop_occ[NUM_QUEUES];
  bit stop_expect[NUM_QUEUES];
  bit class_stop_expect[NUM_CLASSES];
  int queue_limit_model;
  int queue_raise_model;
  int queue_lower_model;
  int class_raise_model[NUM_CLASSES];
  int class_lower_model[NUM_CLASSES];
  int class_occ_seen[NUM_CLASSES];
  int stop_raised;
  int stop_lowered;
  int stop_checks;

  function automatic int level_below(int limit, int amount);
    return (limit > amount) ? limit - amount : 0;
  endfunction

  task automatic stop_clear();
    foreach (stop_taken[d, q]) stop_taken[d][q] = 0;
    foreach (stop_dequeued[d, q]) stop_dequeued[d][q] = 0;
    foreach (stop_expect[q]) stop_expect[q] = 1'b0;
    foreach (class_stop_expect[c]) class_stop_expect[c] = 1'b0;
    // Reset values: levels above any count
    queue_limit_model = 0;
    queue_raise_model = (1 << CELL_COUNT_WIDTH) - 1;
    queue_lower_model = (1 << CELL_COUNT_WIDTH) - 1;
    foreach (class_raise_model[c]) class_raise_model[c] = (1 << CELL_COUNT_WIDTH) - 1;
    foreach (class_lower_model[c]) class_lower_model[c] = (1 << CELL_COUNT_WIDTH) - 1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      stop_clear();
    end else begin
      int raise;
      int lower;
      int class_occ[NUM_CLASSES];

      // Compare, then step the model one cycle
      for (int q = 0; q < NUM_QUEUES; q++) stop_occ[q] = stop_taken[1][q] - stop_dequeued[1][q];
      for (int q = 0; q < NUM_QUEUES; q++) begin
        bit want;
        want = stop_expect[q] || class_stop_expect[q%NUM_CLASSES];
        stop_checks++;
        if (host_stop[q] !== want) begin
          if (errors < 20) begin
            $display(
                "ERROR [%0d] stop of queue %0d is %0b, expected %0b (cells %0d, class %0d/%0d)",
                cycle, q, host_stop[q], want, stop_occ[q], stat_class_count[q%NUM_CLASSES],
                class_occ_seen[q%NUM_CLASSES]);
          end
          errors++;
        end
      end
      raise = queue_raise_model;
      lower = queue_lower_model;
      foreach (class_occ[c]) class_occ_seen[c] = class_occ[c];
      foreach (class_occ[c]) class_occ[c] = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        class_occ[q%NUM_CLASSES] += stop_occ[q];
        if (stop_occ[q] >= raise) begin
          if (!stop_expect[q]) stop_raised++;
          stop_expect[q] = 1'b1;
        end else if (stop_occ[q] < lower) begin
          if (stop_expect[q]) stop_lowered++;
          stop_expect[q] = 1'b0;
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int class_raise;
        int class_lower;
        class_raise = class_raise_model[c];
        class_lower = class_lower_model[c];
        if (class_occ[c] >= class_raise) begin
          class_stop_expect[c] = 1'b1;
        end else if (class_occ[c] < class_lower) begin
          class_stop_expect[c] = 1'b0;
        end
      end
      // Step the level registers: the limit from the free count, the upper
      // level from the limit, the lower level from the upper one
      queue_lower_model = level_below(queue_raise_model, int'(cfg.stop_hysteresis));
      queue_raise_model = level_below(queue_limit_model, int'(cfg.stop_margin));
      queue_limit_model = int'(stat_free_count) >> cfg.voq_alpha_shift;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_lower_model[c] = level_below(class_raise_model[c], int'(cfg.stop_hysteresis));
        class_raise_model[c] = level_below(int'(cfg.class_threshold[c]), int'(cfg.stop_margin));
      end

      // Take this cycle's cells taken and dequeue requests
      stop_taken[1] = stop_taken[0];
      stop_dequeued[1] = stop_dequeued[0];
      for (int port = 0; port < PORTS; port++) begin
        if (count_event[port].take_valid) stop_taken[0][int'(count_event[port].take_queue)]++;
      end
      if (deq_valid) stop_dequeued[0][queue_of(deq.voq)]++;
    end
  end

  // Count the dequeues of one queue, or of any with -1, from the next cycle on
  task automatic rate_begin(int queue);
    rate_queue = queue;
    rate_deqs  = 0;
    rate_rsps  = 0;
    rate_gaps  = 0;
    rate_watch = 1'b1;
  endtask

  // Close the window once the last answer is in, and require one dequeue
  // in every cycle of it
  task automatic rate_end(string phase, int minimum);
    longint window;
    repeat (6) @(posedge clk);
    rate_watch = 1'b0;
    window = rate_last - rate_start + 1;
    $display("[%0d] %s: %0d dequeues in %0d cycles, rate %0.4f per cycle, %0d idle cycles, %0d answers",
             cycle, phase, rate_deqs, window, real'(rate_deqs) / real'(window), rate_gaps,
             rate_rsps);
    if (rate_deqs < longint'(minimum) || rate_gaps != 0 || rate_deqs != window ||
        rate_rsps != rate_deqs) begin
      $display("ERROR %s: the dequeues did not run at one per cycle", phase);
      errors++;
    end
  endtask

  function automatic int avail_total();
    int total;
    total = 0;
    foreach (avail[queue]) total += avail[queue];
    return total;
  endfunction

  // Build segments with the scheduler off until the queues hold the cells
  // wanted, then stop the ports where they are
  task automatic fill(int cells, string phase);
    longint start;
    @(negedge clk);
    sched_on = 1'b0;
    for (int port = 0; port < PORTS; port++) segments_to_send[port] = segments_sent[port] + 1000000;
    traffic_on = 1'b1;
    start = cycle;
    while (avail_total() < cells) begin
      @(posedge clk);
      if (cycle - start > 8 * VOQ_CELLS) begin
        $display("ERROR %s: %0d of %0d cells queued", phase, avail_total(), cells);
        errors++;
        break;
      end
    end
    @(negedge clk);
    traffic_on = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      segments_to_send[port] = segments_sent[port] + (building[port] ? 1 : 0);
    end
    repeat (40) @(posedge clk);
    $display("[%0d] %s: %0d cells queued", cycle, phase, avail_total());
  endtask

  // Dequeue every queued cell, with the ports stopped
  task automatic empty_queues(string phase, int queue, int minimum);
    longint start;
    @(negedge clk);
    rate_begin(queue);
    sched_on = 1'b1;
    start = cycle;
    while (avail_total() != 0 && cycle - start < 4 * VOQ_CELLS) @(posedge clk);
    @(negedge clk);
    sched_on = 1'b0;
    rate_end(phase, minimum);
  endtask

  task automatic resume_and_drain(string phase);
    @(negedge clk);
    traffic_on = 1'b1;
    sched_on = 1'b1;
    drain(phase);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("ats_fi_voq_bm_tb: test %s seed %0d", test_name, seed);
    errors = 0;
    cycle = 0;
    data_slots = 0;
    cells_checked = 0;
    segments_spliced = 0;
    deq_back_to_back = 0;
    splice_deq_same = 0;
    conflicts = 0;
    traffic_on = 1'b0;
    sched_on = 1'b0;
    chase_splices = 1'b0;
    link_wait = 0;
    splice_delay = 0;
    manual_reads = 1'b0;
    min_cells = 1;
    mcast_percent = 10;
    rotate_queues = 1'b0;
    cycle_queues = 1'b0;
    next_queue = 0;
    rate_watch = 1'b0;
    splice_read_same = 0;
    link_forwards = 0;
    deq_cycles = 0;
    min_free = 1 << 30;
    deq_percent = 60;
    same_percent = 60;
    read_percent = 100;
    stop_raised = 0;
    stop_lowered = 0;
    stop_checks = 0;
    cfg = '0;
    cfg.stop_margin = 16'd64;
    cfg.stop_hysteresis = 16'd32;
    cfg.voq_alpha_shift = 3'd2;
    for (int c = 0; c < NUM_CLASSES; c++) cfg.class_threshold[c] = 16'(40 + 10 * c);
    if (test_name == "stop") begin
      // A small margin puts the levels among a few busy queues, so the stops
      // rise and fall many times. The settings stay fixed from reset on.
      cfg.voq_alpha_shift = 3'd4;
      cfg.stop_margin = 16'd40;
      cfg.stop_hysteresis = 16'd6;
    end
    stat_queue_index = '0;
    clear_state();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_init();

    case (test_name)
      "random": begin
        run(200, 5, NUM_QUEUES - NUM_CLASSES, 60, "random");
        run(200, 3, 4, 100, "few queues");
      end
      "backtoback": begin
        deq_percent   = 100;
        same_percent  = 95;
        chase_splices = 1'b1;
        run(300, 6, 3, 100, "back to back");
        // Require the forward of a segment link into d2 only at 1,024
        // cells, the one size where this run has been seen to reach it
        if (deq_back_to_back < 100 || splice_deq_same < 20 || splice_read_same < 20 ||
            (link_forwards == 0 && VOQ_CELLS <= 1024)) begin
          $display("ERROR back to back: %0d back-to-back dequeues, %0d and %0d splices meeting a dequeue, %0d segment links forwarded",
                   deq_back_to_back, splice_deq_same, splice_read_same, link_forwards);
          errors++;
        end
      end
      "stream": begin
        // One queue filled, then dequeued at one cell per cycle
        int per_round;
        mcast_percent = 0;
        queue_span = 1;
        max_cells = 8;
        write_percent = 100;
        deq_percent = 100;
        same_percent = 100;
        per_round = VOQ_CELLS * 3 / 4;
        for (int round = 0; round < ((VOQ_CELLS >= 8192) ? 1 : 3); round++) begin
          fill(per_round, "stream fill");
          last_queue = 0;
          empty_queues("stream", 0, per_round);
        end
        resume_and_drain("stream");
      end
      "interleave": begin
        // Every queue filled, then dequeued in turn, one cell per cycle
        int missed;
        queue_span = NUM_QUEUES - NUM_CLASSES;
        max_cells = 4;
        write_percent = 100;
        deq_percent = 100;
        same_percent = 0;
        rotate_queues = 1'b1;
        cycle_queues = 1'b1;
        fill(VOQ_CELLS / 2, "interleave fill");
        cycle_queues = 1'b0;
        foreach (dequeued_queues[queue]) dequeued_queues[queue] = 1'b0;
        empty_queues("interleave", -1, VOQ_CELLS / 2);
        missed = 0;
        foreach (dequeued_queues[queue]) if (!dequeued_queues[queue]) missed++;
        $display("[%0d] interleave: %0d of %0d queues dequeued", cycle, NUM_QUEUES - missed,
                 NUM_QUEUES);
        if (missed != 0) begin
          $display("ERROR interleave: %0d queues never dequeued", missed);
          errors++;
        end
        resume_and_drain("interleave");
      end
      "freelist": begin
        // Every cell taken with the scheduler off, then all returned
        longint start;
        queue_span = 8;
        max_cells = 6;
        write_percent = 100;
        deq_percent = 100;
        @(negedge clk);
        sched_on = 1'b0;
        for (int port = 0; port < PORTS; port++) segments_to_send[port] = 1000000;
        traffic_on = 1'b1;
        start = cycle;
        while (stat_free_count != '0 && cycle - start < 4 * VOQ_CELLS) @(posedge clk);
        repeat (20) begin
          @(posedge clk);
          if (stat_free_count != '0 || pool_valid != '0) begin
            $display("ERROR free list: %0d cells free, pools %b with every cell taken",
                     stat_free_count, pool_valid);
            errors++;
          end
        end
        $display("[%0d] free list: empty after %0d cycles, %0d cells queued", cycle,
                 cycle - start, avail_total());
        @(negedge clk);
        for (int port = 0; port < PORTS; port++) segments_to_send[port] = segments_sent[port] + 40;
        resume_and_drain("free list");
        if (min_free != 0 || int'(stat_free_count) != VOQ_CELLS || int'(free_count) != VOQ_CELLS) begin
          $display("ERROR free list: lowest %0d, now %0d of %0d", min_free, stat_free_count,
                   VOQ_CELLS);
          errors++;
        end
        $display("[%0d] free list: full again, %0d cells free", cycle, stat_free_count);
      end
      "linkslot": test_linkslot();
      "fullrate": begin
        deq_percent = 100;
        run(400, 8, NUM_QUEUES - NUM_CLASSES, 100, "full rate");
        if (conflicts == 0) begin
          $display("ERROR full rate: no write met a read in its bank");
          errors++;
        end
      end
      "forward": test_forward();
      "stop": begin
        deq_percent = 40;
        run(300, 6, 4, 100, "stop");
        $display("[%0d] stop: %0d raised, %0d lowered, %0d bit checks", cycle, stop_raised,
                 stop_lowered, stop_checks);
        if (stop_raised < 10 || stop_lowered < 10) begin
          $display("ERROR stop: too few stops raised or lowered");
          errors++;
        end
      end
      "reset": begin
        @(negedge clk);
        for (int port = 0; port < PORTS; port++) segments_to_send[port] = 1000;
        max_cells = 5;
        queue_span = 16;
        write_percent = 80;
        traffic_on = 1'b1;
        sched_on = 1'b1;
        repeat (700) @(posedge clk);
        $display("[%0d] reset in mid-traffic", cycle);
        traffic_on = 1'b0;
        sched_on = 1'b0;
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        clear_state();
        @(negedge clk);
        rst_n = 1'b1;
        wait_init();
        run(150, 5, NUM_QUEUES - NUM_CLASSES, 70, "after reset");
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    if (cells_checked == 0) begin
      $display("ERROR no cells read");
      errors++;
    end
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 1000000;
    wait (cycle > limit);
    $fatal(1, "TEST FAILED: watchdog at %0d cycles", limit);
  end

endmodule
