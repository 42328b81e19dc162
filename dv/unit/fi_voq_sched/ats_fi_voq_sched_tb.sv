// VOQ scheduler testbench

module ats_fi_voq_sched_tb
  import ats_pkg::*;
  import ats_common_tb_pkg::*;
#(
    parameter int NUM_FI = 4,
    parameter int DEQ_LATENCY = BM_DEQ_LATENCY
);

  localparam int NUM_PLANES = 4;
  localparam int VOQ_CELLS = 1024;
  localparam int STEP_LIMIT = 8;
  localparam int STEP_SLOTS = 8;
  localparam int NUM_UNICAST = NUM_FI * NUM_CLASSES;
  localparam int NUM_QUEUES = NUM_UNICAST + NUM_CLASSES;
  localparam int NODE_ID = 1;
  localparam int CNT_MOD = 1 << CREDIT_COUNT_WIDTH;
  localparam int SEQ_MOD = 1 << SEQ_WIDTH;
  localparam int SWEEP_PERIOD = 1 << $clog2(NUM_UNICAST);
  // Reset value of REFRESH
  localparam int RESET_REFRESH = 4096;
  // Scheduler entries taken per three frames when every data slot carries a
  // cell: eight links with four addressed entries in each control beat, of
  // which the hub gives the VOQ scheduler two turns in three (+beat_entries
  // sets the entries per beat)
  localparam int HUB_WINDOW = 3 * FRAME_CYCLES;
  int full_load_entries = 64;
  int full_size_refresh = RESET_REFRESH;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int errors;
  int cycle;
  tb_random rng;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Frame timing
  frame_t frame;

  ats_frame_timer u_frame (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_cycle    (frame.frame_cycle),
      .control_slot   (frame.control_slot),
      .data_slot      (frame.data_slot),
      .data_slot_index(frame.data_slot_index)
  );

  // DUT
  fi_cfg_t                          cfg;
  logic                             bm_sched_seg_valid;
  seg_enqueue_t                     bm_sched_seg;
  logic                             sched_bm_deq_valid;
  dequeue_req_t                     sched_bm_deq;
  voq_id_t                          sched_bm_deq_read_voq;
  logic                             bm_sched_deq_valid;
  dequeue_rsp_t                     bm_sched_deq;
  logic                             sched_spray_alloc_valid;
  spray_alloc_t                     sched_spray_alloc;
  mcast_head_t   [ NUM_CLASSES-1:0] sched_spray_mcast_head;
  logic          [ NUM_CLASSES-1:0] spray_sched_mcast_ok;
  logic                             sched_spray_desc_valid;
  cell_desc_t                       sched_spray_desc;
  logic          [      NUM_FI-1:0] spray_sched_room;
  logic          [PLANE_ID_WIDTH:0] spray_sched_planes_up;
  logic                             spray_sched_discard_valid;
  discard_note_t                    spray_sched_discard;
  logic                             hub_sched_entry_valid;
  ctrl_entry_t                      hub_sched_entry;
  logic                             sched_hub_entry_valid;
  ctrl_entry_t                      sched_hub_entry;
  logic                             hub_sched_entry_ready;
  logic                             sched_grant_dropped;
  logic                             flush_valid;
  logic          [ FI_ID_WIDTH-1:0] flush_dest;
  logic                             flush_ready;

  ats_fi_voq_sched #(
      .NUM_FI     (NUM_FI),
      .NUM_PLANES (NUM_PLANES),
      .VOQ_CELLS  (VOQ_CELLS),
      .STEP_LIMIT (STEP_LIMIT),
      .STEP_SLOTS (STEP_SLOTS),
      .DEQ_LATENCY(DEQ_LATENCY)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .frame                    (frame),
      .cfg                      (cfg),
      .bm_sched_seg_valid       (bm_sched_seg_valid),
      .bm_sched_seg             (bm_sched_seg),
      .sched_bm_deq_valid       (sched_bm_deq_valid),
      .sched_bm_deq             (sched_bm_deq),
      .sched_bm_deq_read_voq    (sched_bm_deq_read_voq),
      .bm_sched_deq_valid       (bm_sched_deq_valid),
      .bm_sched_deq             (bm_sched_deq),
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
      .hub_sched_entry_valid    (hub_sched_entry_valid),
      .hub_sched_entry          (hub_sched_entry),
      .sched_hub_entry_valid    (sched_hub_entry_valid),
      .sched_hub_entry          (sched_hub_entry),
      .hub_sched_entry_ready    (hub_sched_entry_ready),
      .session_sched_flush_valid(flush_valid),
      .session_sched_flush_dest (flush_dest),
      .sched_session_flush_ready(flush_ready),
      .sched_grant_dropped      (sched_grant_dropped)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  function automatic int queue_of(voq_id_t voq);
    return voq.mcast ? NUM_UNICAST + int'(voq.traffic_class)
                     : int'(voq.dst_fi) * NUM_CLASSES + int'(voq.traffic_class);
  endfunction

  // Full value of a wrapping count seen after a full value
  function automatic longint unwrap(longint last, int value, int modulus);
    longint diff;
    diff = longint'((value - int'(last % modulus) + modulus) % modulus);
    if (diff >= modulus / 2) return last;
    return last + diff;
  endfunction

  // ---------------------------------------------------------------------------
  // Buffer manager model
  // ---------------------------------------------------------------------------
  typedef struct {
    int ptr;
    bit seg_start;
    bit seg_end;
  } cell_t;

  typedef struct {
    int queue;
    int cells;
    int group;
  } seg_t;

  cell_t        bm_cells      [       NUM_QUEUES] [$];
  cell_t        dequeued      [       NUM_QUEUES] [$];
  seg_t         seg_pending   [       NUM_QUEUES] [$];
  int           feed_scan;
  int           queue_cap;
  int           held_cells;
  int           next_ptr;
  int           seg_gap;
  longint       enqueued      [       NUM_QUEUES];
  longint       seg_ends      [      NUM_UNICAST] [$];
  int           ptr_queue     [1<<CELL_PTR_WIDTH];
  longint       dequeued_total[       NUM_QUEUES];
  bit           deq_pipe_valid[  DEQ_LATENCY - 1];
  dequeue_rsp_t deq_pipe      [  DEQ_LATENCY - 1];

  task automatic add_segments(int queue, int count, int cells_min, int cells_max);
    for (int i = 0; i < count; i++) begin
      seg_t seg;
      seg.queue = queue;
      seg.cells = int'(rng.range(cells_min, cells_max));
      seg.group = int'(rng.range(0, NUM_GROUPS - 1));
      seg_pending[queue].push_back(seg);
    end
  endtask

  function automatic int pending_segments();
    int sum;
    sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) sum += seg_pending[q].size();
    return sum;
  endfunction

  // Splice one pending segment per cycle, taking queues in turn, while the
  // buffer and the queue's own share have room
  always @(posedge clk) begin
    bm_sched_seg_valid <= 1'b0;
    if (rst_n && (seg_gap == 0 || rng.chance(100 / (seg_gap + 1)))) begin
      int found;
      found = -1;
      for (int k = 0; k < NUM_QUEUES && found < 0; k++) begin
        int q;
        q = (feed_scan + k) % NUM_QUEUES;
        if (seg_pending[q].size() != 0 && held_cells + seg_pending[q][0].cells <= VOQ_CELLS &&
            int'(enqueued[q] - longint'(dequeued_total[q])) + seg_pending[q][0].cells <= queue_cap) begin
          found = q;
        end
      end
      if (found >= 0) begin
        seg_t seg;
        seg_enqueue_t event_out;
        feed_scan = (found + 1) % NUM_QUEUES;
        seg = seg_pending[found].pop_front();
        for (int i = 0; i < seg.cells; i++) begin
          cell_t buffered;
          buffered.ptr = next_ptr;
          buffered.seg_start = (i == 0);
          buffered.seg_end = (i == seg.cells - 1);
          ptr_queue[next_ptr] = seg.queue;
          next_ptr = (next_ptr + 1) % (1 << CELL_PTR_WIDTH);
          bm_cells[seg.queue].push_back(buffered);
        end
        held_cells += seg.cells;
        enqueued[seg.queue] += seg.cells;
        if (seg.queue < NUM_UNICAST) seg_ends[seg.queue].push_back(enqueued[seg.queue]);
        event_out.voq.mcast = (seg.queue >= NUM_UNICAST);
        event_out.voq.dst_fi = (seg.queue >= NUM_UNICAST) ? '0 : FI_ID_WIDTH'(seg.queue / NUM_CLASSES);
        event_out.voq.traffic_class = CLASS_WIDTH'(seg.queue % NUM_CLASSES);
        event_out.cells = SEG_LEN_WIDTH'(seg.cells);
        event_out.group = GROUP_WIDTH'(seg.group);
        bm_sched_seg_valid <= 1'b1;
        bm_sched_seg <= event_out;
      end
    end
  end

  // Dequeue with a fixed latency, only from queues holding a spliced cell.
  // The model sees a request at the edge that ends its cycle and drives the
  // answer from an edge, so its pipe is one entry shorter than the latency.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DEQ_LATENCY - 1; i++) deq_pipe_valid[i] = 1'b0;
      bm_sched_deq_valid <= 1'b0;
    end else begin
      bm_sched_deq_valid <= deq_pipe_valid[DEQ_LATENCY-2];
      bm_sched_deq <= deq_pipe[DEQ_LATENCY-2];
      for (int i = DEQ_LATENCY - 2; i > 0; i--) begin
        deq_pipe_valid[i] = deq_pipe_valid[i-1];
        deq_pipe[i] = deq_pipe[i-1];
      end
      deq_pipe_valid[0] = 1'b0;
      if (sched_bm_deq_valid) begin
        int queue;
        queue = queue_of(sched_bm_deq.voq);
        if (sched_bm_deq_read_voq != sched_bm_deq.voq) begin
          fail($sformatf("dequeue of queue %0d with read copy of queue %0d", queue,
                         queue_of(sched_bm_deq_read_voq)));
        end
        if (bm_cells[queue].size() == 0) begin
          fail($sformatf("dequeue from empty queue %0d", queue));
        end else begin
          cell_t buffered;
          buffered = bm_cells[queue].pop_front();
          dequeued[queue].push_back(buffered);
          dequeued_total[queue]++;
          held_cells -= 1;
          deq_pipe_valid[0] = 1'b1;
          deq_pipe[0].voq = sched_bm_deq.voq;
          deq_pipe[0].cell_ptr = CELL_PTR_WIDTH'(buffered.ptr);
          deq_pipe[0].seg_start = buffered.seg_start;
          deq_pipe[0].seg_end = buffered.seg_end;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spray model
  // ---------------------------------------------------------------------------
  logic   [     NUM_FI-1:0] room_setting;
  bit                       room_outage;
  int                       room_toggle;
  logic   [NUM_CLASSES-1:0] mcast_allow;
  bit                       mcast_open;
  int                       mcast_open_class;
  int                       mcast_open_left;
  int                       mcast_guard;
  longint                   issued             [ NUM_QUEUES];
  int                       frame_allocs;
  int                       frame_allocs_max;
  int                       frame_planes_max;
  int                       frame_allocs_total;
  int                       frames_counted;
  int                       class_allocs       [NUM_CLASSES];
  int                       dst_allocs         [     NUM_FI];
  int                       last_alloc_dst;
  int                       rr_breaks;
  bit                       count_shares;

  always @(posedge clk) begin
    if (room_toggle != 0 && rng.chance(room_toggle)) begin
      spray_sched_room <= room_setting & NUM_FI'(rng.next());
    end else begin
      spray_sched_room <= room_setting;
    end
  end

  // Multicast consent: one open segment at a time, each start allowed per
  // class by the test
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (mcast_open) spray_sched_mcast_ok[c] = (c == mcast_open_class);
      else
        spray_sched_mcast_ok[c] = mcast_allow[c] && sched_spray_mcast_head[c].valid && mcast_guard == 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mcast_open  <= 1'b0;
      mcast_guard <= 0;
    end else begin
      if (mcast_guard != 0) mcast_guard <= mcast_guard - 1;
      // A cell commits a cycle after its pick, so the picks of slots 0 to 31
      // commit in data slot 1 up to the control slot
      if (frame.data_slot && frame.data_slot_index == 5'd0) begin
        if (frame_allocs > frame_allocs_max) frame_allocs_max = frame_allocs;
        if (frame_allocs > 4 * frame_planes_max) begin
          fail($sformatf("%0d cells in a frame with %0d planes up", frame_allocs, frame_planes_max
               ));
        end
        frame_planes_max = int'(spray_sched_planes_up);
        frame_allocs_total += frame_allocs;
        frames_counted++;
        frame_allocs = 0;
      end
      if (int'(spray_sched_planes_up) > frame_planes_max)
        frame_planes_max = int'(spray_sched_planes_up);
      if (sched_spray_alloc_valid) begin
        spray_alloc_t alloc;
        int queue;
        alloc = sched_spray_alloc;
        frame_allocs++;
        if (count_shares) begin
          class_allocs[alloc.traffic_class]++;
          if (!alloc.mcast) dst_allocs[alloc.dst_fi]++;
        end
        if (alloc.mcast) begin
          queue = NUM_UNICAST + int'(alloc.traffic_class);
          if (!spray_sched_mcast_ok[alloc.traffic_class]) fail("multicast cell without consent");
          if (alloc.seg_start) begin
            if (mcast_open) fail("multicast start inside an open segment");
            mcast_open_class <= int'(alloc.traffic_class);
            mcast_open <= (alloc.seg_cells > 1);
            mcast_open_left <= int'(alloc.seg_cells) - 1;
            mcast_guard <= 3;
          end else begin
            if (!mcast_open) fail("multicast cell with no open segment");
            mcast_open_left <= mcast_open_left - 1;
            mcast_open <= (mcast_open_left > 1);
          end
        end else begin
          queue = int'(alloc.dst_fi) * NUM_CLASSES + int'(alloc.traffic_class);
          if (int'(alloc.dst_fi) >= NUM_FI) fail("allocation to a destination out of range");
          else if (!spray_sched_room[alloc.dst_fi])
            fail($sformatf("cell to destination %0d without room", alloc.dst_fi));
        end
        issued[queue]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Destination model: grants up to the segment end or the request total
  // ---------------------------------------------------------------------------
  longint dst_req               [NUM_UNICAST];
  longint dst_end               [NUM_UNICAST];
  longint dst_grant             [NUM_UNICAST];
  longint dst_ret               [NUM_UNICAST];
  longint dst_ret_seen_at       [NUM_UNICAST];
  int     dst_next_seq          [NUM_UNICAST];
  bit     dst_returned          [NUM_UNICAST];
  bit     grant_enable          [NUM_UNICAST];
  int     grant_next            [NUM_UNICAST];
  int     grant_delay_min;
  int     grant_delay_max;
  int     grant_to_end_percent;
  int     grant_refresh_percent;
  int     grant_foreign_percent;
  int     grant_scan;
  int     req_seen_at           [NUM_UNICAST];
  int     stat_seen_at          [NUM_UNICAST];
  int     req_gap_max;
  int     stat_gap_max;
  bit     measure_gaps;
  int     request_changes;
  int     ready_percent;
  bit     ready_full_load;
  int     req_latency_watch;
  int     req_latency_start;
  int     req_latency_seen;
  // Returned cells are requested again, so a request total is a segment end
  // in queue order only net of returns, which a status entry may report after
  // the request. Runs with short grant lifetimes skip this check and rely on
  // the credit and end-of-run checks.
  bit     check_boundaries;
  // A destination whose session is being flushed: the hub passes no entry
  // either way until its quiet time is over
  bit     flushing              [NUM_FI];
  // After a flush the steps requested and not sent are requested again at
  // once, so the first request of the new session may pass the window by the
  // credit the flow held when it was flushed
  longint window_slack          [NUM_UNICAST];

  // The full-load hub takes entries in three bursts of four per frame
  always @(posedge clk) begin
    if (ready_full_load)
      hub_sched_entry_ready <= ((cycle + 1) * full_load_entries / HUB_WINDOW) !=
          (cycle * full_load_entries / HUB_WINDOW);
    else hub_sched_entry_ready <= rng.chance(ready_percent);
  end

  // Grants, refreshed grants and entries for other FIs
  always @(posedge clk) begin
    hub_sched_entry_valid <= 1'b0;
    if (rst_n) begin
      bit sent;
      sent = 1'b0;
      for (int k = 0; k < NUM_UNICAST && !sent; k++) begin
        int v;
        v = (grant_scan + k) % NUM_UNICAST;
        if (grant_enable[v] && !flushing[v/NUM_CLASSES] && dst_req[v] > dst_grant[v] &&
            cycle >= grant_next[v]) begin
          longint target;
          target = (rng.chance(grant_to_end_percent) && dst_end[v] > dst_grant[v]) ? dst_end[v] :
              dst_req[v];
          send_grant(v, target, NODE_ID);
          dst_grant[v] = target;
          if (target == dst_req[v]) window_slack[v] = 0;
          grant_next[v] = cycle + int'(rng.range(grant_delay_min, grant_delay_max));
          grant_scan = (v + 1) % NUM_UNICAST;
          sent = 1'b1;
        end
      end
      if (!sent && rng.chance(grant_refresh_percent)) begin
        int v;
        v = int'(rng.range(0, NUM_UNICAST - 1));
        if (!flushing[v/NUM_CLASSES]) send_grant(v, dst_grant[v], NODE_ID);
      end else if (!sent && rng.chance(grant_foreign_percent)) begin
        int v;
        v = int'(rng.range(0, NUM_UNICAST - 1));
        send_grant(v, dst_req[v] + 5, (NODE_ID + 1) % NUM_FI);
      end
    end
  end

  task automatic send_grant(int v, longint total, int to_fi);
    addr_entry_t body;
    grant_payload_t payload;
    ctrl_entry_t entry;
    payload = '0;
    payload.grant_total = CREDIT_COUNT_WIDTH'(total % CNT_MOD);
    body = '0;
    body.dst_fi = FI_ID_WIDTH'(to_fi);
    body.src_fi = FI_ID_WIDTH'(v / NUM_CLASSES);
    body.traffic_class = CLASS_WIDTH'(v % NUM_CLASSES);
    body.payload = payload;
    entry.entry_type = ENTRY_GRANT;
    entry.body = body;
    hub_sched_entry_valid <= 1'b1;
    hub_sched_entry <= entry;
  endtask

  function automatic int max_single_step(int v);
    int largest;
    longint last;
    largest = STEP_LIMIT;
    last = 0;
    for (int i = 0; i < seg_ends[v].size(); i++) begin
      if (int'(seg_ends[v][i] - last) > largest) largest = int'(seg_ends[v][i] - last);
      last = seg_ends[v][i];
    end
    return largest;
  endfunction

  function automatic bit is_seg_end(int v, longint position);
    for (int i = 0; i < seg_ends[v].size(); i++) if (seg_ends[v][i] == position) return 1'b1;
    return position == 0;
  endfunction

  // Discard notes given and named
  int discard_given[$];
  int discard_named[$];
  int discard_entries;
  int discard_pairs;

  // Entries from the scheduler
  always @(posedge clk) begin
    if (rst_n && sched_hub_entry_valid && hub_sched_entry_ready &&
        !flushing[sched_hub_entry.body[ENTRY_BODY_WIDTH-1-:FI_ID_WIDTH]]) begin
      addr_entry_t body;
      int v;
      body = addr_entry_t'(sched_hub_entry.body);
      v = int'(body.dst_fi) * NUM_CLASSES + int'(body.traffic_class);
      if (body.src_fi != FI_ID_WIDTH'(NODE_ID)) fail("entry with the wrong source FI");
      if (body.flags != '0) fail("entry with restart flags set");
      if (int'(body.dst_fi) >= NUM_FI) fail("entry to a destination out of range");
      case (sched_hub_entry.entry_type)
        ENTRY_REQUEST: begin
          request_payload_t payload;
          longint total;
          longint seg_end;
          payload = request_payload_t'(body.payload);
          if (payload.reserved != '0) fail("request with reserved bits set");
          total = unwrap(dst_req[v], int'(payload.req_total), CNT_MOD);
          seg_end = unwrap(dst_grant[v] > dst_end[v] ? dst_grant[v] : dst_end[v],
                           int'(payload.seg_end), CNT_MOD);
          if (total != dst_req[v]) request_changes++;
          if (total > dst_req[v]) begin
            if (check_boundaries && !dst_returned[v] && !is_seg_end(v, total)) begin
              fail($sformatf("request total %0d of VOQ %0d inside a segment", total, v));
            end
            // Past the window only as one step requested with nothing
            // outstanding; the model's grant is never behind the scheduler's
            if (total - dst_grant[v] > longint'(cfg.request_window) + window_slack[v] &&
                !(dst_req[v] == dst_grant[v] && total - dst_req[v] <= longint'(max_single_step(
                    v
                )))) begin
              fail(
                  $sformatf(
                  "request of VOQ %0d beyond the window: %0d over grant %0d", v, total, dst_grant[v]
                  ));
            end
            dst_req[v] = total;
            if (req_latency_watch == v) begin
              req_latency_seen  = cycle - req_latency_start;
              req_latency_watch = -1;
            end
          end
          if (seg_end > dst_req[v]) fail("segment end above the request total");
          if (check_boundaries && !dst_returned[v] && !is_seg_end(v, seg_end)) begin
            fail($sformatf("segment end %0d of VOQ %0d inside a segment", seg_end, v));
          end
          dst_end[v] = seg_end;
          if (measure_gaps && req_seen_at[v] >= 0 && cycle - req_seen_at[v] > req_gap_max) begin
            req_gap_max = cycle - req_seen_at[v];
          end
          req_seen_at[v] = cycle;
        end
        ENTRY_STATUS: begin
          status_payload_t payload;
          longint ret;
          int ahead;
          payload = status_payload_t'(body.payload);
          if (payload.reserved != '0) fail("status with reserved bits set");
          ret = unwrap(dst_ret[v], int'(payload.ret_total), CNT_MOD);
          if (ret > dst_ret[v]) begin
            dst_returned[v] = 1'b1;
            dst_ret_seen_at[v] = cycle;
          end
          dst_ret[v] = ret;
          ahead = (int'(payload.next_seq) - (int'(issued[v] % SEQ_MOD)) + SEQ_MOD) % SEQ_MOD;
          if (ahead > 0 && ahead < SEQ_MOD - 16)
            fail($sformatf(
                 "next sequence number %0d of VOQ %0d ahead of cells issued", payload.next_seq, v));
          dst_next_seq[v] = int'(payload.next_seq);
          if (measure_gaps && stat_seen_at[v] >= 0 && cycle - stat_seen_at[v] > stat_gap_max) begin
            stat_gap_max = cycle - stat_seen_at[v];
          end
          stat_seen_at[v] = cycle;
        end
        ENTRY_DISCARD: begin
          discard_payload_t payload;
          payload = discard_payload_t'(body.payload);
          discard_entries++;
          discard_named.push_back(v * SEQ_MOD + int'(payload.seq_a));
          if (payload.b_valid) begin
            discard_pairs++;
            discard_named.push_back(v * SEQ_MOD + int'(payload.seq_b));
          end else if (payload.seq_b != '0) begin
            fail("unpaired discard with a second number");
          end
        end
        default: fail("unexpected entry type");
      endcase
    end
  end

  // Credit: cells issued and credit returned never pass the grants
  always @(posedge clk) begin
    if (rst_n) begin
      for (int v = 0; v < NUM_UNICAST; v++) begin
        if (issued[v] + dst_ret[v] > dst_grant[v]) begin
          fail($sformatf(
               "VOQ %0d issued %0d and returned %0d against %0d granted",
               v,
               issued[v],
               dst_ret[v],
               dst_grant[v]
               ));
          dst_grant[v] = issued[v] + dst_ret[v];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  int expect_seq[NUM_QUEUES];
  int desc_count[NUM_QUEUES];
  int mcast_seg_left[NUM_CLASSES];
  int last_desc_queue;
  int back_to_back;
  int seq_wraps;

  always @(posedge clk) begin
    if (rst_n && sched_spray_desc_valid) begin
      cell_desc_t desc;
      int queue;
      cell_t buffered;
      desc = sched_spray_desc;
      if (!frame.data_slot) fail("descriptor outside a data slot");
      queue = ptr_queue[desc.cell_ptr];
      if (dequeued[queue].size() == 0) begin
        fail("descriptor for a cell never dequeued");
      end else begin
        buffered = dequeued[queue].pop_front();
        if (buffered.ptr != int'(desc.cell_ptr)) fail($sformatf("queue %0d out of order", queue));
        if (desc.seg_start != buffered.seg_start || desc.seg_end != buffered.seg_end)
          fail("segment flags changed");
      end
      if (int'(desc.seq) != expect_seq[queue]) begin
        fail($sformatf("queue %0d sequence %0d, expected %0d", queue, desc.seq, expect_seq[queue]));
      end
      if (desc.seq == SEQ_WIDTH'(SEQ_MOD - 1)) seq_wraps++;
      expect_seq[queue] = (int'(desc.seq) + 1) % SEQ_MOD;
      if (desc.traffic_class != CLASS_WIDTH'(queue % NUM_CLASSES)) fail("descriptor class");
      if (desc.epoch != '0) fail("descriptor epoch not left to the spray");
      if (queue < NUM_UNICAST) begin
        if (desc.cell_type != CELL_UNICAST) fail("unicast cell type");
        if (desc.dest != DEST_WIDTH'(queue / NUM_CLASSES)) fail("unicast destination");
        if (desc.seg_len != '0) fail("unicast segment length not zero");
      end else begin
        int c;
        c = queue - NUM_UNICAST;
        if (desc.cell_type != CELL_MCAST) fail("multicast cell type");
        if (desc.seg_start) begin
          if (mcast_seg_left[c] != 0) fail("multicast segment started before the last ended");
          mcast_seg_left[c] = int'(desc.seg_len);
          if (desc.seg_len == '0) fail("multicast first cell without its segment length");
        end else if (desc.seg_len != '0) begin
          fail("multicast segment length on a later cell");
        end
        mcast_seg_left[c]--;
        if (desc.seg_end != (mcast_seg_left[c] == 0))
          fail("multicast segment length disagrees with its end");
      end
      if (queue == last_desc_queue) back_to_back++;
      last_desc_queue = queue;
      desc_count[queue]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Discard notes
  // ---------------------------------------------------------------------------
  typedef struct {
    int v;
    int seq;
  } note_t;
  note_t note_pending[$];

  always @(posedge clk) begin
    spray_sched_discard_valid <= 1'b0;
    if (rst_n && note_pending.size() != 0 && frame.data_slot) begin
      note_t note;
      discard_note_t out;
      note = note_pending.pop_front();
      out.dst_fi = FI_ID_WIDTH'(note.v / NUM_CLASSES);
      out.traffic_class = CLASS_WIDTH'(note.v % NUM_CLASSES);
      out.seq = SEQ_WIDTH'(note.seq);
      spray_sched_discard_valid <= 1'b1;
      spray_sched_discard <= out;
      discard_given.push_back(note.v * SEQ_MOD + note.seq);
    end
  end

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------
  always @(posedge clk) cycle <= cycle + 1;

  task automatic reset_models();
    held_cells = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      seg_pending[q].delete();
      dequeued_total[q] = 0;
      bm_cells[q].delete();
      dequeued[q].delete();
      enqueued[q] = 0;
      issued[q] = 0;
      expect_seq[q] = 0;
      desc_count[q] = 0;
    end
    for (int v = 0; v < NUM_UNICAST; v++) begin
      seg_ends[v].delete();
      dst_req[v] = 0;
      dst_end[v] = 0;
      dst_grant[v] = 0;
      dst_ret[v] = 0;
      dst_returned[v] = 1'b0;
      grant_next[v] = 0;
      req_seen_at[v] = -1;
      stat_seen_at[v] = -1;
    end
    for (int c = 0; c < NUM_CLASSES; c++) mcast_seg_left[c] = 0;
    note_pending.delete();
    discard_given.delete();
    discard_named.delete();
    frame_allocs = 0;
    last_desc_queue = -1;
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    reset_models();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_defaults();
    cfg = '0;
    cfg.node_id = FI_ID_WIDTH'(NODE_ID);
    cfg.request_window = 14'd32;
    cfg.grant_lifetime = 16'd8000;
    cfg.refresh_interval = 16'd400;
    for (int c = 0; c < NUM_WEIGHTED_CLASSES; c++) cfg.sched_weight[c] = 8'd1;
    room_setting = '1;
    room_toggle = 0;
    room_outage = 1'b0;
    mcast_allow = '1;
    spray_sched_planes_up = 4'd4;
    grant_delay_min = 20;
    grant_delay_max = 120;
    grant_to_end_percent = 50;
    grant_refresh_percent = 10;
    grant_foreign_percent = 5;
    ready_percent = 80;
    ready_full_load = 1'b0;
    seg_gap = 0;
    queue_cap = VOQ_CELLS;
    for (int v = 0; v < NUM_UNICAST; v++) grant_enable[v] = 1'b1;
    req_latency_watch = -1;
    check_boundaries  = 1'b1;
  endtask

  function automatic bit all_issued();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (issued[q] != enqueued[q] || desc_count[q] != enqueued[q]) return 1'b0;
    end
    return pending_segments() == 0;
  endfunction

  task automatic drain(int limit, string what);
    int start;
    start = cycle;
    while (!all_issued() && cycle - start < limit) @(posedge clk);
    if (!all_issued()) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (issued[q] != enqueued[q] || desc_count[q] != enqueued[q]) begin
          $display("  queue %0d: enqueued %0d issued %0d described %0d requested %0d granted %0d",
                   q, enqueued[q], issued[q], desc_count[q], (q < NUM_UNICAST) ? dst_req[q] : 0,
                   (q < NUM_UNICAST) ? dst_grant[q] : 0);
        end
      end
      fail($sformatf("%s: cells left after %0d cycles", what, limit));
    end else begin
      $display("  %s: all %0d cells issued by cycle %0d", what, total_enqueued(), cycle);
      // Every cell requested once, plus once more for each credit returned,
      // and every grant used or returned
      repeat (int'(cfg.refresh_interval) + 100) @(posedge clk);
      for (int v = 0; v < NUM_UNICAST; v++) begin
        if (dst_req[v] != enqueued[v] + dst_ret[v] || dst_grant[v] != issued[v] + dst_ret[v]) begin
          fail($sformatf(
               "VOQ %0d: enqueued %0d issued %0d requested %0d granted %0d returned %0d",
               v,
               enqueued[v],
               issued[v],
               dst_req[v],
               dst_grant[v],
               dst_ret[v]
               ));
        end
      end
    end
  endtask

  function automatic longint total_enqueued();
    longint sum;
    sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) sum += enqueued[q];
    return sum;
  endfunction

  // Random traffic on every queue
  task automatic test_random(int rounds);
    for (int r = 0; r < rounds; r++) begin
      for (int k = 0; k < 24; k++) begin
        int q;
        q = int'(rng.range(0, NUM_QUEUES - 1));
        add_segments(q, 1, 1, (q >= NUM_UNICAST) ? 6 : 12);
      end
      room_toggle = 20;
      // With outages on, one destination has no room for the whole round
      if (room_outage) room_setting = ~(NUM_FI'(1) << rng.range(0, NUM_FI - 1));
      repeat (int'(rng.range(100, 400))) @(posedge clk);
    end
    room_toggle  = 0;
    room_setting = '1;
    drain(40000, "random traffic");
  endtask

  // Strict classes first, weighted classes in proportion
  task automatic test_shares();
    int weights[NUM_WEIGHTED_CLASSES] = '{1, 2, 3, 4, 5, 6};
    int total;
    cfg.request_window = 14'd2000;
    grant_delay_min = 1;
    grant_delay_max = 2;
    spray_sched_planes_up = 4'd8;
    for (int c = 0; c < NUM_WEIGHTED_CLASSES; c++) cfg.sched_weight[c] = 8'(weights[c]);
    queue_cap = 120;
    // Weighted classes alone
    for (int k = 0; k < 120; k++) begin
      for (int c = 0; c < NUM_WEIGHTED_CLASSES; c++) add_segments(0 * NUM_CLASSES + c, 1, 8, 8);
    end
    repeat (600) @(posedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) class_allocs[c] = 0;
    count_shares = 1'b1;
    repeat (2000) @(posedge clk);
    count_shares = 1'b0;
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) total += class_allocs[c];
    $display("  weighted shares over %0d cells: %0d %0d %0d %0d %0d %0d", total, class_allocs[0],
             class_allocs[1], class_allocs[2], class_allocs[3], class_allocs[4], class_allocs[5]);
    if (total < 1800) fail($sformatf("only %0d cells in 2,000 cycles of backlog", total));
    for (int c = 0; c < NUM_WEIGHTED_CLASSES; c++) begin
      real share;
      real expect_share;
      share = real'(class_allocs[c]) / real'(total);
      expect_share = real'(weights[c]) / 21.0;
      if (share < expect_share - 0.02 || share > expect_share + 0.02) begin
        fail($sformatf("class %0d share %f, weight share %f", c, share, expect_share));
      end
    end
    // A strict class holding credit takes every slot, class 7 ahead of 6
    add_segments(1 * NUM_CLASSES + 6, 30, 16, 16);
    add_segments(1 * NUM_CLASSES + 7, 30, 16, 16);
    for (int strict = 7; strict >= 6; strict--) begin
      int v;
      int start;
      int others;
      v = 1 * NUM_CLASSES + strict;
      start = cycle;
      // Grants reach the balance some cycles after the model sends them
      while (dst_grant[v] - issued[v] < 60 && cycle - start < 3000) @(posedge clk);
      repeat (30) @(posedge clk);
      for (int c = 0; c < NUM_CLASSES; c++) class_allocs[c] = 0;
      count_shares = 1'b1;
      repeat (150) @(posedge clk);
      count_shares = 1'b0;
      others = 0;
      for (int c = 0; c < NUM_CLASSES; c++) if (c != strict) others += class_allocs[c];
      $display("  class %0d holding credit: %0d of %0d cells", strict, class_allocs[strict],
               class_allocs[strict] + others);
      if (class_allocs[strict] < 140) fail($sformatf("class %0d did not take the slots", strict));
      if (others > 2) fail($sformatf("lower classes served while class %0d held credit", strict));
      while (strict == 7 && issued[v] != enqueued[v] + longint'(seg_pending[v].size() * 16))
      @(posedge clk);
    end
    drain(60000, "shares");
  endtask

  // Destinations of one class in turn
  task automatic test_round_robin();
    int counts_min;
    int counts_max;
    cfg.request_window = 14'd2000;
    grant_delay_min = 1;
    grant_delay_max = 2;
    spray_sched_planes_up = 4'd8;
    for (int k = 0; k < 60; k++) begin
      for (int d = 0; d < NUM_FI; d++) add_segments(d * NUM_CLASSES + 2, 1, 4, 4);
    end
    repeat (400) @(posedge clk);
    for (int d = 0; d < NUM_FI; d++) dst_allocs[d] = 0;
    count_shares = 1'b1;
    repeat (600) @(posedge clk);
    count_shares = 1'b0;
    counts_min   = 1 << 30;
    counts_max   = 0;
    for (int d = 0; d < NUM_FI; d++) begin
      if (dst_allocs[d] < counts_min) counts_min = dst_allocs[d];
      if (dst_allocs[d] > counts_max) counts_max = dst_allocs[d];
    end
    $display("  destination counts %0d %0d %0d %0d", dst_allocs[0], dst_allocs[1], dst_allocs[2],
             dst_allocs[3]);
    if (counts_max - counts_min > 1) fail("destinations not served in round robin");
    if (counts_min < 100) fail("too few cells for the round-robin check");
    drain(40000, "round robin");
  endtask

  // Four cells per frame per healthy plane
  task automatic test_rate();
    cfg.request_window = 14'd2000;
    grant_delay_min = 1;
    grant_delay_max = 2;
    for (int k = 0; k < 100; k++) begin
      for (int d = 0; d < NUM_FI; d++) add_segments(d * NUM_CLASSES + 1, 1, 8, 8);
    end
    for (int planes = 2; planes >= 0; planes -= 2) begin
      spray_sched_planes_up = 4'(planes);
      repeat (200) @(posedge clk);
      frame_allocs_max = 0;
      frame_allocs_total = 0;
      frames_counted = 0;
      repeat (33 * 30) @(posedge clk);
      $display("  %0d planes up: %0d cells in %0d frames, at most %0d in one", planes,
               frame_allocs_total, frames_counted, frame_allocs_max);
      if (frame_allocs_total < (4 * planes * frames_counted) - 4 * planes)
        fail("rate below four cells per frame per plane");
    end
    spray_sched_planes_up = 4'd4;
    drain(40000, "rate");
  endtask

  // No cell to a destination whose plane has no room
  task automatic test_room();
    cfg.request_window = 14'd2000;
    grant_delay_min = 1;
    grant_delay_max = 4;
    spray_sched_planes_up = 4'd8;
    for (int k = 0; k < 40; k++) begin
      for (int d = 0; d < NUM_FI; d++) add_segments(d * NUM_CLASSES + 3, 1, 4, 4);
    end
    room_setting = 4'b1011;
    repeat (1500) @(posedge clk);
    if (issued[2*NUM_CLASSES+3] != 0) fail("cells issued to a destination without room");
    if (issued[0*NUM_CLASSES+3] < 100) fail("other destinations not served while one had no room");
    $display("  destination 2 held at %0d cells, destination 0 issued %0d",
             issued[2*NUM_CLASSES+3], issued[0*NUM_CLASSES+3]);
    room_setting = '1;
    room_toggle  = 50;
    repeat (2000) @(posedge clk);
    room_toggle = 0;
    drain(40000, "room");
  endtask

  // One VOQ issuing in every data slot, past a sequence wrap
  task automatic test_back_to_back(int cells);
    cfg.request_window = 14'd4000;
    grant_delay_min = 1;
    grant_delay_max = 2;
    spray_sched_planes_up = 4'd8;
    back_to_back = 0;
    add_segments(2 * NUM_CLASSES + 5, cells / 16, 16, 16);
    drain(cells * 3 + 4000, "back to back");
    $display("  %0d descriptors followed one of the same VOQ, %0d sequence wraps", back_to_back,
             seq_wraps);
    if (back_to_back < cells * 9 / 10) fail("cells of one VOQ not issued back to back");
    if (cells > SEQ_MOD && seq_wraps == 0) fail("sequence number did not wrap");
  endtask

  // A grant left unused comes back, and its cells are requested again
  task automatic test_lifetime();
    int v;
    int start;
    v = 1 * NUM_CLASSES + 4;
    cfg.grant_lifetime = 16'd600;
    cfg.request_window = 14'd64;
    grant_delay_min = 5;
    grant_delay_max = 10;
    grant_to_end_percent = 0;
    spray_sched_planes_up = 4'd8;
    room_setting = 4'b1101;
    add_segments(v, 6, 4, 4);
    start = cycle;
    while (dst_grant[v] < 24 && cycle - start < 2000) @(posedge clk);
    if (dst_grant[v] != 24) fail("the six segments were not granted");
    start = cycle;
    while (!dst_returned[v] && cycle - start < 4000) @(posedge clk);
    if (!dst_returned[v]) fail("unused grant was never returned");
    else begin
      $display("  grant returned after %0d cycles unused: %0d cells back", cycle - start,
               dst_ret[v]);
      if (cycle - start < int'(cfg.grant_lifetime)) fail("grant returned before its lifetime");
      if (cycle - start > int'(cfg.grant_lifetime) + 2 * SWEEP_PERIOD + 200)
        fail("grant returned late");
    end
    if (issued[v] != 0) fail("cells issued without room");
    // Serve part of the queue, then stop it in the middle of a step
    grant_enable[v] = 1'b1;
    start = cycle;
    while (dst_req[v] < 24 + dst_ret[v] && cycle - start < 3000) @(posedge clk);
    if (dst_req[v] != 24 + dst_ret[v]) fail("returned cells were not requested again");
    room_setting = '1;
    while (issued[v] < 6 && cycle - start < 6000) @(posedge clk);
    room_setting = 4'b1101;
    repeat (int'(cfg.grant_lifetime) * 3) @(posedge clk);
    $display("  after a stop inside a step: issued %0d, granted %0d, returned %0d", issued[v],
             dst_grant[v], dst_ret[v]);
    room_setting = '1;
    drain(20000, "lifetime");
    if (issued[v] + dst_ret[v] != dst_grant[v]) fail("credit granted neither used nor returned");
  endtask

  // Entries refreshed within the interval, changes sent at once
  task automatic test_refresh();
    for (int v = 0; v < NUM_UNICAST; v += 3) add_segments(v, 2, 2, 6);
    drain(20000, "refresh warm-up");
    repeat (500) @(posedge clk);
    req_gap_max  = 0;
    stat_gap_max = 0;
    measure_gaps = 1'b1;
    repeat (3000) @(posedge clk);
    $display("  longest gap between refreshes: request %0d, status %0d cycles (interval %0d)",
             req_gap_max, stat_gap_max, cfg.refresh_interval);
    if (req_gap_max > int'(cfg.refresh_interval) || stat_gap_max > int'(cfg.refresh_interval))
      fail("entry not refreshed within the interval");
    if (req_gap_max == 0 || stat_gap_max == 0) fail("no refresh seen");
    // A new segment is requested ahead of the sweep
    for (int k = 0; k < 6; k++) begin
      int v;
      v = int'(rng.range(0, NUM_UNICAST - 1));
      repeat (int'(rng.range(30, 200))) @(posedge clk);
      req_latency_watch = v;
      req_latency_start = cycle;
      req_latency_seen  = -1;
      add_segments(v, 1, 3, 3);
      while (req_latency_watch >= 0 && cycle - req_latency_start < 1000) @(posedge clk);
      $display("  new segment on VOQ %0d requested after %0d cycles", v, req_latency_seen);
      if (req_latency_seen < 0 || req_latency_seen > 40) fail("changed request not sent first");
    end
    measure_gaps = 1'b0;
    drain(20000, "refresh");
  endtask

  // Refresh at full size with every data slot carrying a cell, and the hub
  // taking entries at the rate the control slots leave
  task automatic test_refresh_full();
    int window;
    int issued_before;
    int slots;
    int worst;
    int change_worst;
    int beat_entries;
    change_worst = 0;
    if (!$value$plusargs("beat_entries=%d", beat_entries)) beat_entries = 4;
    full_load_entries = 8 * beat_entries * 2;
    cfg.refresh_interval = 16'(full_size_refresh);
    cfg.request_window = 14'd2000;
    grant_delay_min = 1;
    grant_delay_max = 4;
    // The scheduler drops a grant entry that finds its queue full, and the
    // destinations refresh their grants as a fabric does
    grant_refresh_percent = 20;
    grant_foreign_percent = 0;
    spray_sched_planes_up = 4'd8;
    ready_full_load = 1'b1;
    // Use every VOQ once, so every one is refreshed
    for (int v = 0; v < NUM_UNICAST; v++) add_segments(v, 1, 1, 2);
    drain(40000, "full-size warm-up");
    $display("  load: segments of 8 to 16 cells on random VOQs, hub taking %0d entries in %0d cycles",
             full_load_entries, HUB_WINDOW);
    req_gap_max = 0;
    stat_gap_max = 0;
    issued_before = int'(total_issued());
    window = 3 * full_size_refresh;
    slots = 0;
    measure_gaps = 1'b1;
    for (int t = 0; t < window; t++) begin
      if (frame.data_slot) slots++;
      if (pending_segments() < 32) begin
        for (int k = 0; k < 8; k++) add_segments(int'(rng.range(0, NUM_UNICAST - 1)), 1, 8, 16);
      end
      // Watch a changed request now and then. A change waits only behind
      // other changes, which take at least every other entry, so it goes out
      // within half the interval.
      if (req_latency_watch >= 0 && cycle - req_latency_start > change_worst)
        change_worst = cycle - req_latency_start;
      if (t % 2000 == 1000 && req_latency_watch < 0) begin
        int v;
        if (req_latency_seen >= 0)
          $display("  changed request of a VOQ sent after %0d cycles", req_latency_seen);
        v = int'(rng.range(0, NUM_UNICAST - 1));
        req_latency_watch = v;
        req_latency_start = cycle;
        req_latency_seen  = -1;
        add_segments(v, 1, 3, 3);
      end
      if (t % full_size_refresh == 0) $display("  cycle %0d: %0d cells issued", cycle,
                                                 int'(total_issued()) - issued_before);
      @(posedge clk);
    end
    measure_gaps = 1'b0;
    worst = (req_gap_max > stat_gap_max) ? req_gap_max : stat_gap_max;
    $display("  %0d cells in %0d data slots (%0d%%)", int'(total_issued()) - issued_before, slots,
             100 * (int'(total_issued()) - issued_before) / slots);
    $display("  longest gap between refreshes: request %0d, status %0d cycles (interval %0d)",
             req_gap_max, stat_gap_max, full_size_refresh);
    if ((int'(total_issued()) - issued_before) * 100 < slots * 90)
      fail("data slots not kept full by the load");
    $display("  longest wait of a changed request: %0d cycles", change_worst);
    if (worst > full_size_refresh) fail("entry not refreshed within the interval");
    if (change_worst > full_size_refresh / 2) fail("changed request not sent ahead of refreshes");
    if (req_gap_max == 0 || stat_gap_max == 0) fail("no refresh seen");
    drain(80000, "full-size refresh");
  endtask

  // Discard notes become entries, paired when they share a flow
  task automatic test_discard();
    int v;
    for (int i = 0; i < 40; i++) begin
      note_t note;
      v = (i < 20) ? 5 : int'(rng.range(0, NUM_UNICAST - 1));
      note.v = v;
      note.seq = (100 + i) % SEQ_MOD;
      note_pending.push_back(note);
    end
    ready_percent = 30;
    repeat (2000) @(posedge clk);
    $display("  %0d notes named in %0d entries, %0d pairs", discard_named.size(), discard_entries,
             discard_pairs);
    if (discard_named.size() != discard_given.size()) fail("discard notes lost or repeated");
    discard_named.sort();
    discard_given.sort();
    foreach (discard_given[i]) begin
      if (i < discard_named.size() && discard_given[i] != discard_named[i]) begin
        fail("discard entry names the wrong cell");
        break;
      end
    end
    if (discard_pairs < 8) fail("consecutive notes of one flow were not paired");
  endtask

  // Multicast segments, held until the spray consents
  task automatic test_mcast();
    for (int c = 0; c < NUM_CLASSES; c++) add_segments(NUM_UNICAST + c, 6, 1, 9);
    for (int d = 0; d < NUM_FI; d++) add_segments(d * NUM_CLASSES + 6, 10, 1, 9);
    mcast_allow = '0;
    repeat (800) @(posedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (issued[NUM_UNICAST+c] != 0) fail("multicast issued without consent");
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      mcast_allow[c] = 1'b1;
      repeat (200) @(posedge clk);
    end
    drain(20000, "multicast");
  endtask

  // Reset in the middle of traffic, then traffic again from the start
  task automatic test_reset();
    for (int k = 0; k < 60; k++) add_segments(int'(rng.range(0, NUM_QUEUES - 1)), 1, 1, 8);
    repeat (700) @(posedge clk);
    $display("  reset with %0d cells issued", total_issued());
    apply_reset(3);
    for (int k = 0; k < 60; k++) add_segments(int'(rng.range(0, NUM_QUEUES - 1)), 1, 1, 8);
    drain(30000, "after reset");
  endtask

  // Flush the session of one destination in mid-traffic. The next session
  // starts every count and sequence number at zero and must send each cell not
  // yet sent exactly once.
  int flushes_done;
  int flush_quiet;

  task automatic flush_destination(int dest);
    int waited;
    flushing[dest] = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    flush_valid = 1'b1;
    flush_dest  = FI_ID_WIDTH'(dest);
    waited = 0;
    @(posedge clk);
    while (!flush_ready) begin
      waited++;
      @(posedge clk);
    end
    @(negedge clk);
    flush_valid = 1'b0;
    if (waited > 30) fail($sformatf("flush of %0d waited %0d cycles", dest, waited));
    repeat (flush_quiet) @(posedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int v;
      v = dest * NUM_CLASSES + c;
      if (desc_count[v] != issued[v] || dequeued[v].size() != 0)
        fail($sformatf("VOQ %0d still issuing at the end of the quiet time", v));
      window_slack[v] = dst_grant[v] - issued[v] - dst_ret[v];
      enqueued[v] -= issued[v];
      issued[v] = 0;
      desc_count[v] = 0;
      expect_seq[v] = 0;
      dst_req[v] = 0;
      dst_end[v] = 0;
      dst_grant[v] = 0;
      dst_ret[v] = 0;
      dst_returned[v] = 1'b1;
      grant_next[v] = cycle;
    end
    flushing[dest] = 1'b0;
    flushes_done++;
  endtask

  task automatic test_flush();
    // Cells left over from a flushed session are requested again from zero,
    // so request totals no longer fall on the segment ends counted from the
    // start of the test
    check_boundaries = 1'b0;
    flush_quiet = 200;
    for (int round = 0; round < 10; round++) begin
      int dest;
      for (int k = 0; k < 30; k++) add_segments(int'(rng.range(0, NUM_UNICAST - 1)), 1, 1, 12);
      repeat (int'(rng.range(30, 400))) @(posedge clk);
      dest = int'(rng.range(0, NUM_FI - 1));
      $display("  [%0d] flush destination %0d with %0d cells issued", cycle, dest, total_issued());
      flush_destination(dest);
      // Two flushes back to back
      if (round == 5) flush_destination((dest + 1) % NUM_FI);
    end
    drain(40000, "flushes in mid-traffic");
    $display("  %0d flushes", flushes_done);
  endtask

  function automatic longint total_issued();
    longint sum;
    sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) sum += issued[q];
    return sum;
  endfunction

  // Watchdog
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 400000;
    wait (cycle >= limit);
    $display("ERROR: watchdog expired at cycle %0d", cycle);
    $fatal(1, "TEST FAILED: watchdog");
  end

  initial begin
    int seed;
    seed = int'(plusarg_seed(1));
    rng  = new(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    errors = 0;
    cycle = 0;
    count_shares = 1'b0;
    measure_gaps = 1'b0;
    seq_wraps = 0;
    discard_entries = 0;
    discard_pairs = 0;
    request_changes = 0;
    hub_sched_entry_valid = 1'b0;
    spray_sched_discard_valid = 1'b0;
    flush_valid = 1'b0;
    flush_dest = '0;
    flushes_done = 0;
    flush_quiet = 200;
    for (int f = 0; f < NUM_FI; f++) flushing[f] = 1'b0;
    for (int v = 0; v < NUM_UNICAST; v++) window_slack[v] = 0;
    bm_sched_seg_valid = 1'b0;
    next_ptr = 0;
    set_defaults();
    $display("fi_voq_sched: test %s, seed %0d, dequeue latency %0d", test_name, seed, DEQ_LATENCY);
    apply_reset(4);
    case (test_name)
      "random": test_random(12);
      "random_returns": begin
        // Short lifetimes and slow, stalling grants, so that returns mix with
        // traffic; every cell must still go out exactly once
        cfg.grant_lifetime = 16'd250;
        check_boundaries = 1'b0;
        grant_delay_min = 50;
        grant_delay_max = 400;
        ready_percent = 50;
        room_outage = 1'b1;
        test_random(16);
        begin
          longint returned;
          returned = 0;
          for (int v = 0; v < NUM_UNICAST; v++) returned += dst_ret[v];
          $display("  %0d credits returned and requested again", returned);
          if (returned == 0) fail("no grant was returned");
        end
      end
      "shares": test_shares();
      "round_robin": test_round_robin();
      "rate": test_rate();
      "room": test_room();
      "back_to_back": test_back_to_back(512);
      "seq_wrap": test_back_to_back(4400);
      "lifetime": test_lifetime();
      "refresh": test_refresh();
      "refresh_full": test_refresh_full();
      "discard": test_discard();
      "mcast": test_mcast();
      "reset": test_reset();
      "flush": test_flush();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (50) @(posedge clk);
    if (errors != 0) begin
      $display("fi_voq_sched: %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("fi_voq_sched: %s done at cycle %0d, %0d cells issued", test_name, cycle,
             total_issued());
    $display("TEST PASSED");
    $finish;
  end

endmodule
