// Resequencer unit testbench

module ats_fi_reseq_tb;

  import ats_pkg::*;
  import ats_fi_egress_pkg::*;

  parameter int NUM_FI = 4;
  parameter int NUM_PLANES = 4;
  localparam int EGRESS_CELLS = TB_EGRESS_CELLS;
  localparam int NUM_FLOWS = NUM_FI * NUM_CLASSES;
  localparam int SEQ_SPACE = 4096;
  localparam int LOSS_TIMEOUT = 600;
  localparam int MCAST_TIMEOUT = 200;
  localparam int CUT_TIMEOUT = 4000;
  localparam int TOTAL_LIMIT = 512;
  localparam longint WATCHDOG_CYCLES = 400000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  // Assert reset before the first edge, so every flop leaves its random state
  initial #1 rst_n = 1'b0;

  fi_cfg_t        cfg;
  logic           cell_valid;
  reseq_cell_t    cell_in;
  logic           rel_valid;
  logic           rel_ready;
  reseq_release_t rel;
  logic           loss_valid;
  logic           loss_ready;
  credit_end_t    loss;
  logic           status_valid;
  source_status_t status;
  logic           discard_valid;
  source_discard_t discard;
  logic [NUM_PLANES-1:0] plane_up;
  logic           init_done;
  logic           loss_declared;
  logic           discard_outside;
  int             outside_seen = 0;
  logic           stale_drop;
  logic           epoch_drop;
  logic           mcast_timeout;
  logic           cut_valid;
  mcast_cut_t     cut_in;

  ats_fi_reseq #(
      .NUM_FI      (NUM_FI),
      .NUM_PLANES  (NUM_PLANES),
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .plane_up                  (plane_up),
      .egress_reseq_cell_valid   (cell_valid),
      .egress_reseq_cell         (cell_in),
      .reseq_egress_release_valid(rel_valid),
      .reseq_egress_release_ready(rel_ready),
      .reseq_egress_release      (rel),
      .reseq_egress_loss_valid   (loss_valid),
      .reseq_egress_loss_ready   (loss_ready),
      .reseq_egress_loss         (loss),
      .credit_reseq_status_valid (status_valid),
      .credit_reseq_status       (status),
      .credit_reseq_discard_valid(discard_valid),
      .credit_reseq_discard      (discard),
      .hub_reseq_cut_valid       (cut_valid),
      .hub_reseq_cut             (cut_in),
      .flush_valid               (1'b0),
      .flush_source              ('0),
      .flush_ready               (),
      .flush_active              (),
      .flush_active_source       (),
      .init_done                 (init_done),
      .discard_outside           (discard_outside),
      .loss_declared             (loss_declared),
      .stale_drop                (stale_drop),
      .epoch_drop                (epoch_drop),
      .mcast_timeout             (mcast_timeout)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  typedef struct {
    reseq_cell_t info;
    longint      ready_at;
  } pending_t;

  typedef struct {
    bit has_cell;
    bit gap;
    bit drop;
    int seq;
  } mcast_expect_t;

  string         test_name;
  int            seed;
  int            errors = 0;
  longint        cycle = 0;
  int            ready_percent = 80;

  pending_t      plane_queue                    [  NUM_PLANES] [          $];
  longint        plane_last_at                  [  NUM_PLANES];
  int            free_cells                     [           $];
  reseq_cell_t   sent_cell                      [EGRESS_CELLS];
  bit            cell_busy                      [EGRESS_CELLS];

  // Unicast model
  int            next_send                      [   NUM_FLOWS];
  int            expect_next                    [   NUM_FLOWS];
  bit            lost_seq                       [   NUM_FLOWS] [  SEQ_SPACE];
  bit            late_seq                       [   NUM_FLOWS] [  SEQ_SPACE];
  longint        block_seen_at                  [   NUM_FLOWS] [  SEQ_SPACE];
  int            losses_expected = 0;
  int            losses_seen = 0;
  int            released = 0;
  int            stale_drops_seen = 0;
  int            stale_drops_expected = 0;
  int            back_to_back = 0;
  int            last_release_flow = -1;
  longint        last_release_cycle = -10;
  bit            report_status = 1'b1;
  // Losses that a discard note or the list rule may declare before the timeout
  bit            early_ok                       [   NUM_FLOWS] [  SEQ_SPACE];
  longint        early_limit = 0;
  int            early_seen = 0;
  longint        earliest_loss_margin = 1 << 30;

  // Multicast model, per plane in presentation order
  mcast_expect_t mcast_expect                   [  NUM_PLANES] [          $];
  bit            mc_open                        [  NUM_PLANES];
  int            mc_expect                      [  NUM_PLANES];
  int            mc_src                         [  NUM_PLANES];
  int            mc_class                       [  NUM_PLANES];
  bit            mc_epoch_valid                 [      NUM_FI];
  int            mc_epoch                       [      NUM_FI];
  int            mcast_events = 0;
  longint        abort_at                       [  NUM_PLANES];
  longint        plane_cell_at                  [  NUM_PLANES];
  int            timeouts_seen = 0;
  int            mcast_drops = 0;
  int            mcast_aborts = 0;
  int            mc_seq                         [      NUM_FI] [NUM_CLASSES];
  int            gen_epoch                      [      NUM_FI];
  int            waiting                        [   NUM_FLOWS];
  int            lost_order                     [   NUM_FLOWS] [          $];

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int flow_of(int src, int traffic_class);
    return src * NUM_CLASSES + traffic_class;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  task automatic fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  // Record when a flow with waiting cells first waits on a lost number
  task automatic note_block(int flow);
    if (lost_seq[flow][expect_next[flow]] && block_seen_at[flow][expect_next[flow]] == 0) begin
      block_seen_at[flow][expect_next[flow]] = cycle;
    end
  endtask

  // Queue a unicast cell on a plane after a delay
  task automatic send_unicast(int src, int traffic_class, int plane, int delay, bit lose = 0);
    int flow;
    pending_t entry;
    flow = flow_of(src, traffic_class);
    entry.info = '0;
    entry.info.plane = PLANE_ID_WIDTH'(plane);
    entry.info.src_fi = FI_ID_WIDTH'(src);
    entry.info.traffic_class = CLASS_WIDTH'(traffic_class);
    entry.info.seq = SEQ_WIDTH'(next_send[flow]);
    if (lose) begin
      lost_seq[flow][next_send[flow]] = 1'b1;
      lost_order[flow].push_back(next_send[flow]);
    end else begin
      queue_on_plane(plane, entry, delay);
    end
    next_send[flow] = (next_send[flow] + 1) % SEQ_SPACE;
  endtask

  task automatic queue_on_plane(int plane, pending_t entry, int delay);
    longint at;
    at = cycle + delay;
    if (at < plane_last_at[plane] + 8) at = plane_last_at[plane] + 8;
    plane_last_at[plane] = at;
    entry.ready_at = at;
    plane_queue[plane].push_back(entry);
  endtask

  // Queue a multicast cell and its expected event under the spec rules
  task automatic send_mcast(int src, int traffic_class, int plane, int seq, int epoch,
                            bit seg_start, bit seg_end, int delay);
    pending_t entry;
    entry.info = '0;
    entry.info.mcast = 1'b1;
    entry.info.plane = PLANE_ID_WIDTH'(plane);
    entry.info.src_fi = FI_ID_WIDTH'(src);
    entry.info.traffic_class = CLASS_WIDTH'(traffic_class);
    entry.info.seq = SEQ_WIDTH'(seq);
    entry.info.epoch = EPOCH_WIDTH'(epoch);
    entry.info.seg_start = seg_start;
    entry.info.seg_end = seg_end;
    queue_on_plane(plane, entry, delay);
  endtask

  // Model of one multicast cell, applied in presentation order
  function automatic mcast_expect_t model_mcast(reseq_cell_t info);
    mcast_expect_t result;
    int plane;
    int src;
    bit older;
    bit accept;
    int diff;
    plane = int'(info.plane);
    src = int'(info.src_fi);
    diff = (int'(info.epoch) - mc_epoch[src] + 4) % 4;
    older = mc_epoch_valid[src] && diff == 3;
    accept = !older && (info.seg_start || (mc_open[plane] && int'(info.seq) == mc_expect[plane] &&
                                           int'(info.src_fi) == mc_src[plane] &&
                                           int'(info.traffic_class) == mc_class[plane]));
    result.has_cell = 1'b1;
    result.seq = int'(info.seq);
    result.drop = !accept;
    result.gap = mc_open[plane] && (info.seg_start || !accept);
    if (!older && (!mc_epoch_valid[src] || diff == 1 || diff == 2)) begin
      mc_epoch_valid[src] = 1'b1;
      mc_epoch[src] = int'(info.epoch);
    end
    if (accept) begin
      mc_open[plane] = !info.seg_end;
      mc_expect[plane] = (int'(info.seq) + 1) % SEQ_SPACE;
      mc_src[plane] = src;
      mc_class[plane] = int'(info.traffic_class);
    end else begin
      mc_open[plane] = 1'b0;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle process: present cells at their plane slot, take releases
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles without finishing", cycle);
    end
  end

  // Count the event outputs, which must match the releases and losses seen
  int stale_events = 0;
  int loss_events = 0;

  always @(posedge clk) begin
    if (rst_n && discard_outside) outside_seen++;
    if (rst_n && mcast_timeout) timeouts_seen++;
    if (rst_n && stale_drop) stale_events++;
    if (rst_n && loss_declared) loss_events++;
  end

  // Drive inputs
  always @(posedge clk) begin
    int slot_plane;
    cell_valid <= 1'b0;
    rel_ready <= rst_n && ($urandom_range(99) < ready_percent);
    loss_ready <= rst_n && ($urandom_range(99) < 70);
    status_valid <= 1'b0;
    if (rst_n && init_done) begin
      slot_plane = int'(cycle % 8);
      if (slot_plane < NUM_PLANES && plane_queue[slot_plane].size() != 0 &&
          plane_queue[slot_plane][0].ready_at <= cycle && free_cells.size() != 0) begin
        pending_t entry;
        int id;
        entry = plane_queue[slot_plane].pop_front();
        id = free_cells.pop_front();
        entry.info.cell_id = CELL_ID_WIDTH'(id);
        sent_cell[id] = entry.info;
        cell_busy[id] = 1'b1;
        cell_valid <= 1'b1;
        cell_in <= entry.info;
        plane_cell_at[slot_plane] = cycle;
        if (entry.info.mcast) begin
          mcast_expect[int'(entry.info.plane)].push_back(model_mcast(entry.info));
        end else begin
          int flow;
          int ahead;
          flow = flow_of(int'(entry.info.src_fi), int'(entry.info.traffic_class));
          waiting[flow]++;
          // A flow waiting on a lost number is blocked from its first later cell
          ahead = (int'(entry.info.seq) - expect_next[flow] + SEQ_SPACE) % SEQ_SPACE;
          if (ahead != 0 && ahead < SEQ_SPACE / 2) note_block(flow);
        end
      end
      // Report next numbers of one flow per cycle, as the credit scheduler would
      if (report_status) begin
        int flow;
        flow = int'(cycle % NUM_FLOWS);
        status_valid <= 1'b1;
        status <= '{
            src_fi: FI_ID_WIDTH'(flow / NUM_CLASSES),
            traffic_class: CLASS_WIDTH'(flow % NUM_CLASSES),
            next_seq: SEQ_WIDTH'(next_send[flow])
        };
      end
    end
  end

  // Check releases
  always @(posedge clk) begin
    if (rst_n && rel_valid && rel_ready) check_release(rel);
    if (rst_n && loss_valid && loss_ready) check_loss(loss);
  end

  task automatic check_release(reseq_release_t event_in);
    reseq_cell_t info;
    if (event_in.has_cell) begin
      int id;
      id = int'(event_in.cell_id);
      if (!cell_busy[id]) begin
        fail($sformatf("release of cell %0d that is not held", id));
        return;
      end
      info = sent_cell[id];
      cell_busy[id] = 1'b0;
      free_cells.push_back(id);
    end
    if (!event_in.mcast) begin
      check_unicast(event_in, info);
    end else begin
      check_mcast(event_in, info);
    end
  endtask

  task automatic check_unicast(reseq_release_t event_in, reseq_cell_t info);
    int flow;
    int seq;
    bit skipped;
    if (!event_in.has_cell) begin
      fail("unicast event without a cell");
      return;
    end
    flow = flow_of(int'(info.src_fi), int'(info.traffic_class));
    seq  = int'(info.seq);
    if (int'(event_in.index) != flow) begin
      fail($sformatf("cell of flow %0d released as flow %0d", flow, event_in.index));
    end
    if (late_seq[flow][seq]) begin
      late_seq[flow][seq] = 1'b0;
      stale_drops_seen++;
      waiting[flow]--;
      if (!event_in.drop) fail($sformatf("late cell %0d of flow %0d not dropped", seq, flow));
      return;
    end
    skipped = 1'b0;
    while (lost_seq[flow][expect_next[flow]] && expect_next[flow] != seq) begin
      skipped = 1'b1;
      expect_next[flow] = (expect_next[flow] + 1) % SEQ_SPACE;
    end
    if (event_in.drop) fail($sformatf("flow %0d seq %0d dropped", flow, seq));
    if (seq != expect_next[flow]) begin
      fail($sformatf("flow %0d released seq %0d, expected %0d", flow, seq, expect_next[flow]));
    end
    if (event_in.gap != skipped) begin
      fail($sformatf("flow %0d seq %0d gap %0d, expected %0d", flow, seq, event_in.gap, skipped));
    end
    expect_next[flow] = (seq + 1) % SEQ_SPACE;
    waiting[flow]--;
    if (waiting[flow] > 0) note_block(flow);
    released++;
    if (flow == last_release_flow && cycle == last_release_cycle + 1) back_to_back++;
    last_release_flow  = flow;
    last_release_cycle = cycle;
  endtask

  task automatic check_mcast(reseq_release_t event_in, reseq_cell_t info);
    int plane;
    mcast_expect_t expected;
    plane = int'(event_in.index);
    if (mcast_expect[plane].size() == 0) begin
      if (event_in.has_cell) begin
        fail($sformatf("unexpected multicast event on plane %0d", plane));
        return;
      end
      if (!mc_open[plane]) fail($sformatf("plane %0d abort without an open segment", plane));
      mc_open[plane] = 1'b0;
      mcast_aborts++;
      abort_at[plane] = cycle;
      return;
    end
    if (!event_in.has_cell) begin
      // A timeout abort comes between the cells of a plane
      mcast_aborts++;
      if (!mcast_expect[plane][0].gap || mcast_expect[plane][0].drop) begin
        fail($sformatf("plane %0d abort ahead a cell that does not follow a break", plane));
      end
      mcast_expect[plane][0].gap = 1'b0;
      return;
    end
    expected = mcast_expect[plane].pop_front();
    mcast_events++;
    if (event_in.drop) mcast_drops++;
    if (int'(info.seq) != expected.seq || event_in.drop != expected.drop ||
        event_in.gap != expected.gap) begin
      fail($sformatf(
           "plane %0d mcast seq %0d drop %0d gap %0d, expected seq %0d drop %0d gap %0d",
           plane,
           info.seq,
           event_in.drop,
           event_in.gap,
           expected.seq,
           expected.drop,
           expected.gap
           ));
    end
  endtask

  task automatic check_loss(credit_end_t end_in);
    int flow;
    int seq;
    flow = flow_of(int'(end_in.src_fi), int'(end_in.traffic_class));
    losses_seen++;
    // Losses of a flow are declared in order, possibly after the next release
    if (lost_order[flow].size() == 0) begin
      fail($sformatf("loss declared on flow %0d with no lost cell", flow));
      return;
    end
    seq = lost_order[flow].pop_front();
    if (early_ok[flow][seq]) begin
      longint waited;
      early_ok[flow][seq] = 1'b0;
      waited = (block_seen_at[flow][seq] == 0) ? 0 : cycle - block_seen_at[flow][seq];
      early_seen++;
      if (waited > early_limit) begin
        fail($sformatf("flow %0d seq %0d declared lost after %0d cycles, limit %0d", flow, seq,
                       waited, early_limit));
      end
    end else if (block_seen_at[flow][seq] == 0) begin
      fail($sformatf("flow %0d seq %0d declared lost before the flow waited on it", flow, seq));
    end else begin
      longint waited;
      waited = cycle - block_seen_at[flow][seq];
      if (waited < LOSS_TIMEOUT) begin
        fail($sformatf("flow %0d seq %0d declared lost after %0d cycles", flow, seq, waited));
      end
      if (waited - LOSS_TIMEOUT < earliest_loss_margin)
        earliest_loss_margin = waited - LOSS_TIMEOUT;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  function automatic bit idle();
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (plane_queue[plane].size() != 0) return 1'b0;
    end
    return free_cells.size() == EGRESS_CELLS;
  endfunction

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while (!idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!idle()) begin
      int held;
      held = EGRESS_CELLS - free_cells.size();
      fail($sformatf("not drained after %0d cycles, %0d cells held", limit, held));
    end
  endtask

  // Several flows from several planes with random skew
  task automatic run_unicast(int cells);
    int plane_delay[NUM_PLANES];
    int next_plane[NUM_FI];
    $display("[%0d] unicast: %0d cells over %0d flows and %0d planes", cycle, cells, NUM_FLOWS,
             NUM_PLANES);
    for (int sent = 0; sent < cells; sent++) begin
      int src;
      int traffic_class;
      int plane;
      if (sent % 64 == 0) begin
        for (int index = 0; index < NUM_PLANES; index++) plane_delay[index] = rand_range(0, 120);
      end
      src = rand_range(0, NUM_FI - 1);
      traffic_class = rand_range(0, NUM_CLASSES - 1);
      plane = next_plane[src];
      next_plane[src] = (plane + 1) % NUM_PLANES;
      send_unicast(src, traffic_class, plane, plane_delay[plane]);
      if (sent % 2 == 0) @(posedge clk);
      if (sent % 2000 == 1999) $display("[%0d] unicast: %0d cells queued", cycle, sent + 1);
    end
    wait_idle(40000);
  endtask

  // One flow whose cells wrap from 4095 to 0 while an earlier cell is held
  task automatic run_wrap();
    int flow;
    flow = flow_of(1, 3);
    $display("[%0d] wrap: flow %0d through sequence 4095", cycle, flow);
    for (int sent = 0; sent < 4200; sent++) begin
      int plane;
      int delay;
      plane = sent % NUM_PLANES;
      // Hold 4090 long enough that 4091 to 15 wait behind it
      delay = (next_send[flow] == 4090) ? 600 : rand_range(0, 8);
      send_unicast(1, 3, plane, delay);
      @(posedge clk);
      if (sent % 1000 == 999) $display("[%0d] wrap: %0d cells queued", cycle, sent + 1);
    end
    wait_idle(40000);
  endtask

  // One flow, many cells held behind a gap, released back to back
  task automatic run_back_to_back();
    int flow;
    flow = flow_of(2, 5);
    $display("[%0d] back to back: flow %0d released behind a held cell", cycle, flow);
    ready_percent = 100;
    for (int burst = 0; burst < 6; burst++) begin
      for (int sent = 0; sent < 200; sent++) begin
        int plane;
        plane = (sent / 3) % NUM_PLANES;
        send_unicast(2, 5, plane, (sent == 0) ? 450 : 0);
      end
      wait_idle(20000);
    end
    if (back_to_back < 500)
      fail($sformatf("only %0d back-to-back releases of one flow", back_to_back));
    $display("[%0d] back to back: %0d releases right after one of the same flow", cycle,
             back_to_back);
    ready_percent = 80;
  endtask

  // Multicast segments per plane with breaks, old epochs and a missing tail
  task automatic run_mcast();
    $display("[%0d] mcast: segments on every plane", cycle);
    for (int round = 0; round < 60; round++) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        int src;
        int traffic_class;
        int length;
        int seq;
        int kind;
        int epoch;
        src = rand_range(0, NUM_FI - 1);
        traffic_class = rand_range(0, NUM_CLASSES - 1);
        length = rand_range(1, 12);
        seq = mc_seq[src][traffic_class];
        mc_seq[src][traffic_class] = (seq + length + rand_range(0, 3000)) % SEQ_SPACE;
        kind = rand_range(0, 9);
        if (round % 20 == 19 && plane == 0) gen_epoch[src] = (gen_epoch[src] + 1) % 4;
        epoch = gen_epoch[src];
        for (int index = 0; index < length; index++) begin
          int cell_epoch;
          int cell_seq;
          cell_epoch = epoch;
          cell_seq   = (seq + index) % SEQ_SPACE;
          // Kind 0 skips a cell, kind 1 sends one from the previous epoch
          if (kind == 0 && index == length / 2 && length > 2) continue;
          if (kind == 1 && index == length - 1 && round > 20) cell_epoch = (epoch + 3) % 4;
          // Kind 2 loses the tail, and the plane waits out the timeout
          if (kind == 2 && index == length - 1 && length > 1) begin
            plane_last_at[plane] = plane_last_at[plane] + MCAST_TIMEOUT * 2;
            continue;
          end
          send_mcast(src, traffic_class, plane, cell_seq, cell_epoch, index == 0,
                     index == length - 1, rand_range(0, 30));
        end
      end
      repeat (20) @(posedge clk);
    end
    wait_idle(40000);
    $display("[%0d] mcast: %0d cells, %0d dropped, %0d timeout aborts", cycle, mcast_events,
             mcast_drops, mcast_aborts);
    if (mcast_drops == 0 || mcast_aborts == 0) fail("mcast: no drop or no timeout exercised");
  endtask

  // Segments cut at a dead plane of their source and named by a note. The
  // timeout is raised, so that only the note can break them early.
  task automatic give_cut(int src, int traffic_class, int plane, int first, int cut);
    @(posedge clk);
    cut_valid <= 1'b1;
    cut_in <= '{
        src_fi: FI_ID_WIDTH'(src),
        traffic_class: CLASS_WIDTH'(traffic_class),
        plane: PLANE_ID_WIDTH'(plane),
        seq_first: SEQ_WIDTH'(first),
        seq_cut: SEQ_WIDTH'(cut)
    };
    @(posedge clk);
    cut_valid <= 1'b0;
  endtask

  task automatic wait_closed(int plane, int limit);
    int waited;
    waited = 0;
    while ((plane_queue[plane].size() != 0 || mcast_expect[plane].size() != 0) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    while (mc_open[plane] && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic run_mcast_cut();
    int timeouts_before;
    longint waited;
    $display("[%0d] mcast_cut: segments named by cut notes, timeout %0d", cycle, CUT_TIMEOUT);
    cfg.mcast_timeout = TIMER_WIDTH'(CUT_TIMEOUT);
    timeouts_before = timeouts_seen;

    // Named before its cells arrive, and every cell before the cut arrives
    give_cut(2, 3, 1, 100, 106);
    for (int index = 0; index < 6; index++)
      send_mcast(2, 3, 1, 100 + index, gen_epoch[2], index == 0, 1'b0, 2);
    wait_closed(1, 2 * CUT_TIMEOUT);
    waited = abort_at[1] - plane_cell_at[1];
    $display("[%0d] mcast_cut: waiting for the cut number, broken %0d cycles after the last cell",
             cycle, waited);
    if (mc_open[1] || waited < 0 || waited > 40)
      fail($sformatf("segment waiting for the cut number broken %0d cycles late", waited));

    // Named after its cells, and the last cells before the cut are lost
    for (int index = 0; index < 4; index++)
      send_mcast(1, 5, 2, 200 + index, gen_epoch[1], index == 0, 1'b0, 2);
    repeat (100) @(posedge clk);
    give_cut(1, 5, 2, 200, 206);
    wait_closed(2, 2 * CUT_TIMEOUT);
    waited = abort_at[2] - plane_cell_at[2];
    $display("[%0d] mcast_cut: waiting inside the cut, broken %0d cycles after the last cell",
             cycle, waited);
    if (mc_open[2] || waited < CUT_TIMEOUT / 8 || waited > CUT_TIMEOUT / 8 + 40)
      fail($sformatf("segment waiting inside the cut broken after %0d cycles, expected %0d",
                     waited, CUT_TIMEOUT / 8));
    if (timeouts_seen != timeouts_before) fail("a named segment counted as a timeout");

    // A note for another segment of the same source and class leaves the
    // open one to its timeout
    give_cut(0, 1, 3, 500, 504);
    for (int index = 0; index < 4; index++)
      send_mcast(0, 1, 3, 480 + index, gen_epoch[0], index == 0, 1'b0, 2);
    wait_closed(3, 2 * CUT_TIMEOUT);
    waited = abort_at[3] - plane_cell_at[3];
    $display("[%0d] mcast_cut: segment not named, broken %0d cycles after the last cell", cycle,
             waited);
    if (mc_open[3] || waited < CUT_TIMEOUT) fail($sformatf(
        "segment that no note names broken after %0d cycles, before the timeout", waited));
    if (timeouts_seen != timeouts_before + 1) fail("the unnamed segment did not count as a timeout");
    cfg.mcast_timeout = TIMER_WIDTH'(MCAST_TIMEOUT);
    wait_idle(2000);
  endtask

  // Lost cells: declared after the timeout, only below the reported number,
  // and a late copy is dropped
  task automatic run_loss();
    int flow;
    int late;
    flow = flow_of(3, 1);
    $display("[%0d] loss: cells lost on flow %0d", cycle, flow);
    for (int sent = 0; sent < 300; sent++) begin
      bit lose;
      lose = (sent % 60 == 30);
      if (lose) losses_expected++;
      send_unicast(3, 1, sent % NUM_PLANES, rand_range(0, 20), lose);
      if (sent % 4 == 0) @(posedge clk);
    end
    wait_idle(20000);

    // Without a report, the lost cell is never declared
    report_status = 1'b0;
    late = next_send[flow];
    send_unicast(3, 1, 0, 0, 1'b1);
    losses_expected++;
    for (int sent = 0; sent < 20; sent++) send_unicast(3, 1, (sent + 1) % NUM_PLANES, 0);
    repeat (LOSS_TIMEOUT * 3) @(posedge clk);
    if (losses_seen != losses_expected - 1) begin
      fail($sformatf("loss declared without a report (%0d of %0d)", losses_seen, losses_expected));
    end
    report_status = 1'b1;
    wait_idle(20000);

    // The lost cell turns up late and is dropped
    lost_seq[flow][late] = 1'b0;
    late_seq[flow][late] = 1'b1;
    stale_drops_expected++;
    begin
      pending_t entry;
      entry.info = '0;
      entry.info.plane = PLANE_ID_WIDTH'(1);
      entry.info.src_fi = FI_ID_WIDTH'(3);
      entry.info.traffic_class = CLASS_WIDTH'(1);
      entry.info.seq = SEQ_WIDTH'(late);
      queue_on_plane(1, entry, 0);
    end
    wait_idle(20000);
    $display("[%0d] loss: %0d declared, %0d expected, nearest %0d cycles past the timeout", cycle,
             losses_seen, losses_expected, earliest_loss_margin);
    if (losses_seen != losses_expected) fail("loss: declarations do not match lost cells");
    if (stale_drops_seen != stale_drops_expected) fail("loss: late cell not dropped");
  endtask

  // Send one discard note for up to two numbers of a flow
  task automatic send_discard(int src, int traffic_class, int seq_a, int seq_b);
    @(posedge clk);
    discard_valid <= 1'b1;
    discard <= '{
        src_fi: FI_ID_WIDTH'(src),
        traffic_class: CLASS_WIDTH'(traffic_class),
        b_valid: seq_b >= 0,
        seq_b: SEQ_WIDTH'(seq_b < 0 ? 0 : seq_b),
        seq_a: SEQ_WIDTH'(seq_a)
    };
    @(posedge clk);
    discard_valid <= 1'b0;
  endtask

  // Cells named by discard notes are declared lost within two sweeps, long
  // before the timeout, one or two to a note, with no plane rule in force
  task automatic run_discard();
    int flow;
    int losses_before;
    flow = flow_of(2, 6);
    $display("[%0d] discard: lost cells named by discard notes", cycle);
    plane_up = '0;
    early_limit = 2 * NUM_FLOWS + 160;
    losses_before = losses_seen;
    for (int round = 0; round < 12; round++) begin
      int first;
      int pair;
      pair = round % 2;
      first = next_send[flow];
      early_ok[flow][first] = 1'b1;
      losses_expected++;
      send_unicast(2, 6, 0, 0, 1'b1);
      if (pair != 0) begin
        early_ok[flow][next_send[flow]] = 1'b1;
        losses_expected++;
        send_unicast(2, 6, 1, 0, 1'b1);
      end
      for (int sent = 0; sent < 6; sent++) send_unicast(2, 6, (sent + 2) % NUM_PLANES, 0);
      repeat (40) @(posedge clk);
      send_discard(2, 6, first, pair != 0 ? (first + 1) % SEQ_SPACE : -1);
      wait_idle(LOSS_TIMEOUT / 2);
    end
    // A note for a number the flow has passed declares nothing
    send_discard(2, 6, (next_send[flow] + SEQ_SPACE - 3) % SEQ_SPACE, -1);
    for (int sent = 0; sent < 8; sent++) send_unicast(2, 6, sent % NUM_PLANES, 0);
    wait_idle(LOSS_TIMEOUT);
    $display("[%0d] discard: %0d losses declared early", cycle, losses_seen - losses_before);
    if (losses_seen - losses_before != 18) begin
      fail($sformatf("discard: %0d losses declared, 18 expected", losses_seen - losses_before));
    end

    // Numbers TOTAL_LIMIT or more ahead of the expected one are outside the
    // window: each note is counted once within two sweeps and declares
    // nothing. A number just inside the window is kept and not counted.
    begin
      int outside_before;
      outside_before = outside_seen;
      losses_before = losses_seen;
      send_discard(2, 6, (next_send[flow] + TOTAL_LIMIT) % SEQ_SPACE,
                   (next_send[flow] + 2000) % SEQ_SPACE);
      repeat (2 * NUM_FLOWS + 40) @(posedge clk);
      send_discard(2, 6, (next_send[flow] + TOTAL_LIMIT - 1) % SEQ_SPACE, -1);
      repeat (2 * NUM_FLOWS + 40) @(posedge clk);
      $display("[%0d] discard: %0d notes outside the window counted", cycle,
               outside_seen - outside_before);
      if (outside_seen - outside_before != 1) begin
        fail($sformatf("discard: %0d notes counted outside the window, 1 expected",
                       outside_seen - outside_before));
      end
      if (losses_seen != losses_before) fail("discard: a note outside the window declared a loss");
      // The note inside the window is replaced by one the flow has passed
      send_discard(2, 6, (next_send[flow] + SEQ_SPACE - 1) % SEQ_SPACE, -1);
      repeat (2 * NUM_FLOWS + 40) @(posedge clk);
    end
  endtask

  // With every plane up for the timeout, a number that every plane's list has
  // passed is declared lost within two sweeps. One plane with no cell behind
  // it holds the declaration to the timeout.
  task automatic run_lists();
    int flow;
    int losses_before;
    flow = flow_of(1, 2);
    $display("[%0d] lists: lost cells passed by every plane", cycle);
    plane_up = '1;
    repeat (LOSS_TIMEOUT + 10) @(posedge clk);
    early_limit = 2 * NUM_FLOWS + 160;
    losses_before = losses_seen;
    for (int round = 0; round < 10; round++) begin
      early_ok[flow][next_send[flow]] = 1'b1;
      losses_expected++;
      send_unicast(1, 2, 0, 0, 1'b1);
      for (int sent = 0; sent < 2 * NUM_PLANES; sent++) begin
        send_unicast(1, 2, sent % NUM_PLANES, 0);
      end
      wait_idle(LOSS_TIMEOUT / 2);
    end
    if (losses_seen - losses_before != 10) begin
      fail($sformatf("lists: %0d losses declared early, 10 expected", losses_seen - losses_before));
    end
    // Plane 0 gets no later cell, so only the timeout declares the loss
    losses_expected++;
    send_unicast(1, 2, 1, 0, 1'b1);
    for (int sent = 0; sent < 2 * NUM_PLANES; sent++) begin
      send_unicast(1, 2, 1 + sent % (NUM_PLANES - 1), 0);
    end
    wait_idle(LOSS_TIMEOUT * 2);
    // A plane link that went down and came back holds the rule off again
    plane_up[2] = 1'b0;
    repeat (20) @(posedge clk);
    plane_up[2] = 1'b1;
    losses_expected++;
    send_unicast(1, 2, 0, 0, 1'b1);
    for (int sent = 0; sent < 2 * NUM_PLANES; sent++) send_unicast(1, 2, sent % NUM_PLANES, 0);
    wait_idle(LOSS_TIMEOUT * 2);
    $display("[%0d] lists: %0d losses declared", cycle, losses_seen - losses_before);
    if (losses_seen - losses_before != 12) fail("lists: declarations do not match lost cells");
    plane_up = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    void'($urandom(seed));
    cfg = '0;
    cfg.loss_timeout = TIMER_WIDTH'(LOSS_TIMEOUT);
    cfg.mcast_timeout = TIMER_WIDTH'(MCAST_TIMEOUT);
    cfg.total_limit = CREDIT_COUNT_WIDTH'(TOTAL_LIMIT);
    cfg.plane_enable = MAX_PLANES'((1 << NUM_PLANES) - 1);
    cell_valid = 1'b0;
    cell_in = '0;
    rel_ready = 1'b0;
    loss_ready = 1'b0;
    status_valid = 1'b0;
    status = '0;
    discard_valid = 1'b0;
    discard = '0;
    cut_valid = 1'b0;
    cut_in = '0;
    plane_up = '0;
    for (int id = 0; id < EGRESS_CELLS; id++) free_cells.push_back(id);
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      for (int seq = 0; seq < SEQ_SPACE; seq++) block_seen_at[flow][seq] = 0;
    end
    $display("reseq test %s, seed %0d, %0d FIs, %0d planes", test_name, seed, NUM_FI, NUM_PLANES);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    $display("[%0d] init done", cycle);

    if (test_name == "all" || test_name == "unicast") run_unicast(12000);
    if (test_name == "all" || test_name == "wrap") run_wrap();
    if (test_name == "all" || test_name == "back_to_back") run_back_to_back();
    if (test_name == "all" || test_name == "mcast") run_mcast();
    if (test_name == "all" || test_name == "mcast_cut") run_mcast_cut();
    if (test_name == "all" || test_name == "loss") run_loss();
    if (test_name == "all" || test_name == "discard") run_discard();
    if (test_name == "all" || test_name == "lists") run_lists();

    repeat (20) @(posedge clk);
    if (released == 0 && mcast_events == 0) fail("nothing was released");
    if (stale_events != stale_drops_seen) begin
      fail($sformatf("%0d stale drop events for %0d late cells dropped", stale_events,
                     stale_drops_seen));
    end
    if (loss_events != losses_seen) begin
      fail($sformatf("%0d loss events for %0d losses declared", loss_events, losses_seen));
    end
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      for (int seq = 0; seq < SEQ_SPACE; seq++) begin
        if (late_seq[flow][seq]) fail($sformatf("late cell %0d of flow %0d not seen", seq, flow));
      end
    end
    $display("[%0d] %0d unicast cells released in order, %0d multicast events, %0d errors", cycle,
             released, mcast_events, errors);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
