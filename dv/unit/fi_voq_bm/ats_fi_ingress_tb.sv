// FI ingress testbench: packer and VOQ buffer manager together

module ats_fi_ingress_tb #(
    parameter int NUM_FI = 4,
    parameter int VOQ_CELLS = 1024,
    parameter int NUM_PLANES = 8
);

  import ats_pkg::*;
  import fi_ingress_tb_pkg::*;

  localparam int PORTS = NUM_HOST_PORTS;
  localparam int NUM_QUEUES = NUM_FI * NUM_CLASSES + NUM_CLASSES;
  localparam int QUEUE_WIDTH = $clog2(NUM_QUEUES);

  // ---------------------------------------------------------------------------
  // Clock, reset, frame
  // ---------------------------------------------------------------------------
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
  logic [PORTS-1:0] host_tvalid;
  logic [PORTS-1:0] host_tready;
  logic [PORTS-1:0][HOST_DATA_WIDTH-1:0] host_tdata;
  logic [PORTS-1:0][HOST_KEEP_WIDTH-1:0] host_tkeep;
  logic [PORTS-1:0] host_tlast;
  host_rx_user_t [PORTS-1:0] host_tuser;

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
  packet_drop_reason_e [PORTS-1:0] stat_drop_reason;
  packer_drop_stat_t stat_voq_drop;
  logic [NUM_QUEUES-1:0] queue_over;
  logic [NUM_CLASSES-1:0] class_over;
  logic bm_init_done;
  logic packer_init_done;
  logic [PORTS-1:0] stat_drop;
  logic [PORTS-1:0][CELL_COUNT_WIDTH-1:0] stat_spare_count;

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
  logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] stat_class_count;
  logic [CELL_COUNT_WIDTH-1:0] stat_free_count;
  logic [CELL_COUNT_WIDTH-1:0] stat_queued_count;
  logic [CELL_COUNT_WIDTH-1:0] stat_in_read_count;
  logic [PORTS-1:0][CELL_COUNT_WIDTH-1:0] stat_held_count;
  logic [QUEUE_WIDTH-1:0] stat_queue_index;
  logic [CELL_COUNT_WIDTH-1:0] stat_queue_count;

  ats_fi_packer #(
      .NUM_FI(NUM_FI)
  ) u_packer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .host_fi_tvalid        (host_tvalid),
      .host_fi_tready        (host_tready),
      .host_fi_tdata         (host_tdata),
      .host_fi_tkeep         (host_tkeep),
      .host_fi_tlast         (host_tlast),
      .host_fi_tuser         (host_tuser),
      .bm_packer_init_done   (bm_init_done),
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
      .init_done             (packer_init_done),
      .stat_drop             (stat_drop),
      .stat_drop_reason      (stat_drop_reason),
      .stat_voq_drop         (stat_voq_drop),
      .stat_spare_count      (stat_spare_count)
  );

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
      .init_done             (bm_init_done),
      .stat_class_count      (stat_class_count),
      .stat_free_count       (stat_free_count),
      .stat_queued_count     (stat_queued_count),
      .stat_in_read_count    (stat_in_read_count),
      .stat_held_count       (stat_held_count),
      .stat_queue_index      (stat_queue_index),
      .stat_queue_count      (stat_queue_count)
  );

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  string test_name;
  int seed;
  int errors;
  fi_pack_model model;

  // Traffic shape, per port
  int send_count[PORTS];
  int size_mode;  // 0 fixed 64, 1 fixed 9216, 2 64 to 1500, 3 64 to 9216 mix, 4 64 to 256
  int gap_percent;
  int bad_percent;
  int mcast_percent;
  int groups;
  int fixed_dest[PORTS];  // -1 random
  int fixed_class[PORTS];  // -1 random
  bit traffic_on;

  // Scheduler and planes
  int deq_percent;
  int same_percent;
  int read_percent;
  bit sched_on;
  int blocked_queue;  // never dequeued while set, -1 none

  // Counters
  int sent[PORTS];
  int sent_good[PORTS];
  int sent_bad;
  int drops_seen;
  longint accepted_beats[PORTS];
  longint stalled_cycles[PORTS];
  int next_packet_id;
  int conflicts;
  int deepest;
  int deq_same_back_to_back;
  int splice_deq_same_cycle;
  int cells_read;

  // ---------------------------------------------------------------------------
  // Host drivers
  // ---------------------------------------------------------------------------
  fi_packet current[PORTS];
  int beat_index[PORTS];
  bit taken[PORTS];

  function automatic fi_packet make_packet(int port);
    fi_packet packet;
    int roll;
    packet = new();
    packet.id = next_packet_id++;
    packet.port = port;
    packet.kind = PKT_GOOD;
    roll = $urandom_range(99);
    if (roll < bad_percent) packet.kind = pkt_kind_e'($urandom_range(6, 1));
    case (size_mode)
      0: packet.len = 64;
      1: packet.len = 9216;
      2: packet.len = $urandom_range(1500, 64);
      4: packet.len = $urandom_range(256, 64);
      default: begin
        roll = $urandom_range(99);
        if (roll < 60) packet.len = $urandom_range(256, 64);
        else if (roll < 85) packet.len = $urandom_range(1500, 257);
        else packet.len = $urandom_range(9216, 1501);
      end
    endcase
    if (packet.kind == PKT_SHORT) packet.len = $urandom_range(63, 1);
    if (packet.kind == PKT_LONG) packet.len = $urandom_range(9400, 9217);
    if (packet.kind == PKT_KEEP_GAP && packet.len % 64 != 0 && packet.len % 64 < 4) packet.len += 4;
    if (packet.kind == PKT_MIDDLE_PARTIAL && packet.len <= 64) packet.len = 200;
    packet.traffic_class = (fixed_class[port] >= 0) ? fixed_class[port] : $urandom_range(7);
    packet.mcast = ($urandom_range(99) < mcast_percent);
    if (packet.mcast) begin
      packet.dest = 100 + $urandom_range(groups - 1);
    end else begin
      packet.dest = (fixed_dest[port] >= 0) ? fixed_dest[port] : $urandom_range(NUM_FI - 1);
      if (packet.kind == PKT_BAD_DEST) packet.dest = NUM_FI + $urandom_range(4000 - NUM_FI);
    end
    if (packet.mcast && packet.kind == PKT_BAD_DEST) packet.kind = PKT_KEEP_ZERO;
    packet.data = new[packet.len];
    foreach (packet.data[i]) packet.data[i] = 8'($urandom);
    packet.build(NUM_FI);
    return packet;
  endfunction

  task automatic drive_idle(int port);
    host_tvalid[port] = 1'b0;
    host_tdata[port]  = '0;
    host_tkeep[port]  = '0;
    host_tlast[port]  = 1'b0;
    host_tuser[port]  = '0;
  endtask

  // Cycle count for the slice monitors
  always @(posedge clk) begin
    fi_ingress_tb_pkg::now_cycle = cycle;
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) fi_ingress_tb_pkg::entering[port].delete();
    end
  end

  // Accept on the rising edge
  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (rst_n && !host_tready[port] && host_tvalid[port]) stalled_cycles[port]++;
      if (rst_n && host_tvalid[port] && host_tready[port] && current[port] != null) begin
        fi_packet packet;
        packet = current[port];
        accepted_beats[port]++;
        taken[port] = 1'b1;
        if (beat_index[port] == 0) begin
          packet.first_time = cycle;
          if (!packet.bad()) model.add_packet(packet);
          else model.add_dropped(packet);
        end
        if (beat_index[port] == 0) fi_ingress_tb_pkg::entering[port].push_back(packet);
        if (beat_index[port] == packet.beat_data.size() - 1) begin
          sent[port]++;
          if (packet.bad()) sent_bad++;
          else sent_good[port]++;
          current[port] = null;
          beat_index[port] = 0;
        end else begin
          beat_index[port]++;
        end
      end
    end
  end

  // Drive on the falling edge, holding a beat until it is taken
  always @(negedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      bit was_taken;
      was_taken   = taken[port];
      taken[port] = 1'b0;
      if (!rst_n) begin
        current[port] = null;
        beat_index[port] = 0;
        drive_idle(port);
      end else if (host_tvalid[port] && !was_taken && current[port] != null) begin
        // Held
      end else if (traffic_on && ($urandom_range(99) >= gap_percent)) begin
        if (current[port] == null && sent[port] < send_count[port]) begin
          current[port] = make_packet(port);
        end
        if (current[port] != null) begin
          fi_packet packet;
          packet = current[port];
          host_tvalid[port] = 1'b1;
          host_tdata[port] = packet.beat_data[beat_index[port]];
          host_tkeep[port] = packet.beat_keep[beat_index[port]];
          host_tlast[port] = (beat_index[port] == packet.beat_data.size() - 1);
          host_tuser[port].traffic_class = 3'(packet.traffic_class);
          host_tuser[port].mcast = packet.mcast;
          host_tuser[port].dest = 12'(packet.dest);
        end else begin
          drive_idle(port);
        end
      end else begin
        drive_idle(port);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler model
  // ---------------------------------------------------------------------------
  int avail[NUM_QUEUES];
  int last_deq_queue;
  int deq_order[NUM_QUEUES];
  int rsp_order[NUM_QUEUES];
  int pending_queue[$];

  function automatic voq_id_t voq_of(int queue);
    voq_id_t voq;
    voq.mcast = (queue >= NUM_FI * NUM_CLASSES);
    voq.dst_fi = voq.mcast ? '0 : 6'(queue / NUM_CLASSES);
    voq.traffic_class = 3'(queue % NUM_CLASSES);
    return voq;
  endfunction

  function automatic int queue_of(voq_id_t voq);
    return voq.mcast ? NUM_FI * NUM_CLASSES + int'(voq.traffic_class) :
        int'(voq.dst_fi) * NUM_CLASSES + int'(voq.traffic_class);
  endfunction

  always @(negedge clk) begin
    deq_valid = 1'b0;
    deq = '0;
    if (rst_n && sched_on && $urandom_range(99) < deq_percent) begin
      int choice;
      choice = -1;
      if (last_deq_queue >= 0 && avail[last_deq_queue] > 0 && last_deq_queue != blocked_queue &&
          $urandom_range(
              99
          ) < same_percent) begin
        choice = last_deq_queue;
      end else begin
        int start;
        start = $urandom_range(NUM_QUEUES - 1);
        for (int i = 0; i < NUM_QUEUES; i++) begin
          int queue;
          queue = (start + i) % NUM_QUEUES;
          if (choice < 0 && avail[queue] > 0 && queue != blocked_queue) choice = queue;
        end
      end
      if (choice >= 0) begin
        deq_valid = 1'b1;
        deq.voq   = voq_of(choice);
        avail[choice]--;
        last_deq_queue = choice;
      end
    end
  end

  // Back-to-back dequeues of one queue, and a splice meeting a dequeue of its queue
  always @(posedge clk) begin
    if (rst_n && u_bm.u_queues.d1_valid_q && deq_valid && queue_of(
            deq.voq
        ) == int'(u_bm.u_queues.d1_queue_q)) begin
      deq_same_back_to_back++;
    end
    if (rst_n && u_bm.u_queues.d1_valid_q && u_bm.u_queues.s1_valid_q &&
        u_bm.u_queues.d1_queue_q == u_bm.u_queues.s1_queue_q) begin
      splice_deq_same_cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Segment notices and dequeue responses
  // ---------------------------------------------------------------------------
  typedef struct {
    int queue;
    int order;
    logic [CELL_PTR_WIDTH-1:0] cell_ptr;
    bit seg_start;
    bit seg_end;
  } work_t;

  work_t work[$];

  always @(posedge clk) begin
    if (rst_n && seg_valid) begin
      int queue;
      queue = queue_of(seg.voq);
      avail[queue] += int'(seg.cells);
      model.seg_notice(queue, cycle, int'(seg.cells), int'(seg.group));
    end
    if (rst_n && deq_valid) pending_queue.push_back(queue_of(deq.voq));
    if (rst_n && rsp_valid) begin
      work_t item;
      if (pending_queue.size() == 0) begin
        $display("ERROR unexpected dequeue response");
        errors++;
      end else begin
        item.queue = pending_queue.pop_front();
        if (queue_of(rsp.voq) != item.queue) begin
          $display("ERROR dequeue response for queue %0d, expected %0d", queue_of(rsp.voq),
                   item.queue);
          errors++;
        end
        item.order = deq_order[item.queue]++;
        item.cell_ptr = rsp.cell_ptr;
        item.seg_start = rsp.seg_start;
        item.seg_end = rsp.seg_end;
        work.push_back(item);
      end
    end
  end

  // Response latency
  logic [BM_DEQ_LATENCY:0] deq_history;
  always @(posedge clk) begin
    deq_history <= {deq_history[BM_DEQ_LATENCY-1:0], rst_n && deq_valid};
    if (rst_n && rsp_valid != deq_history[BM_DEQ_LATENCY-1]) begin
      $display("ERROR dequeue response not %0d cycles after its request", BM_DEQ_LATENCY);
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Plane reads
  // ---------------------------------------------------------------------------
  // Reads in flight per plane, oldest first
  work_t plane_work[NUM_PLANES][$];
  longint plane_start[NUM_PLANES][$];
  longint plane_last_start[NUM_PLANES];
  int plane_beats[NUM_PLANES];
  logic [CELL_BYTES*8-1:0] plane_cell[NUM_PLANES];
  logic [CELL_BYTES*8-1:0] done_cell[NUM_QUEUES][int];
  work_t done_work[NUM_QUEUES][int];
  logic [CELL_PTR_WIDTH-1:0] free_fifo[$];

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
      if (!rst_n) begin
        plane_beats[plane] = 0;
      end else if (beat_valid[plane]) begin
        int expect_beat;
        expect_beat = (plane_start[plane].size() == 0) ? -1 :
            int'(data_slots - plane_start[plane][0]) - int'(BM_READ_LATENCY);
        if (!frame.data_slot || expect_beat != plane_beats[plane]) begin
          $display("ERROR plane %0d beat %0d arrived at beat time %0d", plane, plane_beats[plane],
                   expect_beat);
          errors++;
        end
        if (beat[plane].sop != (plane_beats[plane] == 0) ||
            beat[plane].eop != (plane_beats[plane] == BEATS_PER_CELL - 1)) begin
          $display("ERROR plane %0d sop/eop wrong on beat %0d", plane, plane_beats[plane]);
          errors++;
        end
        plane_cell[plane][BEAT_WIDTH*plane_beats[plane]+:BEAT_WIDTH] = beat[plane].data;
        plane_beats[plane]++;
        if (plane_beats[plane] == BEATS_PER_CELL && plane_work[plane].size() != 0) begin
          work_t item;
          item = plane_work[plane].pop_front();
          void'(plane_start[plane].pop_front());
          plane_beats[plane] = 0;
          done_cell[item.queue][item.order] = plane_cell[plane];
          done_work[item.queue][item.order] = item;
          free_fifo.push_back(item.cell_ptr);
          cells_read++;
          // Check cells of a queue in their dequeue order
          while (done_cell[item.queue].exists(
              rsp_order[item.queue]
          )) begin
            int order;
            work_t done;
            order = rsp_order[item.queue];
            done  = done_work[item.queue][order];
            model.check_cell(item.queue, done_cell[item.queue][order], done.seg_start, done.seg_end,
                             cycle);
            done_cell[item.queue].delete(order);
            done_work[item.queue].delete(order);
            rsp_order[item.queue]++;
          end
        end
      end
    end
  end

  // Frees, one per cycle
  always @(negedge clk) begin
    free_valid = 1'b0;
    free = '0;
    if (rst_n && free_fifo.size() != 0) begin
      free_valid = 1'b1;
      free.cell_ptr = free_fifo.pop_front();
    end
  end

  // Drops
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) drops_seen += int'(stat_drop[port]);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic clear_state();
    for (int port = 0; port < PORTS; port++) begin
      sent[port] = 0;
      sent_good[port] = 0;
      send_count[port] = 0;
      fixed_dest[port] = -1;
      fixed_class[port] = -1;
      accepted_beats[port] = 0;
      stalled_cycles[port] = 0;
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      avail[queue] = 0;
      deq_order[queue] = 0;
      rsp_order[queue] = 0;
      done_cell[queue].delete();
      done_work[queue].delete();
    end
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      plane_work[plane].delete();
      plane_start[plane].delete();
      plane_last_start[plane] = -100;
      plane_beats[plane] = 0;
    end
    work.delete();
    pending_queue.delete();
    free_fifo.delete();
    sent_bad = 0;
    drops_seen = 0;
    last_deq_queue = -1;
    blocked_queue = -1;
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!(bm_init_done && packer_init_done)) begin
      if (host_tready != '0) begin
        $display("ERROR tready high during initialization");
        errors++;
      end
      @(posedge clk);
      waited++;
    end
    $display("[%0d] initialized after %0d cycles", cycle, waited);
  endtask

  // Pool cells and the spares ports keep from dropped packets
  function automatic int free_cells();
    int total;
    total = int'(stat_free_count);
    for (int port = 0; port < PORTS; port++) total += int'(stat_spare_count[port]);
    return total;
  endfunction

  function automatic bit all_sent();
    for (int port = 0; port < PORTS; port++) begin
      if (sent[port] < send_count[port] || current[port] != null) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Stop traffic, close idle cells quickly, read everything out
  task automatic drain(longint limit);
    longint start;
    start = cycle;
    sched_on = 1'b1;
    while (!all_sent()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $display("ERROR traffic did not finish in %0d cycles", limit);
        errors++;
        return;
      end
    end
    // Idle closes may now come sooner than the test's own limit
    @(negedge clk);
    cfg.idle_close_cycles = 16'd40;
    if (model.idle_floor > 40) model.idle_floor = 40;
    blocked_queue = -1;
    sched_on = 1'b1;
    deq_percent = 100;
    read_percent = 100;
    while (!(free_cells() == VOQ_CELLS && work.size() == 0 &&
             free_fifo.size() == 0 && stat_in_read_count == 0 && stat_queued_count == 0)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $display("ERROR drain did not finish: free %0d queued %0d in read %0d", free_cells(),
                 stat_queued_count, stat_in_read_count);
        errors++;
        return;
      end
    end
    repeat (20) @(posedge clk);
    // Every queue and class count has come back to zero
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (u_bm.u_queues.u_count.occupancy_q[queue] != '0) begin
        $display("ERROR queue %0d still counts %0d cells after the drain", queue,
                 u_bm.u_queues.u_count.occupancy_q[queue]);
        errors++;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (stat_class_count[c] != '0) begin
        $display("ERROR class %0d still counts %0d cells after the drain", c, stat_class_count[c]);
        errors++;
      end
    end
  endtask

  task automatic report(string phase);
    $display(
        "[%0d] %s: cells %0d packets %0d segments %0d (full %0d limit %0d idle %0d group %0d) max ends %0d",
        cycle, phase, model.cells, model.packets, model.segments, model.full_end_closes,
        model.limit_closes, model.idle_closes, model.group_closes, model.max_ends);
    $display("[%0d] %s: CRC checked on %0d cells, %0d closed idle and %0d at the segment limit",
             cycle, phase, model.crc_cells, model.crc_idle_cells, model.crc_limit_cells);
    if (model.crc_cells != model.cells) begin
      $display("ERROR %s: CRC checked on %0d of %0d cells", phase, model.crc_cells, model.cells);
      errors++;
    end
    $display("[%0d] %s: sent good %0d %0d %0d %0d, bad %0d, drops counted %0d", cycle, phase,
             sent_good[0], sent_good[1], sent_good[2], sent_good[3], sent_bad, drops_seen);
  endtask

  task automatic check_phase(string phase);
    int good;
    model.final_check();
    // Each phase has a model of its own, so its errors are taken here
    errors += model.errors;
    model.errors = 0;
    if (fi_ingress_tb_pkg::slice_hits == 0) begin
      $display("ERROR %s: the slice monitor saw no packet end", phase);
      errors++;
    end
    good = sent_good[0] + sent_good[1] + sent_good[2] + sent_good[3];
    if (model.packets != good) begin
      $display("ERROR %s: %0d packets delivered of %0d", phase, model.packets, good);
      errors++;
    end
    if (drops_seen != sent_bad) begin
      $display("ERROR %s: %0d drops counted, %0d bad packets sent", phase, drops_seen, sent_bad);
      errors++;
    end
    if (good == 0) begin
      $display("ERROR %s: no traffic", phase);
      errors++;
    end
    report(phase);
  endtask

  task automatic setup(int count, int mode, int gaps, int bad, int mcast, int seg_limit,
                       int idle_cycles);
    // Settings change between clock edges
    @(negedge clk);
    clear_state();
    for (int port = 0; port < PORTS; port++) send_count[port] = count;
    size_mode = mode;
    gap_percent = gaps;
    bad_percent = bad;
    mcast_percent = mcast;
    groups = 3;
    cfg.seg_len_limit = 7'(seg_limit);
    cfg.idle_close_cycles = 16'(idle_cycles);
    model = new(NUM_FI, int'(cfg.node_id), seg_limit, idle_cycles);
    deq_percent = 70;
    same_percent = 50;
    read_percent = 90;
    sched_on = 1'b1;
  endtask

  // Rate over a window of full-rate traffic
  task automatic measure_rate(int window);
    longint beats_before[PORTS];
    longint start;
    for (int port = 0; port < PORTS; port++) beats_before[port] = accepted_beats[port];
    start = cycle;
    repeat (window) @(posedge clk);
    for (int port = 0; port < PORTS; port++) begin
      real rate;
      rate = real'(accepted_beats[port] - beats_before[port]) / real'(cycle - start);
      $display(
          "[%0d] port %0d: %0d beats in %0d cycles, %0.3f beats per cycle (%0.1f bits per cycle)",
          cycle, port, accepted_beats[port] - beats_before[port], cycle - start, rate,
          rate * 512.0);
      if (rate < 0.98) begin
        $display("ERROR port %0d sustained %0.3f beats per cycle, below 0.98", port, rate);
        errors++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_directed();
    setup(6, 2, 0, 0, 0, 16, 2000);
    // Port p sends to destination p, class p: one open cell each
    for (int port = 0; port < PORTS; port++) begin
      fixed_dest[port]  = port % NUM_FI;
      fixed_class[port] = port;
    end
    traffic_on = 1'b1;
    drain(200000);
    check_phase("directed");
    if (model.idle_closes == 0) begin
      $display("ERROR directed: no idle close seen");
      errors++;
    end
  endtask

  task automatic test_random(int count, int mode, int gaps, int bad, int mcast, int seg_limit,
                             int idle_cycles, string phase);
    setup(count, mode, gaps, bad, mcast, seg_limit, idle_cycles);
    traffic_on = 1'b1;
    drain(400000);
    check_phase(phase);
  endtask

  task automatic test_small();
    setup(600, 0, 0, 0, 0, 16, 4000);
    traffic_on = 1'b1;
    drain(400000);
    check_phase("small packets");
    if (model.max_ends < 3) begin
      $display("ERROR small packets: no cell held three or more packets");
      errors++;
    end
  endtask

  task automatic test_fullrate();
    setup(100000, 3, 0, 0, 10, 16, 2000);
    traffic_on   = 1'b1;
    deq_percent  = 100;
    read_percent = 100;
    repeat (300) @(posedge clk);
    measure_rate(3000);
    for (int port = 0; port < PORTS; port++) send_count[port] = sent[port] + 1;
    drain(400000);
    check_phase("full rate");
  endtask

  // A queue held at its limit stalls only its own port
  task automatic test_threshold();
    longint other_before;
    setup(100000, 4, 0, 0, 0, 4, 200);
    cfg.voq_alpha_shift = 3'd4;
    fixed_dest[0] = 1;
    fixed_class[0] = 2;
    blocked_queue = 1 * NUM_CLASSES + 2;
    for (int port = 1; port < PORTS; port++) begin
      fixed_dest[port]  = 2;
      fixed_class[port] = 5;
    end
    traffic_on = 1'b1;
    repeat (3000) @(posedge clk);
    other_before = accepted_beats[1];
    repeat (2000) @(posedge clk);
    $display("[%0d] threshold: port 0 stalled %0d cycles, queue %0d holds %0d, over %0b", cycle,
             stalled_cycles[0], blocked_queue, u_bm.u_queues.u_count.occupancy_q[blocked_queue],
             queue_over[blocked_queue]);
    if (!queue_over[blocked_queue] || host_tready[0]) begin
      $display("ERROR threshold: blocked queue not over its limit, or port 0 still ready");
      errors++;
    end
    if (accepted_beats[1] - other_before < 1500) begin
      $display("ERROR threshold: port 1 took %0d beats in 2000 cycles while port 0 was held",
               accepted_beats[1] - other_before);
      errors++;
    end
    @(negedge clk);
    blocked_queue = -1;
    for (int port = 0; port < PORTS; port++) send_count[port] = sent[port] + 1;
    drain(400000);
    check_phase("threshold");
  endtask

  // No dequeues: the free list runs dry and every port stalls, then recovers
  task automatic test_freelist();
    setup(100000, 2, 0, 0, 0, 8, 100);
    cfg.voq_alpha_shift = 3'd0;
    sched_on = 1'b0;
    traffic_on = 1'b1;
    repeat (4000) @(posedge clk);
    $display("[%0d] free list: %0d free cells, tready %04b", cycle, stat_free_count, host_tready);
    if (host_tready != '0 || stat_free_count > CELL_COUNT_WIDTH'(4 * (MAX_PACKET_CELLS + 4))) begin
      $display("ERROR free list: ports still ready with %0d free cells", stat_free_count);
      errors++;
    end
    for (int port = 0; port < PORTS; port++) send_count[port] = sent[port] + 1;
    drain(400000);
    check_phase("free list");
  endtask

  // One port alone, with thresholds that allow it, fills more than a quarter
  // of the buffer
  task automatic test_shared();
    int held;
    setup(100000, 2, 0, 0, 0, 8, 100);
    for (int port = 1; port < PORTS; port++) send_count[port] = 0;
    cfg.voq_alpha_shift = 3'd0;
    for (int c = 0; c < NUM_CLASSES; c++) cfg.class_threshold[c] = '1;
    sched_on   = 1'b0;
    traffic_on = 1'b1;
    repeat (4000) @(posedge clk);
    held = int'(stat_queued_count) + int'(stat_held_count[0]);
    $display("[%0d] shared: port 0 alone holds %0d of %0d cells, tready %04b", cycle, held,
             VOQ_CELLS, host_tready);
    if (held <= VOQ_CELLS / PORTS) begin
      $display("ERROR shared: port 0 alone holds %0d cells, no more than a quarter", held);
      errors++;
    end
    send_count[0] = sent[0] + 1;
    drain(400000);
    check_phase("shared");
  endtask

  task automatic test_reset();
    setup(100000, 3, 10, 5, 10, 16, 300);
    traffic_on = 1'b1;
    repeat (3000) @(posedge clk);
    $display("[%0d] reset in mid-traffic", cycle);
    traffic_on = 1'b0;
    sched_on   = 1'b0;
    do_reset(3);
    clear_state();
    wait_init();
    test_random(300, 3, 10, 5, 10, 16, 300, "after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint watchdog;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("ats_fi_ingress_tb: test %s seed %0d NUM_FI %0d VOQ_CELLS %0d planes %0d", test_name,
             seed, NUM_FI, VOQ_CELLS, NUM_PLANES);
    errors = 0;
    conflicts = 0;
    deepest = 0;
    cycle = 0;
    data_slots = 0;
    next_packet_id = 0;
    traffic_on = 1'b0;
    sched_on = 1'b0;
    cfg = '0;
    cfg.node_id = 6'd5;
    cfg.seg_len_limit = 7'd16;
    cfg.idle_close_cycles = 16'd1000;
    for (int c = 0; c < NUM_CLASSES; c++) cfg.class_threshold[c] = 16'hffff;
    cfg.voq_alpha_shift = 3'd0;
    stat_queue_index = '0;
    clear_state();
    model = new(NUM_FI, 5, 16, 1000);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_init();

    case (test_name)
      "directed": test_directed();
      "random": begin
        test_random(150, 3, 20, 0, 15, 16, 500, "random mix");
        test_random(150, 2, 5, 8, 20, 3, 150, "random drops");
      end
      "small": test_small();
      "jumbo": test_random(12, 1, 0, 0, 10, 16, 500, "jumbo");
      "fullrate": test_fullrate();
      "threshold": test_threshold();
      "freelist": test_freelist();
      "shared": test_shared();
      "drops": test_random(300, 3, 10, 30, 10, 4, 300, "drops");
      "idle": test_random(400, 4, 60, 0, 30, 50, 60, "idle");
      "reset": test_reset();
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    errors += model.errors;
    $display(
        "[%0d] cells read %0d, back-to-back dequeues of one queue %0d, splice and dequeue of one queue in a cycle %0d",
        cycle, cells_read, deq_same_back_to_back, splice_deq_same_cycle);
    $display("[%0d] cycles of chunk writes held by a read of their bank %0d, deepest column queue %0d",
             cycle, conflicts, deepest);
    if (deq_same_back_to_back == 0) begin
      $display("ERROR no back-to-back dequeue of one queue happened");
      errors++;
    end
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Bank conflicts: cycles in which a live queue head found its bank read with
  // a write parked, and the deepest queue
  for (genvar column = 0; column < CELL_COLUMNS; column++) begin : gen_conflicts
    always @(posedge clk) begin
      if (rst_n) begin
        for (int lane = 0; lane < PORTS; lane++) begin
          if (u_bm.u_cellbuf.gen_column[column].u_column.queued[lane] &&
              u_bm.u_cellbuf.gen_column[column].u_column.head_live[lane] &&
              !u_bm.u_cellbuf.gen_column[column].u_column.head_free[lane]) begin
            conflicts++;
          end
          if (int'(u_bm.u_cellbuf.gen_column[column].u_column.queue_count_q[lane]) > deepest) begin
            deepest = int'(u_bm.u_cellbuf.gen_column[column].u_column.queue_count_q[lane]);
          end
        end
      end
    end
  end

  // Cycle watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 3000000;
    wait (cycle > limit);
    $fatal(1, "TEST FAILED: watchdog at %0d cycles", limit);
  end

endmodule
