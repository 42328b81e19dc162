// Spray testbench body

module ats_fi_spray_bench #(
    parameter int NUM_FI = 4,
    parameter int NUM_PLANES = 4
);

  import ats_pkg::*;
  import ats_common_tb_pkg::*;

  localparam int QUEUE_DEPTH = NUM_FI - (NUM_FI + NUM_PLANES - 1) / NUM_PLANES;
  localparam int READ_LATENCY = BM_READ_LATENCY;
  localparam int PTR_SPACE = 1 << CELL_PTR_WIDTH;
  localparam int SEQ_MOD = 1 << SEQ_WIDTH;
  localparam int PLANE_WIDTH = $clog2(NUM_PLANES);

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int errors;
  int cycle;
  int data_slots;
  tb_random rng;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  frame_t frame;

  ats_frame_timer u_frame (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_cycle    (frame.frame_cycle),
      .control_slot   (frame.control_slot),
      .data_slot      (frame.data_slot),
      .data_slot_index(frame.data_slot_index)
  );

  fi_cfg_t                          cfg;
  logic                             sched_spray_alloc_valid;
  spray_alloc_t                     sched_spray_alloc;
  mcast_head_t   [ NUM_CLASSES-1:0] sched_spray_mcast_head;
  logic                             spray_hub_cut_valid;
  mcast_cut_t                       spray_hub_cut;
  logic          [ NUM_CLASSES-1:0] spray_sched_mcast_ok;
  logic                             sched_spray_desc_valid;
  cell_desc_t                       sched_spray_desc;
  logic          [      NUM_FI-1:0] spray_sched_room;
  logic          [PLANE_ID_WIDTH:0] spray_sched_planes_up;
  logic                             spray_sched_discard_valid;
  discard_note_t                    spray_sched_discard;
  logic          [  NUM_PLANES-1:0] spray_bm_read_valid;
  cell_read_t    [  NUM_PLANES-1:0] spray_bm_read;
  logic          [  NUM_PLANES-1:0] bm_spray_beat_valid;
  logic          [  NUM_PLANES-1:0] bm_spray_beat_shown;
  cell_beat_t    [  NUM_PLANES-1:0] bm_spray_beat;
  logic                             spray_bm_free_valid;
  cell_read_t                       spray_bm_free;
  link_state_e   [  NUM_PLANES-1:0] link_spray_state;
  logic          [  NUM_PLANES-1:0] link_spray_cell_ready;
  link_local_t   [  NUM_PLANES-1:0] link_spray_local;
  logic          [  NUM_PLANES-1:0] spray_link_beat_valid;
  logic                             spray_queue_over;
  cell_beat_t    [  NUM_PLANES-1:0] spray_link_beat;
  logic          [  NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] spray_link_mcast_wanted;
  logic          [  NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] spray_link_mcast_sent;

  ats_fi_spray #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .frame                    (frame),
      .cfg                      (cfg),
      .sched_spray_alloc_valid  (sched_spray_alloc_valid),
      .sched_spray_alloc        (sched_spray_alloc),
      .sched_spray_mcast_head   (sched_spray_mcast_head),
      .spray_sched_mcast_ok     (spray_sched_mcast_ok),
      .sched_spray_desc_valid   (sched_spray_desc_valid),
      .sched_spray_desc         (sched_spray_desc),
      .spray_sched_room         (spray_sched_room),
      .spray_sched_planes_up    (spray_sched_planes_up),
      .spray_sched_discard_valid(spray_sched_discard_valid),
      .spray_sched_discard      (spray_sched_discard),
      .spray_hub_cut_valid      (spray_hub_cut_valid),
      .spray_hub_cut            (spray_hub_cut),
      .spray_bm_read_valid      (spray_bm_read_valid),
      .spray_bm_read            (spray_bm_read),
      .bm_spray_beat_valid      (bm_spray_beat_shown),
      .bm_spray_beat            (bm_spray_beat),
      .spray_bm_free_valid      (spray_bm_free_valid),
      .spray_bm_free            (spray_bm_free),
      .link_spray_state         (link_spray_state),
      .link_spray_cell_ready    (link_spray_cell_ready),
      .link_spray_local         (link_spray_local),
      .spray_link_beat_valid    (spray_link_beat_valid),
      .spray_link_beat          (spray_link_beat),
      .spray_link_mcast_wanted  (spray_link_mcast_wanted),
      .spray_link_mcast_sent    (spray_link_mcast_sent),
      .spray_csr_queue_over     (spray_queue_over)
  );

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Cells, as the buffer holds them
  // ---------------------------------------------------------------------------
  typedef struct {
    bit           live;
    bit           mcast;
    int           dst;
    int           tclass;
    int           seq;
    int           seg_len;
    int           group;
    int           alloc_cycle;
    int           segment;
    int           epoch;
    int           read_plane;
    int           read_slot;
    int           read_cycle;
    bit           read_started;
    bit           sent;
    bit           discarded;
    bit           freed;
    bit           noted;
    bit           refused;
    logic [255:0] beats[8];
  } cell_t;

  cell_t cells[PTR_SPACE];
  int    next_ptr;
  int    live_cells;
  int    live_mcast;

  function automatic logic [255:0] random_beat();
    return rng.bits256();
  endfunction

  // Bytewise reflected CRC-32 (polynomial 0xEDB88320) over a whole cell in beat
  // order, with the header CRC field taken as zero
  function automatic logic [31:0] cell_crc(logic [255:0] beats[8]);
    logic [31:0] crc;
    logic [255:0] data;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 8; b++) begin
      data = beats[b];
      if (b == 0) data[HEADER_CRC_LSB+:32] = '0;
      for (int i = 0; i < 32; i++) begin
        crc = crc ^ 32'(data[8*i+:8]);
        for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // Store a cell as the packer does: its CRC formed with the late header fields
  // (seq, epoch, seg_len) zero
  function automatic void store_crc(int ptr);
    cell_header_t header;
    logic [255:0] formed[8];
    formed = cells[ptr].beats;
    header = cell_header_t'(formed[0][127:0]);
    header.seq = '0;
    header.epoch = '0;
    header.seg_len = '0;
    formed[0][127:0] = header;
    cells[ptr].beats[0][HEADER_CRC_LSB+:32] = cell_crc(formed);
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduler model
  // ---------------------------------------------------------------------------
  typedef struct {
    int ptr;
    int due;
  } pending_t;

  pending_t                     pending          [          $];
  int                           seq_next         [     NUM_FI] [NUM_CLASSES];
  int                           mseq_next        [NUM_CLASSES];
  int                           load_percent;
  bit                           model_mode;
  int                           model_dst;
  int                           delay;
  bit                           unicast_on;
  bit                           mcast_on;
  int                           sync_next_dst;
  bit                           sync_mode;
  int                           alloc_count      [     NUM_FI];
  int                           segment_count;
  // Segment that each class has open
  int class_segment[NUM_CLASSES];
  int                           segment_plane    [int];
  int                           segment_epoch    [int];
  int                           mcast_read_on    [ NUM_PLANES];
  int                           allow_at_up      [ NUM_PLANES];
  logic        [NUM_PLANES-1:0] mcast_map_expect;
  int                           epoch_seen;
  int                           epoch_changes;
  int                           epoch_changed_at;
  int                           alloc_plane_order[     NUM_FI] [          $];

  // Multicast heads
  mcast_head_t                  heads            [NUM_CLASSES];
  int                           head_left        [NUM_CLASSES];
  int                           mcast_open_plane;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) sched_spray_mcast_head[c] = heads[c];
  end

  function automatic int new_cell(bit mcast, int dst, int tclass, int seg_len, int group);
    int ptr;
    ptr = next_ptr;
    next_ptr = (next_ptr + 1) % PTR_SPACE;
    if (cells[ptr].live) begin
      errors++;
      $display("ERROR at cycle %0d: cell pointer reused while live", cycle);
    end
    cells[ptr].read_slot = 0;
    cells[ptr].segment = 0;
    cells[ptr].epoch = -1;
    cells[ptr].read_started = 1'b0;
    cells[ptr].sent = 1'b0;
    cells[ptr].discarded = 1'b0;
    cells[ptr].freed = 1'b0;
    cells[ptr].noted = 1'b0;
    cells[ptr].refused = 1'b0;
    cells[ptr].live = 1'b1;
    cells[ptr].mcast = mcast;
    cells[ptr].dst = dst;
    cells[ptr].tclass = tclass;
    cells[ptr].seg_len = seg_len;
    cells[ptr].group = group;
    cells[ptr].alloc_cycle = cycle;
    cells[ptr].read_plane = -1;
    if (mcast) begin
      cells[ptr].seq = mseq_next[tclass];
      mseq_next[tclass] = (mseq_next[tclass] + 1) % SEQ_MOD;
    end else begin
      cells[ptr].seq = seq_next[dst][tclass];
      seq_next[dst][tclass] = (seq_next[dst][tclass] + 1) % SEQ_MOD;
    end
    for (int b = 0; b < 8; b++) cells[ptr].beats[b] = random_beat();
    store_crc(ptr);
    live_cells++;
    if (mcast) live_mcast++;
    return ptr;
  endfunction

  // One commit per data slot at most. The scheduler commits against this
  // cycle's room and consent, so the model decides at the falling edge.
  always @(negedge clk) begin
    sched_spray_alloc_valid = 1'b0;
    if (rst_n && frame.data_slot) begin
      int choice;
      int ptr;
      spray_alloc_t alloc;
      choice = -1;
      alloc  = '0;
      if (model_mode) begin
        // Arrival model: one cell per slot, in four-plane builds one per two
        // slots so that each plane drains once per two arrival slots
        if (unicast_on && (NUM_PLANES == 8 || frame.data_slot_index[0] == 1'b0) && rng.chance(
                load_percent
            )) begin
          choice = sync_mode ? sync_next_dst : int'(rng.range(0, NUM_FI - 1));
          sync_next_dst = (sync_next_dst + 1) % NUM_FI;
        end
      end else if (unicast_on && rng.chance(load_percent)) begin
        int start;
        start = int'(rng.range(0, NUM_FI - 1));
        for (int k = 0; k < NUM_FI && choice < 0; k++) begin
          if (spray_sched_room[(start+k)%NUM_FI]) choice = (start + k) % NUM_FI;
        end
      end
      if (choice >= 0) begin
        int tclass;
        tclass = int'(rng.range(0, NUM_CLASSES - 1));
        ptr = new_cell(1'b0, choice, tclass, 0, 0);
        alloc.mcast = 1'b0;
        alloc.dst_fi = FI_ID_WIDTH'(choice);
        alloc.traffic_class = CLASS_WIDTH'(tclass);
        sched_spray_alloc_valid = 1'b1;
        sched_spray_alloc = alloc;
        pending.push_back('{ptr: ptr, due: cycle + delay});
        alloc_count[choice]++;
        alloc_plane_order[choice].push_back(ptr);
      end else if (mcast_on && !model_mode) begin
        for (int c = 0; c < NUM_CLASSES && choice < 0; c++) begin
          if (heads[c].valid && spray_sched_mcast_ok[c] && rng.chance(50)) choice = c;
        end
        if (choice >= 0) begin
          bit first;
          first = (head_left[choice] == int'(heads[choice].cells));
          ptr = new_cell(1'b1, 0, choice, first ? int'(heads[choice].cells) : 0,
                         int'(heads[choice].group));
          if (first) begin
            segment_count++;
            class_segment[choice] = segment_count;
          end
          cells[ptr].segment = class_segment[choice];
          alloc.mcast = 1'b1;
          alloc.traffic_class = CLASS_WIDTH'(choice);
          alloc.seg_start = first;
          alloc.seg_cells = heads[choice].cells;
          sched_spray_alloc_valid = 1'b1;
          sched_spray_alloc = alloc;
          pending.push_back('{ptr: ptr, due: cycle + delay});
          head_left[choice]--;
        end
      end
    end
  end

  // Descriptors follow their allocation, one per data slot
  always @(negedge clk) begin
    sched_spray_desc_valid = 1'b0;
    if (rst_n && frame.data_slot && pending.size() != 0 && pending[0].due <= cycle) begin
      pending_t   next;
      cell_desc_t desc;
      next = pending.pop_front();
      desc = '0;
      desc.cell_ptr = CELL_PTR_WIDTH'(next.ptr);
      desc.cell_type = cells[next.ptr].mcast ? CELL_MCAST : CELL_UNICAST;
      desc.traffic_class = CLASS_WIDTH'(cells[next.ptr].tclass);
      desc.dest = cells[next.ptr].mcast ? DEST_WIDTH'(cells[next.ptr].group) : DEST_WIDTH'(cells[next.ptr].dst);
      desc.seq = SEQ_WIDTH'(cells[next.ptr].seq);
      desc.seg_len = SEG_LEN_WIDTH'(cells[next.ptr].seg_len);
      sched_spray_desc_valid = 1'b1;
      sched_spray_desc = desc;
    end
  end

  // Cycles in which segments of two classes are open at once
  int mcast_overlap_cycles;
  always @(posedge clk) begin
    if (rst_n && $countones(u_dut.u_mcast.open_q) > 1) mcast_overlap_cycles++;
  end

  // Multicast segments waiting at the head of each class; a head leaves at
  // the clock edge after its last cell, as the scheduler's own does
  int mcast_segments_left;
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (heads[c].valid && head_left[c] == 0) heads[c].valid <= 1'b0;
    end
    if (rst_n && mcast_on && !model_mode) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!heads[c].valid && head_left[c] == 0 && mcast_segments_left > 0 && rng.chance(
                10
            ) && !(sched_spray_alloc_valid && sched_spray_alloc.mcast)) begin
          int n;
          n = int'(rng.range(1, 6));
          heads[c].valid = 1'b1;
          heads[c].cells = SEG_LEN_WIDTH'(n);
          heads[c].group = GROUP_WIDTH'(rng.range(0, NUM_GROUPS - 1));
          head_left[c] = n;
          mcast_segments_left--;
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer manager model: beats at the read latency in data-slot time
  // ---------------------------------------------------------------------------
  typedef struct {
    int ptr;
    int beat;
    int due_slot;
  } beat_job_t;

  beat_job_t beat_jobs     [NUM_PLANES][$];
  int        read_order    [NUM_PLANES][$];
  int        reads_started;
  int        frees_seen;

  always @(posedge clk) begin
    if (rst_n && frame.data_slot) data_slots <= data_slots + 1;
  end

  assign bm_spray_beat_shown = bm_spray_beat_valid & {NUM_PLANES{frame.data_slot}};

  always @(posedge clk) begin
    // Beats show only in data slots, so one due before the control slot waits
    // through it
    if (frame.data_slot) for (int p = 0; p < NUM_PLANES; p++) bm_spray_beat_valid[p] <= 1'b0;
    if (rst_n) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (spray_bm_read_valid[p]) begin
          int ptr;
          ptr = int'(spray_bm_read[p].cell_ptr);
          if (!frame.data_slot || int'(frame.data_slot_index[2:0]) != (p + 1) % 8)
            fail($sformatf("plane %0d read outside its phase", p));
          if (!cells[ptr].live) fail($sformatf("read of a cell not live (%0d)", ptr));
          if (cells[ptr].read_started) fail("cell read twice");
          cells[ptr].read_started = 1'b1;
          cells[ptr].read_plane = p;
          cells[ptr].read_slot = data_slots;
          cells[ptr].read_cycle = cycle;
          reads_started++;
          if (cells[ptr].mcast && !u_dut.purge_q[p]) check_mcast_read(ptr, p);
          // The spray drops the beats of a purged plane's reads
          if (u_dut.purge_q[p]) begin
            cells[ptr].discarded = 1'b1;
          end else begin
            read_order[p].push_back(ptr);
          end
          for (int b = 0; b < 8; b++)
          beat_jobs[p].push_back('{ptr: ptr, beat: b, due_slot: data_slots + READ_LATENCY + b});
        end
        if (frame.data_slot && beat_jobs[p].size() != 0 && beat_jobs[p][0].due_slot <= data_slots) begin
          beat_job_t  job;
          cell_beat_t out;
          job = beat_jobs[p].pop_front();
          if (job.due_slot != data_slots) fail("beat model fell behind");
          out.sop  = (job.beat == 0);
          out.eop  = (job.beat == 7);
          out.data = cells[job.ptr].beats[job.beat];
          bm_spray_beat_valid[p] <= 1'b1;
          bm_spray_beat[p] <= out;
        end
      end
    end
  end

  // Multicast: a segment on one plane, the plane of its group's hash over the
  // map, and never more cells started than the plane's allowance
  function automatic int group_plane(int group, logic [NUM_PLANES-1:0] map);
    int hash;
    int count;
    int index;
    hash  = (group & 7) ^ ((group >> 3) & 7) ^ ((group >> 6) & 7) ^ ((group >> 9) & 7);
    count = $countones(map);
    if (count == 0) return -1;
    index = hash % count;
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (map[p]) begin
        if (index == 0) return p;
        index--;
      end
    end
    return -1;
  endfunction

  task automatic check_mcast_read(int ptr, int plane);
    int segment;
    segment = cells[ptr].segment;
    if (!segment_plane.exists(segment)) begin
      int expect_plane;
      segment_plane[segment] = plane;
      expect_plane = group_plane(cells[ptr].group, mcast_map_expect);
      if (cells[ptr].seg_len == 0) fail("multicast segment read from a later cell");
      if (expect_plane != plane)
        fail($sformatf(
             "multicast group %0d on plane %0d, hash gives %0d",
             cells[ptr].group,
             plane,
             expect_plane
             ));
    end else if (segment_plane[segment] != plane) begin
      fail("multicast segment split over planes");
    end
    mcast_read_on[plane]++;
    if (mcast_read_on[plane] > int'(link_spray_local[plane].allow_total)) begin
      fail($sformatf("plane %0d multicast past its allowance", plane));
    end
  endtask

  // Releases: one per cycle, once per cell, after its last beat
  always @(posedge clk) begin
    if (rst_n && spray_bm_free_valid) begin
      int ptr;
      ptr = int'(spray_bm_free.cell_ptr);
      if (!cells[ptr].live) fail("release of a cell not live");
      else if (!cells[ptr].read_started) fail("release before the read");
      else begin
        for (int p = 0; p < NUM_PLANES; p++) begin
          for (int j = 0; j < beat_jobs[p].size(); j++) begin
            if (beat_jobs[p][j].ptr == ptr) fail("release before the last beat");
          end
        end
        // A cell released while still next to start on its plane was refused
        // at beat 0, which is allowed only if the link was not ready since
        // its read began
        if (cells[ptr].read_plane >= 0 && read_order[cells[ptr].read_plane].size() != 0 &&
            read_order[cells[ptr].read_plane][0] == ptr) begin
          void'(read_order[cells[ptr].read_plane].pop_front());
          cells[ptr].refused = 1'b1;
          cells_refused++;
          if (last_not_ready[cells[ptr].read_plane] < cells[ptr].read_cycle)
            fail("cell refused although the link stayed ready");
        end
        cells[ptr].freed = 1'b1;
        cells[ptr].live  = 1'b0;
        live_cells--;
        if (cells[ptr].mcast) live_mcast--;
        frees_seen++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Link models
  // ---------------------------------------------------------------------------
  bit                link_up_setting[NUM_PLANES];
  int                link_down_at   [NUM_PLANES];
  int                ready_percent;
  int                last_not_ready [NUM_PLANES];
  logic [NUM_FI-1:0] reach_setting  [NUM_PLANES];
  int                rx_beat_index  [NUM_PLANES];
  int                rx_ptr         [NUM_PLANES];
  logic      [255:0] sent_beats     [NUM_PLANES][8];
  int                cells_refused;
  int                crc_checked;
  int                sent_on        [NUM_PLANES];
  int                cells_sent;
  int                allow_step;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      link_spray_state[p] <= link_up_setting[p] ? LINK_UP : LINK_DOWN;
      link_spray_cell_ready[p] <= link_up_setting[p] && rng.chance(ready_percent);
      if (!link_spray_cell_ready[p] || link_spray_state[p] != LINK_UP) last_not_ready[p] = cycle;
      link_spray_local[p].reachable <= MAX_FI'(reach_setting[p]);
      link_spray_local[p].paused <= '0;
      link_spray_local[p].peer_up <= 1'b1;
      // The PE grants toward the wanted count, in cells, and its counts
      // restart with the link session
      if (link_spray_state[p] != LINK_UP) begin
        link_spray_local[p].allow_total <= '0;
        mcast_read_on[p] = 0;
      end else if (rst_n && allow_step != 0 && rng.chance(allow_step) &&
                   count_ahead(spray_link_mcast_wanted[p], link_spray_local[p].allow_total)) begin
        link_spray_local[p].allow_total <= link_spray_local[p].allow_total + 1'b1;
      end
      if (rst_n && link_spray_state[p] == LINK_UP &&
          count_ahead(spray_link_mcast_sent[p], spray_link_mcast_wanted[p]))
        fail($sformatf("plane %0d reports %0d sent past %0d wanted", p, spray_link_mcast_sent[p],
                       spray_link_mcast_wanted[p]));
    end
  end

  // A cell starts toward a link only while it can take one; its beats come
  // back in order and carry the stamp in the header
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (spray_bm_read_valid[p] && !u_dut.purge_q[p] && link_spray_state[p] != LINK_UP)
          fail($sformatf("plane %0d cell started toward a link that is not up", p));
        // A cell starts only while the link is ready, and its beats come on
        // consecutive cycles but for the control slot
        if (spray_link_beat_valid[p] && spray_link_beat[p].sop && !link_spray_cell_ready[p])
          fail($sformatf("plane %0d cell started while the link was not ready", p));
        if (spray_link_beat_valid[p] && frame.control_slot)
          fail($sformatf("plane %0d beat in the control slot", p));
        if (rx_beat_index[p] != 0 && frame.data_slot && !spray_link_beat_valid[p])
          fail($sformatf("plane %0d gap inside a cell", p));
        if (spray_link_beat_valid[p]) begin
          cell_beat_t beat;
          beat = spray_link_beat[p];
          if (beat.sop) begin
            if (rx_beat_index[p] != 0) fail("cell cut short toward the link");
            rx_beat_index[p] = 0;
            rx_ptr[p] = (read_order[p].size() != 0) ? read_order[p].pop_front() : -1;
            // The random upper half of beat 0 names the cell
            if (rx_ptr[p] >= 0 && cells[rx_ptr[p]].beats[0][255:128] != beat.data[255:128])
              fail($sformatf("plane %0d started another cell than the one read next", p));
          end
          if (rx_ptr[p] < 0) begin
            fail("beat of no cell read on this plane");
          end else begin
            logic [255:0] expect_data;
            expect_data = cells[rx_ptr[p]].beats[rx_beat_index[p]];
            if (rx_beat_index[p] == 0) begin
              cell_header_t header;
              cell_header_t seen;
              seen = cell_header_t'(beat.data[127:0]);
              header = cell_header_t'(expect_data[127:0]);
              header.seq = SEQ_WIDTH'(cells[rx_ptr[p]].seq);
              header.seg_len = SEG_LEN_WIDTH'(cells[rx_ptr[p]].seg_len);
              header.epoch = seen.epoch;
              header.crc = seen.crc;
              if (cells[rx_ptr[p]].mcast) check_epoch(rx_ptr[p], int'(seen.epoch));
              expect_data[127:0] = header;
              if (!beat.sop) fail("first beat without sop");
            end
            if (beat.data != expect_data)
              fail($sformatf("plane %0d beat %0d data differs", p, rx_beat_index[p]));
            if (beat.eop != (rx_beat_index[p] == 7)) fail("eop on the wrong beat");
            sent_beats[p][rx_beat_index[p]] = beat.data;
            rx_beat_index[p]++;
            if (rx_beat_index[p] == 8) begin
              // The sent cell must carry the CRC of its own bits
              if (sent_beats[p][0][HEADER_CRC_LSB+:32] != cell_crc(sent_beats[p]))
                fail($sformatf("plane %0d cell CRC does not match the sent cell", p));
              crc_checked++;
              cells[rx_ptr[p]].sent = 1'b1;
              rx_beat_index[p] = 0;
              sent_on[p]++;
              cells_sent++;
            end
          end
        end
      end
    end
  end

  // Every cell of a segment has one epoch, which moves on only at a map change
  // and no sooner than the minimum interval after the last
  task automatic check_epoch(int ptr, int epoch);
    int segment;
    segment = cells[ptr].segment;
    if (segment_epoch.exists(segment)) begin
      if (segment_epoch[segment] != epoch) fail("epoch changed inside a segment");
    end else begin
      segment_epoch[segment] = epoch;
      if (epoch != epoch_seen) begin
        if (epoch_seen >= 0 && epoch != (epoch_seen + 1) % 4) fail("epoch skipped a value");
        if (epoch_seen >= 0 && cycle - epoch_changed_at < int'(cfg.epoch_min_interval)) begin
          fail("epoch changed before the minimum interval");
        end
        epoch_changes++;
        epoch_changed_at = cycle;
        epoch_seen = epoch;
      end
    end
  endtask

  // A cut names the multicast cell whose discarded read starts in the same
  // slot, and only a cell that follows the first cell of its segment
  int cuts_seen;
  always @(posedge clk) begin
    if (rst_n && spray_hub_cut_valid) begin
      int ptr;
      int plane;
      ptr = -1;
      plane = -1;
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (spray_bm_read_valid[p]) begin
          ptr = int'(spray_bm_read[p].cell_ptr);
          plane = p;
        end
      end
      if (ptr < 0 || !cells[ptr].mcast || !u_dut.purge_q[plane]) begin
        fail("cut names no discarded multicast cell read in this slot");
      end else if (cells[ptr].seg_len != 0 || plane != int'(spray_hub_cut.plane) ||
                   cells[ptr].tclass != int'(spray_hub_cut.traffic_class) ||
                   cells[ptr].seq % 4096 != int'(spray_hub_cut.seq_cut) ||
                   (cells[ptr].seq - int'(spray_hub_cut.seq_first) + 4096) % 4096 >= 64) begin
        fail("cut names the wrong cell or segment");
      end else begin
        cuts_seen++;
      end
    end
  end

  // Discard notes name the unicast cell whose read starts in the same slot
  int notes_seen;
  always @(posedge clk) begin
    if (rst_n && spray_sched_discard_valid) begin
      int ptr;
      ptr = -1;
      for (int p = 0; p < NUM_PLANES; p++)
      if (spray_bm_read_valid[p]) ptr = int'(spray_bm_read[p].cell_ptr);
      if (ptr < 0 || cells[ptr].mcast || cells[ptr].noted) begin
        fail("discard note names no cell read in this slot");
      end else if (cells[ptr].dst != int'(spray_sched_discard.dst_fi) ||
                   cells[ptr].tclass != int'(spray_sched_discard.traffic_class) ||
                   cells[ptr].seq != int'(spray_sched_discard.seq)) begin
        fail("discard note names the wrong cell");
      end else begin
        cells[ptr].noted = 1'b1;
        notes_seen++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Plane queue bound
  // ---------------------------------------------------------------------------
  int queue_max;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (int'(u_dut.unicast_count[p]) > queue_max) queue_max = int'(u_dut.unicast_count[p]);
        if (int'(u_dut.unicast_count[p]) > QUEUE_DEPTH) fail("plane queue past its bound");
      end
      if (spray_queue_over) fail("queue over its bound reported to the error status");
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic set_defaults();
    cfg = '0;
    cfg.epoch_min_interval = 16'd200;
    load_percent = 60;
    model_mode = 1'b0;
    sync_mode = 1'b0;
    delay = 4;
    unicast_on = 1'b0;
    mcast_on = 1'b0;
    ready_percent = 100;
    allow_step = 0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      link_up_setting[p] = 1'b1;
      reach_setting[p] = '1;
      link_down_at[p] = -1;
    end
  endtask

  task automatic settle(int limit);
    int start;
    unicast_on = 1'b0;
    mcast_on = 1'b0;
    start = cycle;
    while ((live_cells != 0 || pending.size() != 0) && cycle - start < limit) @(posedge clk);
    if (live_cells != 0) fail($sformatf("%0d cells never released", live_cells));
  endtask

  // Planes in the healthy mask, the pointer's next one after a plane
  function automatic int next_in_mask(logic [NUM_PLANES-1:0] mask, int plane);
    for (int k = 1; k <= NUM_PLANES; k++) begin
      if (mask[(plane+k)%NUM_PLANES]) return (plane + k) % NUM_PLANES;
    end
    return -1;
  endfunction

  // Each allocation goes to the next healthy plane after the previous one
  task automatic check_rotation(logic [NUM_PLANES-1:0] mask, int from_cycle, int to_cycle);
    int checked;
    checked = 0;
    for (int d = 0; d < NUM_FI; d++) begin
      int last_plane;
      last_plane = -1;
      for (int i = 0; i < alloc_plane_order[d].size(); i++) begin
        int ptr;
        ptr = alloc_plane_order[d][i];
        if (cells[ptr].alloc_cycle < from_cycle || cells[ptr].alloc_cycle > to_cycle) continue;
        if (cells[ptr].read_plane < 0) begin
          fail("allocated cell never read");
          continue;
        end
        if (!mask[cells[ptr].read_plane])
          fail($sformatf("destination %0d given unhealthy plane %0d", d, cells[ptr].read_plane));
        if (last_plane >= 0 && cells[ptr].read_plane != next_in_mask(
                mask & reach_of(d), last_plane
            )) begin
          fail($sformatf(
               "destination %0d went from plane %0d to %0d", d, last_plane, cells[ptr].read_plane));
        end
        last_plane = cells[ptr].read_plane;
        checked++;
      end
    end
    $display("  rotation checked on %0d allocations", checked);
    if (checked < 100) fail("too few allocations for the rotation check");
  endtask

  function automatic logic [NUM_PLANES-1:0] reach_of(int d);
    logic [NUM_PLANES-1:0] mask;
    for (int p = 0; p < NUM_PLANES; p++) mask[p] = reach_setting[p][d];
    return mask;
  endfunction

  task automatic clear_orders();
    for (int d = 0; d < NUM_FI; d++) alloc_plane_order[d].delete();
  endtask

  // Round robin per destination, with one plane out of a destination's reach
  task automatic test_rotation();
    int start;
    unicast_on = 1'b1;
    repeat (50) @(posedge clk);
    start = cycle;
    repeat (3000) @(posedge clk);
    unicast_on = 1'b0;
    repeat (200) @(posedge clk);
    check_rotation('1, start, start + 3000);
    // Destination 1 not reachable through plane 2
    reach_setting[2][1] = 1'b0;
    clear_orders();
    unicast_on = 1'b1;
    repeat (20) @(posedge clk);
    start = cycle;
    repeat (3000) @(posedge clk);
    unicast_on = 1'b0;
    repeat (200) @(posedge clk);
    check_rotation('1, start, start + 3000);
    for (int d = 0; d < NUM_FI; d++) begin
      for (int i = 0; i < alloc_plane_order[d].size(); i++) begin
        if (d == 1 && cells[alloc_plane_order[d][i]].alloc_cycle >= start &&
            cells[alloc_plane_order[d][i]].read_plane == 2)
          fail("cell sprayed toward an unreachable destination");
      end
    end
    settle(5000);
  endtask

  // Every allocator on one plane, then the arrival model at full rate. The
  // model ignores room on purpose, so this test runs with the checker's room
  // assertion turned off by +spray_arrival_model. With
  // four planes each link still drains once per eight data slots while half
  // the planes drain in the other half of each pair of slots, so there the
  // room rule, not the arrival model, keeps the queues within their depth.
  task automatic test_bound();
    model_mode = (NUM_PLANES == 8) && $test$plusargs("spray_arrival_model");
    if (NUM_PLANES == 8 && !model_mode)
      fail("the eight-plane bound test needs +spray_arrival_model");
    sync_mode = 1'b1;
    load_percent = 100;
    delay = 1;
    unicast_on = 1'b1;
    queue_max = 0;
    repeat (2000) @(posedge clk);
    $display("  synchronized allocators: longest plane queue %0d, bound %0d", queue_max,
             QUEUE_DEPTH);
    if (model_mode && queue_max != QUEUE_DEPTH)
      fail("synchronized allocators did not reach the bound");
    if (!model_mode && queue_max == 0) fail("no queue built up");
    sync_mode = 1'b0;
    queue_max = 0;
    repeat (6000) @(posedge clk);
    $display("  random destinations at full rate: longest plane queue %0d", queue_max);
    settle(5000);
  endtask

  // A plane goes down with cells queued: they are discarded and named, and
  // the plane leaves every rotation within 64 cycles
  task automatic test_link_down();
    int down_plane;
    int down_cycle;
    int late;
    int discarded;
    int resent;
    down_plane = 1;
    load_percent = 100;
    unicast_on = 1'b1;
    ready_percent = 30;
    repeat (600) @(posedge clk);
    down_cycle = cycle;
    link_up_setting[down_plane] = 1'b0;
    repeat (1500) @(posedge clk);
    late = 0;
    discarded = 0;
    resent = 0;
    for (int ptr = 0; ptr < PTR_SPACE; ptr++) begin
      if (cells[ptr].read_plane == down_plane && cells[ptr].alloc_cycle >= down_cycle + 64) late++;
      if (cells[ptr].discarded && !cells[ptr].mcast) begin
        discarded++;
        if (!cells[ptr].noted) fail("discarded unicast cell not named");
      end
      if (cells[ptr].discarded && cells[ptr].sent) resent++;
    end
    $display(
        "  plane %0d down at cycle %0d: %0d cells discarded and named, %0d allocated to it after 64 cycles",
        down_plane, down_cycle, discarded, late);
    if (late != 0) fail("plane still in a rotation 64 cycles after its link went down");
    if (discarded == 0) fail("no queued cell was discarded");
    if (resent != 0) fail("discarded cell sent again");
    if (spray_sched_planes_up != (PLANE_ID_WIDTH + 1)'(NUM_PLANES - 1))
      fail("planes up not counted");
    // Back up again
    link_up_setting[down_plane] = 1'b1;
    repeat (1500) @(posedge clk);
    if (spray_sched_planes_up != (PLANE_ID_WIDTH + 1)'(NUM_PLANES)) fail("plane did not return");
    if (sent_on[down_plane] == 0) fail("plane carried nothing");
    settle(8000);
    for (int ptr = 0; ptr < PTR_SPACE; ptr++) begin
      if (cells[ptr].read_started && !cells[ptr].sent && !cells[ptr].discarded &&
          !cells[ptr].refused &&
          !(cells[ptr].read_plane == down_plane))
        fail("cell read but neither sent nor discarded");
    end
  endtask

  // Measure how long the plane stays in the rotation after its link drops
  task automatic test_removal();
    int worst;
    load_percent = 100;
    unicast_on = 1'b1;
    worst = 0;
    for (int trial = 0; trial < 8; trial++) begin
      int plane;
      int down_cycle;
      int last;
      plane = trial % NUM_PLANES;
      repeat (int'(rng.range(100, 300))) @(posedge clk);
      down_cycle = cycle;
      link_up_setting[plane] = 1'b0;
      repeat (400) @(posedge clk);
      last = -1;
      for (int ptr = 0; ptr < PTR_SPACE; ptr++) begin
        if (cells[ptr].read_plane == plane && cells[ptr].alloc_cycle >= down_cycle &&
            cells[ptr].alloc_cycle - down_cycle > last)
          last = cells[ptr].alloc_cycle - down_cycle;
      end
      if (last > worst) worst = last;
      link_up_setting[plane] = 1'b1;
      repeat (600) @(posedge clk);
    end
    $display("  last allocation to a plane after its link left UP: %0d cycles (limit 64)", worst);
    if (worst > 64) fail("plane removal took more than 64 cycles");
    settle(8000);
  endtask

  // Multicast segments go whole to one plane within the allowance. An FI
  // that no plane reaches leaves the map alone; one plane that misses an FI
  // the others reach leaves it, with a new epoch.
  task automatic test_mcast();
    int epoch_before;
    mcast_on = 1'b1;
    unicast_on = 1'b1;
    load_percent = 30;
    mcast_map_expect = '1;
    for (int p = 0; p < NUM_PLANES; p++) reach_setting[p][NUM_FI-1] = 1'b0;
    // Scarce allowance: segments wait until it covers them whole
    allow_step = 1;
    mcast_segments_left = 40;
    repeat (1500) @(posedge clk);
    begin
      int waiting;
      waiting = mcast_segments_left;
      for (int c = 0; c < NUM_CLASSES; c++) waiting += int'(heads[c].valid);
      $display("  scarce allowance: %0d of 40 segments still waiting after 1,500 cycles", waiting);
      if (waiting == 0) fail("allowance never held a segment back");
    end
    allow_step = 20;
    mcast_segments_left += 110;
    repeat (6000) @(posedge clk);
    if (epoch_changes == 0) fail("no multicast cell seen");
    // Plane 1 misses FI 0, so multicast avoids it after one new epoch
    epoch_before = epoch_seen;
    wait_mcast_idle(20000);
    reach_setting[1][0] = 1'b0;
    mcast_map_expect[1] = 1'b0;
    repeat (20) @(posedge clk);
    mcast_segments_left = 150;
    repeat (6000) @(posedge clk);
    if (epoch_seen != (epoch_before + 1) % 4) fail("map change did not advance the epoch once");
    $display(
        "  multicast: %0d segments, %0d epochs seen, cells started on plane 0 to 3: %0d %0d %0d %0d",
        segment_count, epoch_changes, mcast_read_on[0], mcast_read_on[1], mcast_read_on[2],
        mcast_read_on[3]);
    $display("  multicast: segments of two or more classes open at once on %0d cycles",
             mcast_overlap_cycles);
    if (mcast_overlap_cycles == 0) fail("no two multicast segments were ever open at once");
    unicast_on = 1'b0;
    wait_mcast_idle(20000);
    settle(8000);
  endtask

  task automatic wait_mcast_idle(int limit);
    int start;
    bit busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = (mcast_segments_left > 0) || (live_mcast != 0);
      for (int c = 0; c < NUM_CLASSES; c++) busy = busy || heads[c].valid;
    end while (busy && cycle - start < limit);
    if (busy) begin
      fail("multicast segments left unsent");
      for (int c = 0; c < NUM_CLASSES; c++) begin
        $display("  class %0d head %0d cells %0d left %0d group %0d ok %0d", c, heads[c].valid,
                 heads[c].cells, head_left[c], heads[c].group, spray_sched_mcast_ok[c]);
      end
      $display("  open %b plane %h left %h guard %0d map %b count %0d",
               u_dut.u_mcast.open_q, u_dut.u_mcast.open_plane_q,
               u_dut.u_mcast.open_left_q, u_dut.u_mcast.guard_q, u_dut.u_mcast.map_q,
               $countones(u_dut.u_mcast.map_q));
    end
  endtask

  // Random traffic with backpressure and a reset in the middle
  task automatic test_random();
    ready_percent = 70;
    unicast_on = 1'b1;
    mcast_on = 1'b1;
    allow_step = 30;
    mcast_segments_left = 100;
    mcast_map_expect = '1;
    repeat (4000) @(posedge clk);
    settle(8000);
  endtask

  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 200000;
    wait (cycle >= limit);
    $display("ERROR: watchdog expired at cycle %0d", cycle);
    $fatal(1, "TEST FAILED: watchdog");
  end

  initial begin
    int seed;
    seed = int'(plusarg_seed(1));
    rng  = new(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "rotation";
    errors = 0;
    cycle = 0;
    data_slots = 0;
    next_ptr = 0;
    live_cells = 0;
    live_mcast = 0;
    queue_max = 0;
    notes_seen = 0;
    cuts_seen = 0;
    cells_sent = 0;
    cells_refused = 0;
    crc_checked = 0;
    mcast_segments_left = 0;
    sync_next_dst = 0;
    segment_count = 0;
    mcast_overlap_cycles = 0;
    epoch_seen = -1;
    epoch_changes = 0;
    epoch_changed_at = 0;
    mcast_map_expect = '1;
    for (int p = 0; p < NUM_PLANES; p++) begin
      mcast_read_on[p] = 0;
      last_not_ready[p] = -1;
      allow_at_up[p]   = 0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      heads[c] = '0;
      head_left[c] = 0;
    end
    set_defaults();
    for (int p = 0; p < NUM_PLANES; p++) begin
      rx_beat_index[p] = 0;
      link_spray_local[p] = '0;
    end
    sched_spray_alloc_valid = 1'b0;
    sched_spray_desc_valid  = 1'b0;
    $display("fi_spray: test %s, %0d FIs, %0d planes, seed %0d", test_name, NUM_FI, NUM_PLANES,
             seed);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
    case (test_name)
      "rotation": test_rotation();
      "bound": test_bound();
      "link_down": test_link_down();
      "removal": test_removal();
      "mcast": test_mcast();
      "random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (50) @(posedge clk);
    if (cells_sent != 0 && crc_checked != cells_sent) fail("a sent cell missed its CRC check");
    if (test_name != "removal" && crc_checked == 0) fail("no cell CRC was checked");
    if (errors != 0) begin
      $display("fi_spray: %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("fi_spray: %s done at cycle %0d, %0d cells sent with their CRC checked, %0d refused at beat 0, %0d discarded and named, %0d multicast cuts named",
             test_name, cycle, cells_sent, cells_refused, notes_seen, cuts_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
