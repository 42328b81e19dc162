// FI session testbench

module ats_fi_session_tb #(
    parameter int NUM_FI = 4,
    parameter int NUM_PLANES = 4
);

  import ats_pkg::*;
  import ats_common_tb_pkg::tb_random;

  localparam int MAX_CYCLES = 400000;
  localparam int NODE = 1;
  localparam int PEER_NODE = 2;
  // Entry transit between the two sessions of the pair tests
  localparam int TRANSIT = 24;
  localparam int QUIET = 320;
  localparam int REFRESH = 64;
  localparam int HOLD = 2 * QUIET_TIME_RESET_VALUE;
  // A timer of n ticks ends between its length and n ticks of QUIET / 16 + 1
  // cycles, and the registered inputs and outputs add a few cycles
  localparam int TICK = QUIET / 16 + 1;
  localparam int SLACK = QUIET / 16 + 24;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  link_state_e [NUM_PLANES-1:0] link_state;
  logic [NUM_PLANES-1:0][MAX_FI-1:0] link_reachable;
  logic link_hold;
  logic entry_valid;
  logic [FI_ID_WIDTH-1:0] entry_source;
  logic entry_ack;
  logic entry_up;
  logic [1:0] other_valid;
  logic [1:0][FI_ID_WIDTH-1:0] other_source;
  logic out_valid;
  ctrl_entry_t out_entry;
  logic out_ready;
  logic [NUM_FI-1:0] session_open;
  logic credit_valid;
  logic [FI_ID_WIDTH-1:0] credit_source;
  logic credit_ready;
  logic sched_valid;
  logic [FI_ID_WIDTH-1:0] sched_dest;
  logic sched_ready;
  logic egress_valid;
  logic [FI_ID_WIDTH-1:0] egress_source;
  logic egress_ready;
  logic [NUM_PLANES-1:0] cell_valid;
  logic [NUM_PLANES-1:0][FI_ID_WIDTH-1:0] cell_source;
  logic [NUM_PLANES-1:0] cell_end_valid;
  logic [NUM_PLANES-1:0] cell_end_good;
  logic quiet_drop;
  logic flush_event;

  int errors;
  int cycle;
  tb_random rng;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle  = 0;
    errors = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle == MAX_CYCLES);
    $display("ERROR: cycle watchdog at %0d cycles", cycle);
    $fatal(1, "TEST FAILED");
  end

  task automatic fail(string text);
    errors++;
    $display("ERROR [%0d] %s", cycle, text);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  ats_fi_session #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .node_id                    (FI_ID_WIDTH'(NODE)),
      .quiet_time                 (TIMER_WIDTH'(QUIET)),
      .refresh_interval           (refresh),
      .link_state                 (link_state),
      .link_reachable             (link_reachable),
      .link_hold                  (link_hold),
      .hub_session_entry_valid    (pair_mode ? pair_dut_valid : entry_valid),
      .hub_session_entry_source   (pair_mode ? FI_ID_WIDTH'(PEER_NODE) : entry_source),
      .hub_session_entry_ack      (pair_mode ? pair_dut_ack : entry_ack),
      .hub_session_entry_up       (pair_mode ? pair_dut_up : entry_up),
      .hub_session_other_valid    (other_valid),
      .hub_session_other_source   (other_source),
      .session_hub_entry_valid    (out_valid),
      .session_hub_entry          (out_entry),
      .hub_session_entry_ready    (out_ready),
      .session_open               (session_open),
      .session_credit_flush_valid (credit_valid),
      .session_credit_flush_source(credit_source),
      .credit_session_flush_ready (credit_ready),
      .session_sched_flush_valid  (sched_valid),
      .session_sched_flush_dest   (sched_dest),
      .sched_session_flush_ready  (sched_ready),
      .session_egress_flush_valid (egress_valid),
      .session_egress_flush_source(egress_source),
      .egress_session_flush_ready (egress_ready),
      .cell_arrival_valid         (cell_valid),
      .cell_arrival_source        (cell_source),
      .cell_end_valid             (cell_end_valid),
      .cell_end_good              (cell_end_good),
      .quiet_drop                 (quiet_drop),
      .flush_event                (flush_event)
  );

  // ---------------------------------------------------------------------------
  // Second session unit for the pair tests: FI PEER_NODE, reset on its own
  // ---------------------------------------------------------------------------
  logic [TIMER_WIDTH-1:0] refresh;
  logic pair_mode;
  logic peer_rst_n;
  logic pair_dut_valid;
  logic pair_dut_ack;
  logic pair_dut_up;
  logic pair_peer_valid;
  logic pair_peer_ack;
  logic pair_peer_up;
  logic peer_out_valid;
  ctrl_entry_t peer_out_entry;
  logic [NUM_FI-1:0] peer_open;
  logic peer_flush_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic peer_link_hold;
  logic [FI_ID_WIDTH-1:0] peer_credit_source;
  logic peer_sched_valid;
  logic [FI_ID_WIDTH-1:0] peer_sched_dest;
  logic peer_egress_valid;
  logic [FI_ID_WIDTH-1:0] peer_egress_source;
  logic peer_quiet_drop;
  logic peer_flush_event;
  /* verilator lint_on UNUSEDSIGNAL */

  ats_fi_session #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_peer (
      .clk                        (clk),
      .rst_n                      (peer_rst_n),
      .node_id                    (FI_ID_WIDTH'(PEER_NODE)),
      .quiet_time                 (TIMER_WIDTH'(QUIET)),
      .refresh_interval           (refresh),
      .link_state                 (link_state),
      .link_reachable             (link_reachable),
      .link_hold                  (peer_link_hold),
      .hub_session_entry_valid    (pair_peer_valid),
      .hub_session_entry_source   (FI_ID_WIDTH'(NODE)),
      .hub_session_entry_ack      (pair_peer_ack),
      .hub_session_entry_up       (pair_peer_up),
      .hub_session_other_valid    (2'b00),
      .hub_session_other_source   ('0),
      .session_hub_entry_valid    (peer_out_valid),
      .session_hub_entry          (peer_out_entry),
      .hub_session_entry_ready    (1'b1),
      .session_open               (peer_open),
      .session_credit_flush_valid (peer_flush_valid),
      .session_credit_flush_source(peer_credit_source),
      .credit_session_flush_ready (1'b1),
      .session_sched_flush_valid  (peer_sched_valid),
      .session_sched_flush_dest   (peer_sched_dest),
      .sched_session_flush_ready  (1'b1),
      .session_egress_flush_valid (peer_egress_valid),
      .session_egress_flush_source(peer_egress_source),
      .egress_session_flush_ready (1'b1),
      .cell_arrival_valid         ('0),
      .cell_arrival_source        ('0),
      .cell_end_valid             ('0),
      .cell_end_good              ('0),
      .quiet_drop                 (peer_quiet_drop),
      .flush_event                (peer_flush_event)
  );

  // ---------------------------------------------------------------------------
  // Peer model: what each peer last received, and the flushes seen
  // ---------------------------------------------------------------------------
  int ready_percent;
  int flush_ready_percent;
  int sent_count[NUM_FI];
  int last_sent[NUM_FI];
  bit last_ack[NUM_FI];
  bit last_up[NUM_FI];
  int open_since[NUM_FI];
  int closed_at[NUM_FI];
  int egress_taken[NUM_FI];
  int sched_taken[NUM_FI];
  int credit_taken[NUM_FI];
  int egress_taken_at[NUM_FI];
  int credit_taken_at[NUM_FI];
  int sched_taken_at[NUM_FI];
  bit egress_pending;
  bit credit_pending;
  bit sched_pending;
  logic [FI_ID_WIDTH-1:0] egress_pending_source;
  logic [FI_ID_WIDTH-1:0] credit_pending_source;
  logic [FI_ID_WIDTH-1:0] sched_pending_dest;
  logic [NUM_FI-1:0] open_last;
  int quiet_drops;

  always @(posedge clk) begin
    if (!rst_n) begin
      egress_pending <= 1'b0;
      credit_pending <= 1'b0;
      sched_pending  <= 1'b0;
      open_last      <= '0;
    end else begin
      // Session entries sent
      if (out_valid && out_ready) begin
        addr_entry_t  body;
        entry_flags_t flags;
        body  = addr_entry_t'(out_entry.body);
        flags = entry_flags_t'(body.flags);
        if (out_entry.entry_type != ENTRY_STATUS || body.traffic_class != '0 || !flags.sync ||
            body.payload != '0 || int'(body.src_fi) != NODE || int'(body.dst_fi) >= NUM_FI)
          fail($sformatf("malformed session entry %h", out_entry));
        else begin
          sent_count[body.dst_fi]++;
          last_sent[body.dst_fi] = cycle;
          last_ack[body.dst_fi]  = flags.ack;
          last_up[body.dst_fi]   = flags.up;
          if (flags.up && !flags.ack) fail($sformatf("session entry with UP and no ACK %h", out_entry));
        end
      end

      // Flush handshakes: valid held until ready, the egress ahead of the
      // credit scheduler
      if (egress_pending && !egress_valid) fail("egress flush withdrawn before ready");
      if (credit_pending && !credit_valid) fail("credit flush withdrawn before ready");
      if (sched_pending && !sched_valid) fail("scheduler flush withdrawn before ready");
      if (egress_valid && egress_ready) begin
        egress_taken[egress_source]++;
        egress_taken_at[egress_source] = cycle;
      end
      if (sched_valid && sched_ready) begin
        sched_taken[sched_dest]++;
        sched_taken_at[sched_dest] = cycle;
      end
      if (credit_valid) begin
        if (egress_taken[credit_source] <= credit_taken[credit_source])
          fail($sformatf("credit flush of %0d before its egress flush", credit_source));
        if (session_open[credit_source]) fail("credit flush of a peer that is UP");
      end
      if (credit_valid && credit_ready) begin
        credit_taken[credit_source]++;
        credit_taken_at[credit_source] = cycle;
      end
      egress_pending <= egress_valid && !egress_ready;
      credit_pending <= credit_valid && !credit_ready;
      sched_pending  <= sched_valid && !sched_ready;
      if (egress_valid && egress_pending && egress_source != egress_pending_source)
        fail("egress flush changed its source before ready");
      egress_pending_source <= egress_source;
      credit_pending_source <= credit_source;
      sched_pending_dest <= sched_dest;

      // Open and close times
      for (int peer = 0; peer < NUM_FI; peer++) begin
        if (session_open[peer] && !open_last[peer]) open_since[peer] = cycle;
        if (!session_open[peer] && open_last[peer]) closed_at[peer] = cycle;
      end
      open_last <= session_open;
      quiet_drops += int'(quiet_drop);
    end
  end

  always @(negedge clk) begin
    out_ready    <= rng.range(0, 99) < ready_percent;
    egress_ready <= rng.range(0, 99) < flush_ready_percent;
    credit_ready <= rng.range(0, 99) < flush_ready_percent;
    sched_ready  <= rng.range(0, 99) < flush_ready_percent;
  end

  // Drive one session or other entry for a cycle
  task automatic send_session(int peer, bit ack, bit up = 1'b0);
    @(negedge clk);
    entry_valid  = 1'b1;
    entry_source = FI_ID_WIDTH'(peer);
    entry_ack    = ack;
    entry_up     = up;
    @(negedge clk);
    entry_valid = 1'b0;
    entry_up    = 1'b0;
  endtask

  task automatic send_other(int peer, int port);
    @(negedge clk);
    other_valid[port]  = 1'b1;
    other_source[port] = FI_ID_WIDTH'(peer);
    @(negedge clk);
    other_valid = '0;
  endtask

  task automatic wait_sent(int peer, int limit, output bit ok, output bit ack);
    int sent_before;
    sent_before = sent_count[peer];
    ok = 1'b0;
    repeat (limit) begin
      @(negedge clk);
      if (sent_count[peer] != sent_before) begin
        ok  = 1'b1;
        ack = last_ack[peer];
        return;
      end
    end
  endtask

  task automatic wait_open(int peer, bit value, int limit, output int waited);
    waited = 0;
    while (session_open[peer] != value && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    entry_valid = 1'b0;
    other_valid = '0;
    cell_valid = '0;
    cell_end_valid = '0;
    wait_cycles(3);
    for (int peer = 0; peer < NUM_FI; peer++) begin
      sent_count[peer]   = 0;
      egress_taken[peer] = 0;
      sched_taken[peer]  = 0;
      credit_taken[peer] = 0;
    end
    rst_n = 1'b1;
  endtask

  // Bring one peer UP by the full handshake from reset or a flush
  task automatic handshake(int peer);
    bit ok;
    bit ack;
    int waited;
    wait_sent(peer, QUIET + SLACK + 4 * REFRESH, ok, ack);
    if (!ok) fail($sformatf("no session entry to peer %0d", peer));
    if (ok && ack) fail($sformatf("first session entry to peer %0d carries ACK", peer));
    if (session_open[peer]) fail("session UP before the handshake");
    send_session(peer, 1'b0);
    wait_sent(peer, 2 * NUM_FI + 8, ok, ack);
    if (!ok || !ack) fail($sformatf("peer %0d not answered with ACK at once", peer));
    send_session(peer, 1'b1);
    wait_open(peer, 1'b1, 8, waited);
    if (!session_open[peer]) fail($sformatf("peer %0d not UP after an entry with ACK", peer));
    wait_sent(peer, 2 * NUM_FI + 8, ok, ack);
    if (!ok || !ack || !last_up[peer])
      fail($sformatf("entry with ACK that brought peer %0d UP not answered", peer));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Reset: links held, every peer quiet, then SYNC and UP both ways
  task automatic test_handshake();
    int first;
    bit ok;
    bit ack;
    int waited;
    $display("[%0d] reset: link hold-down and quiet time", cycle);
    do_reset();
    first = cycle;
    for (int peer = 0; peer < NUM_FI; peer++) send_other(peer, 0);
    send_session(0, 1'b1);
    wait_cycles(QUIET - 20);
    for (int peer = 0; peer < NUM_FI; peer++) begin
      if (sent_count[peer] != 0)
        fail($sformatf("session entry to %0d within the quiet time", peer));
      if (session_open[peer]) fail("session UP within the quiet time");
    end
    if (!link_hold) fail("link hold released early");

    $display("[%0d] peer 0 UP through ACK, peer 2 through another entry", cycle);
    handshake(0);
    wait_sent(2, 4 * REFRESH, ok, ack);
    if (!ok || ack) fail("peer 2 not sent a session entry without ACK");
    send_other(2, 1);
    wait_cycles(4);
    if (session_open[2]) fail("peer 2 UP on another entry before any session entry");
    send_session(2, 1'b0);
    wait_cycles(2);
    send_other(2, 1);
    wait_open(2, 1'b1, 8, waited);
    if (!session_open[2]) fail("peer 2 not UP on another entry after its session entry");

    $display("[%0d] peer 3 refreshed in SYNC, peer 1 is this FI itself", cycle);
    begin
      int count;
      count = sent_count[3];
      wait_cycles(6 * REFRESH);
      if (sent_count[3] - count < 4 || sent_count[3] - count > 7)
        fail($sformatf(
             "%0d session entries to peer 3 in %0d cycles", sent_count[3] - count, 6 * REFRESH));
    end
    handshake(1);
    handshake(3);

    $display("[%0d] late handshake entry answered in UP", cycle);
    send_session(3, 1'b1);
    wait_sent(3, 2 * NUM_FI + 8, ok, ack);
    if (!ok || !ack || !last_up[3]) fail("no answer with ACK and UP in UP");
    if (!session_open[3]) fail("late ACK entry changed the session");

    $display("[%0d] hold-down until %0d cycles after reset", cycle, HOLD);
    while (link_hold) @(negedge clk);
    if (cycle - first < HOLD || cycle - first > HOLD + 4)
      fail($sformatf("links held %0d cycles, expected %0d", cycle - first, HOLD));
    if (egress_taken[0] + sched_taken[0] + credit_taken[0] != 0) fail("flush without a trigger");
  endtask

  // A new session of the peer: ignored in the settle time, flushed after it
  task automatic test_settle();
    int up_at;
    int waited;
    bit ok;
    bit ack;
    do_reset();
    for (int peer = 0; peer < NUM_FI; peer++) handshake(peer);
    $display("[%0d] settle time: SYNC without ACK ignored, then flushes", cycle);
    up_at = open_since[2];
    while (cycle < up_at + QUIET / 2 - TICK - 4) @(negedge clk);
    send_session(2, 1'b0);
    wait_cycles(6);
    if (!session_open[2]) fail("session entry in the settle time flushed the session");
    while (cycle < up_at + QUIET / 2 + SLACK + 4) @(negedge clk);
    send_session(2, 1'b0);
    wait_open(2, 1'b0, 6, waited);
    if (session_open[2]) fail("session entry after the settle time did not flush");
    wait_cycles(200);
    if (egress_taken[2] != 1 || sched_taken[2] != 1 || credit_taken[2] != 1)
      fail($sformatf(
           "flush of peer 2 taken %0d, %0d, %0d times",
           egress_taken[2],
           sched_taken[2],
           credit_taken[2]
           ));
    for (int peer = 0; peer < NUM_FI; peer++) begin
      if (peer != 2 && (egress_taken[peer] != 0 || !session_open[peer]))
        fail($sformatf("peer %0d touched by the flush of peer 2", peer));
    end

    $display("[%0d] quiet time after the flush", cycle);
    begin
      int count;
      int done_at;
      count = sent_count[2];
      done_at = (credit_taken_at[2] > egress_taken_at[2]) ? credit_taken_at[2] : egress_taken_at[2];
      done_at = (sched_taken_at[2] > done_at) ? sched_taken_at[2] : done_at;
      wait_sent(2, QUIET + SLACK + 2 * REFRESH, ok, ack);
      if (!ok) fail("no session entry after the quiet time");
      else if (last_sent[2] - done_at < QUIET)
        fail($sformatf("session entry %0d cycles after the flush", last_sent[2] - done_at));
      else if (last_sent[2] - done_at > QUIET + SLACK + 2 * NUM_FI)
        fail($sformatf("quiet time ran %0d cycles", last_sent[2] - done_at));
      if (ack) fail("first entry of the new session carries ACK");
    end
    send_session(2, 1'b0);
    send_session(2, 1'b1);
    wait_open(2, 1'b1, 8, waited);
    if (!session_open[2]) fail("peer 2 not UP again");
    // A late ACK entry of the old handshake must not flush it, and is
    // answered after the settle time as well
    wait_cycles(QUIET);
    send_session(2, 1'b1);
    wait_sent(2, 2 * NUM_FI + 8, ok, ack);
    if (!ok || !ack || !last_up[2]) fail("entry with ACK not answered after the settle time");
    if (!session_open[2]) fail("entry with ACK flushed a settled session");
  endtask

  // An unreachable peer is reclaimed after the quiet time, and the timer
  // restarts when it is reachable again
  task automatic set_reach(int peer, bit value);
    @(negedge clk);
    for (int plane = 0; plane < NUM_PLANES; plane++) link_reachable[plane][peer] = value;
  endtask

  task automatic test_reclaim();
    int start;
    int waited;
    do_reset();
    for (int peer = 0; peer < NUM_FI; peer++) handshake(peer);

    $display("[%0d] peer 3 reachable on one plane only stays UP", cycle);
    for (int plane = 1; plane < NUM_PLANES; plane++) link_reachable[plane][3] = 1'b0;
    link_state[2] = LINK_DOWN;
    wait_cycles(2 * QUIET);
    if (!session_open[3]) fail("peer reachable on plane 0 was reclaimed");

    $display("[%0d] peer 3 out of reach for half the quiet time, back, then out for good", cycle);
    set_reach(3, 1'b0);
    wait_cycles(QUIET / 2);
    set_reach(3, 1'b1);
    wait_cycles(100);
    set_reach(3, 1'b0);
    start = cycle;
    wait_open(3, 1'b0, 2 * QUIET, waited);
    if (session_open[3]) fail("unreachable peer never reclaimed");
    else if (cycle - start < QUIET || cycle - start > QUIET + SLACK)
      fail($sformatf(
           "reclaim after %0d cycles, expected %0d to %0d", cycle - start, QUIET, QUIET + SLACK));
    else $display("[%0d] reclaimed %0d cycles after the second outage began", cycle, cycle - start);

    $display("[%0d] own links down: every peer reclaimed", cycle);
    set_reach(3, 1'b1);
    for (int plane = 0; plane < NUM_PLANES; plane++) link_state[plane] = LINK_DOWN;
    start = cycle;
    wait_cycles(QUIET + SLACK);
    for (int peer = 0; peer < NUM_FI; peer++) begin
      if (session_open[peer]) fail($sformatf("peer %0d kept UP with every link down", peer));
    end
    wait_cycles(200 + 8 * NUM_FI);
    for (int peer = 0; peer < NUM_FI; peer++) begin
      if (egress_taken[peer] != 1 || sched_taken[peer] != 1 || credit_taken[peer] != 1)
        fail($sformatf(
             "peer %0d flushed %0d, %0d, %0d times",
             peer,
             egress_taken[peer],
             sched_taken[peer],
             credit_taken[peer]
             ));
    end

    $display("[%0d] unreachable peer in SYNC is not flushed again", cycle);
    wait_cycles(2 * QUIET);
    for (int peer = 0; peer < NUM_FI; peer++) begin
      if (egress_taken[peer] != 1) fail($sformatf("peer %0d flushed outside UP", peer));
    end
    for (int plane = 0; plane < NUM_PLANES; plane++) link_state[plane] = LINK_UP;
    for (int peer = 0; peer < NUM_FI; peer++) handshake(peer);
  endtask

  // Drive one cell on every plane: beat 0, then the check at the last beat
  task automatic send_cells(bit good, bit data = 1'b1);
    @(negedge clk);
    cell_valid = {NUM_PLANES{data}};
    for (int plane = 0; plane < NUM_PLANES; plane++)
      cell_source[plane] = FI_ID_WIDTH'(plane % NUM_FI);
    @(negedge clk);
    cell_valid = '0;
    for (int plane = 0; plane < NUM_PLANES; plane++) cell_source[plane] = FI_ID_WIDTH'(rng.next());
    wait_cycles(6);
    cell_end_valid = '1;
    cell_end_good  = {NUM_PLANES{good}};
    @(negedge clk);
    cell_end_valid = '0;
    cell_end_good  = '0;
    wait_cycles(4);
  endtask

  // Checked cells from a peer without a session are counted as quiet drops
  task automatic test_quiet_drop();
    do_reset();
    $display("[%0d] cells in the quiet time are counted once checked", cycle);
    quiet_drops = 0;
    send_cells(1'b1);
    if (quiet_drops != 1)
      fail($sformatf("%0d quiet drop pulses for one cycle of cells", quiet_drops));

    $display("[%0d] cells whose check failed are not counted", cycle);
    quiet_drops = 0;
    for (int n = 0; n < 6; n++) begin
      send_cells(1'b0);
      wait_cycles(30);
    end
    if (quiet_drops != 0)
      fail($sformatf("%0d quiet drop pulses for cells whose check failed", quiet_drops));
    send_cells(1'b1, 1'b0);
    if (quiet_drops != 0) fail("quiet drop counted for a cell that is not a data cell");
    send_cells(1'b1);
    if (quiet_drops != 1)
      fail($sformatf("%0d quiet drop pulses for a good cell after the bad ones", quiet_drops));

    for (int peer = 0; peer < NUM_FI; peer++) handshake(peer);
    quiet_drops = 0;
    send_cells(1'b1);
    if (quiet_drops != 0) fail("quiet drop counted for a peer that is UP");
  endtask

  // Answers: to every handshake entry at any time, never to an answer
  task automatic test_answer();
    bit ok;
    bit ack;
    int count;
    int waited;
    do_reset();
    $display("[%0d] SYNC with ACK refreshed until an answer comes", cycle);
    wait_sent(0, QUIET + SLACK + 4 * REFRESH, ok, ack);
    if (!ok) fail("no session entry to peer 0");
    send_session(0, 1'b0);
    wait_sent(0, 2 * NUM_FI + 8, ok, ack);
    if (!ok || !ack || last_up[0]) fail("session entry not answered with SYNC and ACK");
    count = sent_count[0];
    wait_cycles(3 * REFRESH);
    if (sent_count[0] - count < 2 || !last_ack[0] || last_up[0])
      fail($sformatf("%0d entries with ACK refreshed in SYNC", sent_count[0] - count));
    send_session(0, 1'b1, 1'b1);
    wait_open(0, 1'b1, 8, waited);
    if (!session_open[0]) fail("answer did not bring peer 0 UP");
    wait_cycles(4);
    count = sent_count[0];
    wait_cycles(4 * REFRESH);
    if (sent_count[0] != count) fail("answer that brought peer 0 UP was answered");

    $display("[%0d] answer to a peer without a session entry received", cycle);
    send_session(2, 1'b1, 1'b1);
    wait_open(2, 1'b1, 8, waited);
    if (!session_open[2]) fail("answer did not bring peer 2 UP");
    wait_cycles(4);
    count = sent_count[2];
    wait_cycles(4 * REFRESH);
    if (sent_count[2] != count) fail("answer that brought peer 2 UP was answered");

    $display("[%0d] handshake entries after the settle time each answered once", cycle);
    wait_cycles(QUIET);
    for (int round = 0; round < 4; round++) begin
      count = sent_count[0];
      send_session(0, 1'b1);
      wait_sent(0, 2 * NUM_FI + 8, ok, ack);
      if (!ok || !ack || !last_up[0])
        fail($sformatf("entry with ACK %0d cycles after UP not answered", cycle - open_since[0]));
      wait_cycles(3 * REFRESH + 37 * round);
      if (sent_count[0] != count + 1)
        fail($sformatf("%0d answers to one entry with ACK", sent_count[0] - count));
    end
    if (!session_open[0]) fail("entries with ACK changed the session");

    $display("[%0d] an answer to an UP session is not answered", cycle);
    count = sent_count[0];
    send_session(0, 1'b1, 1'b1);
    wait_cycles(4 * REFRESH);
    if (sent_count[0] != count) fail("answer answered in UP");
    if (!session_open[0]) fail("answer changed the session");
    if (egress_taken[0] + egress_taken[2] != 0) fail("flush without a trigger");
  endtask

  // ---------------------------------------------------------------------------
  // Pair tests: this FI and FI PEER_NODE exchange their session entries with
  // a transit of TRANSIT cycles. The peer's links come UP only after it has
  // left its quiet time, just before an entry of this FI reaches it, so its
  // first SYNC is lost. This FI's entries can be lost for a time after it
  // comes UP.
  // ---------------------------------------------------------------------------
  typedef struct {
    int at;
    bit ack;
    bit up;
  } transit_t;

  transit_t to_peer[$];
  transit_t to_dut[$];
  int drop_window;
  int loss_percent;
  tb_random loss_rng;
  int pair_lost;
  int lost_at_first_up;
  int peer_pair_sent;
  int dut_pair_sent;
  int dut_pair_lost;
  int peer_up_at;
  int dut_up_at;
  bit peer_link_up;
  logic dut_sent_q;
  logic peer_sent_q;
  entry_flags_t dut_flags_q;
  entry_flags_t peer_flags_q;

  always @(posedge clk) begin
    addr_entry_t dut_body;
    addr_entry_t peer_body;
    dut_body = addr_entry_t'(out_entry.body);
    peer_body = addr_entry_t'(peer_out_entry.body);
    dut_sent_q <= pair_mode && out_valid && out_ready && int'(dut_body.dst_fi) == PEER_NODE;
    dut_flags_q <= entry_flags_t'(dut_body.flags);
    peer_sent_q <= pair_mode && peer_rst_n && peer_out_valid && int'(peer_body.dst_fi) == NODE;
    peer_flags_q <= entry_flags_t'(peer_body.flags);
  end

  always @(negedge clk) begin
    pair_dut_valid  = 1'b0;
    pair_peer_valid = 1'b0;
    if (!pair_mode || !peer_rst_n) begin
      to_peer.delete();
      to_dut.delete();
      peer_pair_sent = 0;
      dut_pair_sent = 0;
      dut_pair_lost = 0;
      pair_lost = 0;
      lost_at_first_up = 0;
      peer_up_at = -1;
      dut_up_at = -1;
      peer_link_up = 1'b0;
    end else begin
      if (dut_up_at < 0 && peer_up_at < 0 && (session_open[PEER_NODE] || peer_open[NODE]))
        lost_at_first_up = pair_lost;
      if (session_open[PEER_NODE] && dut_up_at < 0) dut_up_at = cycle;
      if (dut_sent_q) begin
        dut_pair_sent++;
        if (dut_up_at >= 0 && cycle - dut_up_at <= drop_window) begin
          dut_pair_lost++;
          pair_lost++;
        end else if (loss_percent != 0 && loss_rng.range(0, 99) < loss_percent) begin
          pair_lost++;
        end else begin
          to_peer.push_back('{cycle + TRANSIT, dut_flags_q.ack, dut_flags_q.up});
        end
      end
      if (peer_sent_q) begin
        peer_pair_sent++;
        if (!peer_link_up) begin
        end else if (loss_percent != 0 && loss_rng.range(0, 99) < loss_percent) begin
          pair_lost++;
        end else begin
          to_dut.push_back('{cycle + TRANSIT, peer_flags_q.ack, peer_flags_q.up});
        end
      end
      if (to_peer.size() != 0 && to_peer[0].at <= cycle) begin
        if (peer_pair_sent != 0) peer_link_up = 1'b1;
        pair_peer_valid = peer_link_up;
        pair_peer_ack   = to_peer[0].ack;
        pair_peer_up    = to_peer[0].up;
        void'(to_peer.pop_front());
      end
      if (to_dut.size() != 0 && to_dut[0].at <= cycle) begin
        pair_dut_valid = 1'b1;
        pair_dut_ack   = to_dut[0].ack;
        pair_dut_up    = to_dut[0].up;
        void'(to_dut.pop_front());
      end
      if (peer_open[NODE] && peer_up_at < 0) peer_up_at = cycle;
    end
  end

  // One pair run: the peer is reset offset cycles after this FI's quiet time
  task automatic pair_round(int offset, int window);
    int dut_up;
    int limit;
    int quiet_from;
    int dut_sent;
    int peer_sent;
    drop_window = window;
    pair_mode = 1'b1;
    peer_rst_n = 1'b0;
    do_reset();
    wait_cycles(QUIET + SLACK + offset);
    peer_rst_n = 1'b1;
    wait_cycles(QUIET);
    while (dut_up_at < 0 && cycle < MAX_CYCLES - 10000) @(negedge clk);
    dut_up = dut_up_at;
    limit = dut_up + window + int'(refresh) + 1 + 2 * TRANSIT + 2 * NUM_FI + 16;
    while (peer_up_at < 0 && cycle < limit + 8 * int'(refresh)) @(negedge clk);
    if (peer_up_at < 0)
      fail($sformatf(
           "offset %0d: FI %0d still in SYNC %0d cycles after FI %0d came UP (%0d entries lost)",
           offset, PEER_NODE, cycle - dut_up, NODE, dut_pair_lost));
    else if (peer_up_at > limit)
      fail($sformatf("offset %0d: FI %0d UP %0d cycles after FI %0d, bound %0d", offset,
                     PEER_NODE, peer_up_at - dut_up, NODE, limit - dut_up));
    else
      $display("[%0d] offset %0d: FI %0d UP at %0d, FI %0d %0d cycles later, %0d entries lost",
               cycle, offset, NODE, dut_up, PEER_NODE, peer_up_at - dut_up, dut_pair_lost);

    // Both UP: no entry of the pair once the last answers have landed
    if (peer_up_at >= 0) begin
      quiet_from = peer_up_at + 2 * TRANSIT + 2 * NUM_FI + 8;
      while (cycle < quiet_from) @(negedge clk);
      dut_sent  = dut_pair_sent;
      peer_sent = peer_pair_sent;
      wait_cycles(8 * (int'(refresh) + 1));
      if (dut_pair_sent != dut_sent || peer_pair_sent != peer_sent)
        fail($sformatf("offset %0d: %0d and %0d session entries between two UP sessions", offset,
                       dut_pair_sent - dut_sent, peer_pair_sent - peer_sent));
      if (!session_open[PEER_NODE] || !peer_open[NODE]) fail("pair session left UP");
    end
    pair_mode = 1'b0;
  endtask

  // One pair run with random losses both ways. Whichever session comes UP
  // first, the other must follow within REFRESH and two transits, plus
  // REFRESH for each entry of the pair lost since.
  task automatic pair_random_round(int offset);
    int first_up;
    int second_up;
    int limit;
    int quiet_from;
    int dut_sent;
    int peer_sent;
    drop_window = -1;
    pair_mode = 1'b1;
    peer_rst_n = 1'b0;
    do_reset();
    wait_cycles(QUIET + SLACK + offset);
    peer_rst_n = 1'b1;
    wait_cycles(QUIET);
    while (dut_up_at < 0 && peer_up_at < 0 && cycle < MAX_CYCLES - 20000) @(negedge clk);
    first_up = (dut_up_at >= 0) ? dut_up_at : peer_up_at;
    if (first_up < 0) begin
      fail($sformatf("offset %0d: neither session UP", offset));
    end else begin
      second_up = -1;
      forever begin
        limit = first_up + (int'(refresh) + 1) * (1 + pair_lost - lost_at_first_up) + 2 * TRANSIT +
            2 * NUM_FI + 16;
        if (dut_up_at >= 0 && peer_up_at >= 0) begin
          second_up = (dut_up_at > peer_up_at) ? dut_up_at : peer_up_at;
          break;
        end
        if (cycle > limit) break;
        @(negedge clk);
      end
      if (second_up < 0 || second_up > limit)
        fail($sformatf("offset %0d: one session UP at %0d, the other not by %0d (%0d entries lost since)",
                       offset, first_up, limit, pair_lost - lost_at_first_up));
      else
        $display("[%0d] offset %0d: UP at %0d and %0d cycles later, %0d entries lost in all, %0d after the first",
                 cycle, offset, first_up, second_up - first_up, pair_lost,
                 pair_lost - lost_at_first_up);
    end

    // Both UP: no entry of the pair once the last answers have landed
    if (second_up >= 0) begin
      quiet_from = second_up + 2 * TRANSIT + 2 * NUM_FI + 8;
      while (cycle < quiet_from) @(negedge clk);
      dut_sent  = dut_pair_sent;
      peer_sent = peer_pair_sent;
      wait_cycles(8 * (int'(refresh) + 1));
      if (dut_pair_sent != dut_sent || peer_pair_sent != peer_sent)
        fail($sformatf("offset %0d: %0d and %0d session entries between two UP sessions", offset,
                       dut_pair_sent - dut_sent, peer_pair_sent - peer_sent));
      if (!session_open[PEER_NODE] || !peer_open[NODE]) fail("pair session left UP");
    end
    pair_mode = 1'b0;
  endtask

  // Random losses of a third of the entries both ways, at two refresh intervals
  task automatic test_pair_random_loss();
    loss_percent = 33;
    for (int round = 0; round < 16; round++) begin
      refresh = TIMER_WIDTH'((round % 2 == 0) ? REFRESH : 4 * REFRESH);
      $display("[%0d] random losses, REFRESH %0d, peer reset %0d cycles late", cycle, refresh,
               13 * round);
      pair_random_round(13 * round);
    end
    loss_percent = 0;
  endtask

  // Case A: this FI's answers in its settle time are all lost
  task automatic test_pair_lost_answer();
    refresh = TIMER_WIDTH'(REFRESH);
    for (int round = 0; round < 8; round++) begin
      $display("[%0d] lost answers, peer reset %0d cycles late", cycle, round * (REFRESH + 1) / 8);
      pair_round(round * (REFRESH + 1) / 8, QUIET / 2 + SLACK);
    end
  endtask

  // Case B: nothing lost after the first entry, REFRESH above the settle time.
  // Step the peer's refresh phase by 16 cycles, finer than the range of
  // phases in which the peer's next refresh lands after the settle time.
  task automatic test_pair_slow_refresh();
    refresh = TIMER_WIDTH'(4 * REFRESH);
    for (int round = 0; round < 16; round++) begin
      $display("[%0d] REFRESH %0d, peer reset %0d cycles late", cycle, 4 * REFRESH, 16 * round);
      pair_round(16 * round, 0);
    end
  endtask

  // Random stimulus with a reset in mid-operation
  task automatic test_random();
    do_reset();
    for (int peer = 0; peer < NUM_FI; peer++) handshake(peer);
    $display("[%0d] random session entries, outages and flush readiness", cycle);
    ready_percent = 60;
    flush_ready_percent = 30;
    for (int round = 0; round < 400; round++) begin
      int peer;
      peer = rng.range(0, NUM_FI - 1);
      case (rng.range(
          0, 5
      ))
        0: send_session(peer, 1'b0);
        1: send_session(peer, 1'b1);
        2: send_other(peer, rng.range(0, 1));
        3: set_reach(peer, rng.range(0, 3) != 0);
        default: wait_cycles(rng.range(1, 40));
      endcase
      if (round == 250) begin
        $display("[%0d] reset in mid-operation", cycle);
        do_reset();
        wait_cycles(1);
        if (session_open != '0) fail("a session is UP right after reset");
      end
    end
    for (int peer = 0; peer < NUM_FI; peer++) set_reach(peer, 1'b1);
    wait_cycles(4 * QUIET);
    for (int peer = 0; peer < NUM_FI; peer++) begin
      int waited;
      if (!session_open[peer]) send_session(peer, 1'b1);
      wait_open(peer, 1'b1, 8, waited);
      if (!session_open[peer]) fail($sformatf("peer %0d not UP at the end", peer));
    end
    begin
      int flushes;
      flushes = 0;
      for (int peer = 0; peer < NUM_FI; peer++) flushes += credit_taken[peer];
      $display("[%0d] %0d flushes since the reset", cycle, flushes);
      if (flushes == 0) fail("no flush after the reset");
    end
    for (int peer = 0; peer < NUM_FI; peer++) begin
      if (egress_taken[peer] != credit_taken[peer] || egress_taken[peer] != sched_taken[peer])
        fail($sformatf(
             "peer %0d: flushes %0d, %0d, %0d not paired",
             peer,
             egress_taken[peer],
             sched_taken[peer],
             credit_taken[peer]
             ));
    end
  endtask

  initial begin
    int unsigned seed;
    seed = ats_common_tb_pkg::plusarg_seed(1);
    rng  = new(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "handshake";
    ready_percent = 100;
    flush_ready_percent = 50;
    entry_valid = 1'b0;
    entry_source = '0;
    entry_ack = 1'b0;
    entry_up = 1'b0;
    refresh = TIMER_WIDTH'(REFRESH);
    pair_mode = 1'b0;
    peer_rst_n = 1'b0;
    pair_dut_ack = 1'b0;
    pair_dut_up = 1'b0;
    pair_peer_ack = 1'b0;
    pair_peer_up = 1'b0;
    drop_window = 0;
    loss_percent = 0;
    loss_rng = new(seed + 1000);
    other_valid = '0;
    other_source = '0;
    cell_valid = '0;
    cell_source = '0;
    cell_end_valid = '0;
    cell_end_good = '0;
    quiet_drops = 0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      link_state[plane] = LINK_UP;
      link_reachable[plane] = '1;
    end
    for (int peer = 0; peer < NUM_FI; peer++) begin
      open_since[peer] = 0;
      closed_at[peer] = 0;
      last_sent[peer] = 0;
      last_ack[peer] = 1'b0;
      last_up[peer] = 1'b0;
      egress_taken_at[peer] = 0;
      credit_taken_at[peer] = 0;
      sched_taken_at[peer] = 0;
    end
    $display("ats_fi_session_tb: %0d FIs, %0d planes, test %s, seed %0d", NUM_FI, NUM_PLANES,
             test_name, seed);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    case (test_name)
      "handshake": test_handshake();
      "settle": test_settle();
      "reclaim": test_reclaim();
      "quiet_drop": test_quiet_drop();
      "answer": test_answer();
      "pair_lost_answer": test_pair_lost_answer();
      "pair_slow_refresh": test_pair_slow_refresh();
      "pair_random_loss": test_pair_random_loss();
      "random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors != 0) begin
      $display("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
