// Packer testbench with a model of the buffer manager

module ats_fi_packer_tb;

  import ats_pkg::*;
  import fi_ingress_tb_pkg::*;

  localparam int NUM_FI = 4;
  localparam int VOQ_CELLS = 1024;
  localparam int NUM_QUEUES = NUM_FI * NUM_CLASSES + NUM_CLASSES;
  localparam int LANE_CELLS = VOQ_CELLS / PORTS;
  localparam int SUBLISTS = BM_SUBLISTS;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic   clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic   rst_n;
  /* verilator lint_on SYNCASYNCNET */
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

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

  logic bm_init_done;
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
  logic packer_init_done;
  logic [PORTS-1:0] stat_drop;
  logic [PORTS-1:0][CELL_COUNT_WIDTH-1:0] stat_spare_count;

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

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  string test_name;
  int seed;
  int errors;
  fi_pack_model model;

  int send_count[PORTS];
  int size_mode;
  int gap_percent;
  int bad_percent;
  int mcast_percent;
  int groups;
  int fixed_dest[PORTS];
  int fixed_class[PORTS];
  bit traffic_on;

  // Buffer manager model
  int ready_percent;
  int splice_percent;
  int read_delay;
  bit pool_hold;

  int sent[PORTS];
  int sent_good[PORTS];
  int sent_bad;
  int drops_seen;
  longint accepted_beats[PORTS];
  longint stalled_cycles[PORTS];
  int next_packet_id;
  int write_refusals;
  int splice_refusals;

  // ---------------------------------------------------------------------------
  // Host drivers
  // ---------------------------------------------------------------------------
  fi_packet current[PORTS];
  fi_packet latest[PORTS];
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
    latest[port] = packet;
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
          else begin
            model.add_dropped(packet);
            reason_expected[port].push_back(packet.kind == PKT_SHORT ? DROP_SHORT :
                                            packet.kind == PKT_LONG ? DROP_LONG : DROP_MALFORMED);
          end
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
  // Buffer manager model: pools, cell memory, links and splices
  // ---------------------------------------------------------------------------
  logic [CELL_PTR_WIDTH-1:0] pool[PORTS][$];
  logic [CHUNK_WIDTH-1:0] memory[VOQ_CELLS][CELL_COLUMNS];
  bit written[VOQ_CELLS][CELL_COLUMNS];
  logic [CELL_PTR_WIDTH-1:0] next_cell[VOQ_CELLS];
  bit held[VOQ_CELLS];

  typedef struct {
    longint due;
    int queue;
    logic [CELL_PTR_WIDTH-1:0] cells[$];
  } segment_t;

  segment_t segments[$];
  int init_count;

  function automatic int queue_of(voq_id_t voq);
    return voq.mcast ? NUM_FI * NUM_CLASSES + int'(voq.traffic_class) :
        int'(voq.dst_fi) * NUM_CLASSES + int'(voq.traffic_class);
  endfunction

  // Offers on the falling edge
  always @(negedge clk) begin
    int total;
    total = 0;
    for (int port = 0; port < PORTS; port++) begin
      pool_valid[port] = rst_n && bm_init_done && !pool_hold && pool[port].size() != 0;
      pool_cell[port]  = (pool[port].size() != 0) ? pool[port][0] : '0;
      total += pool[port].size();
      for (int column = 0; column < CELL_COLUMNS; column++) begin
        write_ready[port][column] = ($urandom_range(99) < ready_percent);
      end
      for (int lane = 0; lane < PORTS; lane++) link_ready[port][lane] = ($urandom_range(99) < ready_percent);
    end
    free_count = CELL_COUNT_WIDTH'(pool_hold ? 0 : total);
  end

  // Cells taken and given back per queue, and the drop reasons in order per port
  int taken_cells[NUM_QUEUES];
  int released_cells[NUM_QUEUES];
  int spliced_cells[NUM_QUEUES];
  longint splice_at[NUM_QUEUES];
  int dropped_cells_seen;
  packet_drop_reason_e reason_expected[PORTS][$];
  int reasons_checked;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        if (count_event[port].take_valid) taken_cells[int'(count_event[port].take_queue)]++;
        if (count_event[port].release_valid) released_cells[int'(count_event[port].release_queue)]++;
        if (link_valid[port] && !link_ready[port][link[port].cell_ptr[1:0]]) begin
          $display("ERROR port %0d linked into a lane slot that was full", port);
          errors++;
        end
        if (stat_drop[port]) begin
          if (reason_expected[port].size() == 0) begin
            $display("ERROR port %0d dropped a packet that had no fault", port);
            errors++;
          end else begin
            packet_drop_reason_e want;
            want = reason_expected[port].pop_front();
            reasons_checked++;
            if (stat_drop_reason[port] != want) begin
              $display("ERROR port %0d drop reason %s, expected %s", port,
                       stat_drop_reason[port].name(), want.name());
              errors++;
            end
          end
        end
      end
      if (stat_voq_drop.valid) dropped_cells_seen += int'(stat_voq_drop.cells);
    end
  end

  // One splice per cycle, granted at random
  always_comb begin
    splice_ready = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (splice_valid[port] && splice_ready == '0 && splice_gate[port]) splice_ready[port] = 1'b1;
    end
  end

  logic [PORTS-1:0] splice_gate;
  always @(negedge clk) begin
    for (int port = 0; port < PORTS; port++)
    splice_gate[port] = ($urandom_range(99) < splice_percent);
  end

  // Take what the packer hands over on the rising edge
  always @(posedge clk) begin
    if (!rst_n) begin
      init_count <= 0;
    end else if (!bm_init_done) begin
      init_count <= init_count + 1;
    end
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        if (pool_pop[port]) begin
          if (!pool_valid[port]) begin
            $display("ERROR port %0d popped an empty pool", port);
            errors++;
          end else begin
            int given;
            given = int'(pool[port].pop_front());
            if (held[given]) begin
              $display("ERROR cell %0d handed out twice", given);
              errors++;
            end
            held[given] = 1'b1;
            for (int column = 0; column < CELL_COLUMNS; column++) written[given][column] = 1'b0;
          end
        end
        for (int column = 0; column < CELL_COLUMNS; column++) begin
          if (write[port].valid[column]) begin
            int target;
            target = int'(write[port].cell_ptr[column]);
            if (!write_ready[port][column]) begin
              $display("ERROR port %0d wrote column %0d while not ready", port, column);
              errors++;
            end
            if (!held[target] || int'(target) % PORTS != port) begin
              $display("ERROR port %0d wrote cell %0d that it does not hold", port, target);
              errors++;
            end
            memory[target][column]  = write[port].data[column];
            written[target][column] = 1'b1;
          end
          if (!write[port].valid[column] && !write_ready[port][column]) write_refusals++;
        end
        if (link_valid[port]) next_cell[int'(link[port].cell_ptr)] = link[port].next_ptr;
        if (splice_valid[port] && !splice_ready[port]) splice_refusals++;
        if (splice_valid[port] && splice_ready[port]) begin
          segment_t item;
          logic [CELL_PTR_WIDTH-1:0] walk;
          item.cells.delete();
          item.due = cycle + longint'(read_delay);
          item.queue = queue_of(splice[port].voq);
          // Cell k is head k for the first ones, else the link of cell k - SUBLISTS
          for (int k = 0; k < int'(splice[port].cells); k++) begin
            if (k < SUBLISTS) walk = splice[port].head[k];
            else walk = next_cell[int'(item.cells[k-SUBLISTS])];
            item.cells.push_back(walk);
          end
          for (int k = 0; k < SUBLISTS && k < int'(splice[port].cells); k++) begin
            int from_end;
            logic [CELL_PTR_WIDTH-1:0] tail_cell;
            from_end  = int'(splice[port].cells) - 1 - k;
            tail_cell = splice[port].tail[k];
            if (item.cells[from_end] != tail_cell) begin
              $display("ERROR port %0d segment of %0d cells has %0d at %0d from its end, not %0d",
                       port, splice[port].cells, item.cells[from_end], k, tail_cell);
              errors++;
            end
          end
          spliced_cells[item.queue] += int'(splice[port].cells);
          splice_at[item.queue] = cycle;
          model.seg_notice(item.queue, cycle, int'(splice[port].cells),
                           splice[port].voq.mcast ? int'(splice[port].group) : 0);
          segments.push_back(item);
        end
      end
    end
  end

  // Read spliced segments back after a delay, check them, free their cells
  always @(posedge clk) begin
    if (rst_n && segments.size() != 0 && segments[0].due <= cycle) begin
      segment_t item;
      item = segments.pop_front();
      foreach (item.cells[k]) begin
        logic [CELL_BYTES*8-1:0] bits;
        cell_header_t head;
        int index;
        index = int'(item.cells[k]);
        for (int column = 0; column < CELL_COLUMNS; column++) begin
          if (column == 1 && !written[index][column]) begin
            $display("ERROR cell %0d has no chunk 0", index);
            errors++;
          end
          bits[CHUNK_WIDTH*column+:CHUNK_WIDTH] = memory[index][column];
        end
        // Clear the chunks past the header's count, as the buffer manager does
        head = bits[CHUNK_WIDTH-1:0];
        for (int column = 1; column < CELL_COLUMNS; column++) begin
          if (column > int'(head.num_chunks)) bits[CHUNK_WIDTH*column+:CHUNK_WIDTH] = '0;
        end
        if (!written[index][0]) begin
          $display("ERROR cell %0d has no header", item.cells[k]);
          errors++;
        end
        model.check_cell(item.queue, bits, k == 0, k == item.cells.size() - 1, cycle);
        held[index] = 1'b0;
        pool[int'(item.cells[k])%PORTS].push_back(item.cells[k]);
      end
    end
  end

  assign bm_init_done = (init_count >= 50);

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
      pool[port].delete();
      for (int k = 0; k < LANE_CELLS; k++) pool[port].push_back(CELL_PTR_WIDTH'(k * PORTS + port));
    end
    for (int index = 0; index < VOQ_CELLS; index++) held[index] = 1'b0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      taken_cells[queue] = 0;
      released_cells[queue] = 0;
      spliced_cells[queue] = 0;
      splice_at[queue] = 0;
    end
    for (int port = 0; port < PORTS; port++) reason_expected[port].delete();
    dropped_cells_seen = 0;
    reasons_checked = 0;
    segments.delete();
    queue_over = '0;
    class_over = '0;
    sent_bad   = 0;
    drops_seen = 0;
    pool_hold  = 1'b0;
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

  function automatic int free_cells();
    int total;
    total = 0;
    for (int port = 0; port < PORTS; port++)
    total += pool[port].size() + int'(stat_spare_count[port]);
    return total;
  endfunction

  function automatic bit all_sent();
    for (int port = 0; port < PORTS; port++) begin
      if (sent[port] < send_count[port] || current[port] != null) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(longint limit);
    longint start;
    start = cycle;
    while (!all_sent()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $display("ERROR traffic did not finish in %0d cycles", limit);
        errors++;
        return;
      end
    end
    @(negedge clk);
    cfg.idle_close_cycles = 16'd40;
    if (model.idle_floor > 40) model.idle_floor = 40;
    queue_over = '0;
    class_over = '0;
    pool_hold  = 1'b0;
    while (!(free_cells() == VOQ_CELLS && segments.size() == 0)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $display("ERROR drain did not finish: %0d cells free", free_cells());
        errors++;
        return;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic check_phase(string phase);
    int good;
    int released_total;
    model.final_check();
    released_total = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      released_total += released_cells[queue];
      if (taken_cells[queue] - released_cells[queue] != spliced_cells[queue]) begin
        $display("ERROR %s: queue %0d took %0d cells and gave back %0d, %0d spliced", phase, queue,
                 taken_cells[queue], released_cells[queue], spliced_cells[queue]);
        errors++;
      end
    end
    if (dropped_cells_seen != released_total) begin
      $display("ERROR %s: %0d cells of dropped packets counted, %0d given back", phase,
               dropped_cells_seen, released_total);
      errors++;
    end
    $display("[%0d] %s: queue counts checked, %0d cells given back by dropped packets, %0d drop reasons checked",
             cycle, phase, released_total, reasons_checked);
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
    $display(
        "[%0d] %s: sent good %0d, bad %0d, drops %0d, column refusals %0d, splice refusals %0d",
        cycle, phase, good, sent_bad, drops_seen, write_refusals, splice_refusals);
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
    ready_percent = 100;
    splice_percent = 100;
    read_delay = 20;
  endtask

  task automatic run_phase(int count, int mode, int gaps, int bad, int mcast, int seg_limit,
                           int idle_cycles, int ready, int splices, string phase);
    setup(count, mode, gaps, bad, mcast, seg_limit, idle_cycles);
    ready_percent = ready;
    splice_percent = splices;
    traffic_on = 1'b1;
    drain(400000);
    check_phase(phase);
  endtask

  // A queue at its limit and a class at its limit hold only their own packets
  task automatic test_admission();
    longint beats_before[PORTS];
    setup(100000, 4, 0, 0, 0, 8, 300);
    fixed_dest[0] = 1;
    fixed_class[0] = 2;
    fixed_dest[1] = 2;
    fixed_class[1] = 3;
    fixed_dest[2] = 3;
    fixed_class[2] = 4;
    fixed_dest[3] = 0;
    fixed_class[3] = 4;
    queue_over[1*NUM_CLASSES+2] = 1'b1;
    class_over[3] = 1'b1;
    traffic_on = 1'b1;
    repeat (200) @(posedge clk);
    for (int port = 0; port < PORTS; port++) beats_before[port] = accepted_beats[port];
    repeat (500) @(posedge clk);
    for (int port = 0; port < PORTS; port++) begin
      $display("[%0d] admission: port %0d took %0d beats", cycle, port,
               accepted_beats[port] - beats_before[port]);
    end
    if (accepted_beats[0] != beats_before[0] || accepted_beats[1] != beats_before[1]) begin
      $display("ERROR admission: a port whose queue or class is over its limit took beats");
      errors++;
    end
    if (accepted_beats[2] - beats_before[2] < 480 || accepted_beats[3] - beats_before[3] < 480) begin
      $display("ERROR admission: ports with room were held");
      errors++;
    end
    // An empty pool holds every port
    @(negedge clk);
    pool_hold  = 1'b1;
    queue_over = '0;
    class_over = '0;
    repeat (200) @(posedge clk);
    for (int port = 0; port < PORTS; port++) beats_before[port] = accepted_beats[port];
    repeat (200) @(posedge clk);
    for (int port = 0; port < PORTS; port++) begin
      if (accepted_beats[port] - beats_before[port] > 0) begin
        $display("ERROR admission: port %0d took %0d beats with no free cells", port,
                 accepted_beats[port] - beats_before[port]);
        errors++;
      end
    end
    @(negedge clk);
    pool_hold = 1'b0;
    for (int port = 0; port < PORTS; port++) send_count[port] = sent[port] + 1;
    drain(400000);
    check_phase("admission");
  endtask

  // An idle close waiting behind a steady stream of one-transfer packets on
  // its port, which never leaves a free slot or a middle transfer for it
  task automatic test_close_stream();
    localparam int IDLE_CYCLES = 100;
    localparam int STREAM_PACKETS = 600;
    fi_packet lead;
    int lead_queue;
    int bound;
    longint beats_before;
    longint start;
    longint delay;
    setup(0, 0, 0, 0, 0, 50, IDLE_CYCLES);
    fixed_dest[0] = 1;
    fixed_class[0] = 0;
    lead_queue = 1 * NUM_CLASSES;
    send_count[0] = 1;
    traffic_on = 1'b1;
    while (!all_sent()) @(posedge clk);
    lead = latest[0];

    // Start the stream on another queue of the same port
    @(negedge clk);
    fixed_dest[0] = 2;
    send_count[0] = 1 + STREAM_PACKETS;
    beats_before = accepted_beats[0];
    start = cycle;
    while (splice_at[lead_queue] == 0 && sent[0] < send_count[0] && cycle - start < 100000)
      @(posedge clk);

    // The queue of the stream is joined every cycle, so no other idle close
    // of the port counts toward the bound
    bound = IDLE_CYCLES + NUM_QUEUES + 11;
    if (splice_at[lead_queue] == 0 || lead.last_time == 0) begin
      $display("ERROR close stream: no close of queue %0d while the stream ran", lead_queue);
      errors++;
    end else begin
      delay = splice_at[lead_queue] - lead.last_time;
      $display("[%0d] close stream: queue %0d closed %0d cycles after its packet end (bound %0d), %0d beats streamed",
               cycle, lead_queue, delay, bound, accepted_beats[0] - beats_before);
      if (delay > longint'(bound)) begin
        $display("ERROR close stream: idle close %0d cycles after the packet end, bound %0d", delay,
                 bound);
        errors++;
      end
      if (sent[0] >= send_count[0]) begin
        $display("ERROR close stream: the stream ended before the close");
        errors++;
      end
    end
    drain(400000);
    check_phase("close behind a stream");
  endtask

  task automatic test_reset();
    setup(100000, 3, 10, 5, 10, 16, 300);
    traffic_on = 1'b1;
    repeat (2500) @(posedge clk);
    $display("[%0d] reset in mid-traffic", cycle);
    traffic_on = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    clear_state();
    @(negedge clk);
    rst_n = 1'b1;
    wait_init();
    run_phase(200, 3, 10, 5, 10, 16, 300, 80, 70, "after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("ats_fi_packer_tb: test %s seed %0d", test_name, seed);
    errors = 0;
    cycle = 0;
    next_packet_id = 0;
    write_refusals = 0;
    splice_refusals = 0;
    traffic_on = 1'b0;
    cfg = '0;
    cfg.node_id = 6'd9;
    cfg.seg_len_limit = 7'd16;
    cfg.idle_close_cycles = 16'd1000;
    clear_state();
    model = new(NUM_FI, 9, 16, 1000);
    ready_percent = 100;
    splice_percent = 100;
    read_delay = 20;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_init();

    case (test_name)
      "random": begin
        run_phase(200, 3, 20, 0, 15, 16, 500, 100, 100, "random mix");
        run_phase(200, 3, 0, 0, 15, 16, 500, 70, 50, "random with backpressure");
      end
      "small": run_phase(500, 0, 0, 0, 0, 16, 5000, 90, 90, "small packets");
      "jumbo": run_phase(10, 1, 0, 0, 20, 16, 500, 85, 80, "jumbo");
      "drops": run_phase(300, 3, 10, 30, 10, 4, 300, 80, 70, "drops");
      "limits": begin
        run_phase(200, 2, 5, 0, 30, 1, 200, 90, 90, "segment limit 1");
        run_phase(60, 1, 0, 0, 0, 127, 200, 90, 90, "segment limit above its range");
      end
      "idle": run_phase(400, 4, 60, 0, 30, 50, 30, 90, 90, "idle");
      "idle_sparse": begin
        // Rare packets, so each idle close goes out at the sweep's visit
        run_phase(40, 4, 97, 0, 20, 50, 200, 100, 100, "sparse idle");
        $display("[%0d] sparse idle: shortest idle close %0d cycles after its packet end", cycle,
                 model.min_idle_gap);
        if (model.idle_closes == 0 || model.min_idle_gap > 200 + 2 * NUM_QUEUES) begin
          $display("ERROR sparse idle: no idle close came near the limit");
          errors++;
        end
      end
      "admission": test_admission();
      "reset": test_reset();
      "close_stream": test_close_stream();
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    errors += model.errors;
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 2000000;
    wait (cycle > limit);
    $fatal(1, "TEST FAILED: watchdog at %0d cycles", limit);
  end

endmodule
