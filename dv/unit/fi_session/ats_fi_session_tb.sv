// FI session testbench

module ats_fi_session_tb #(
    parameter int NUM_FI = 4,
    parameter int NUM_PLANES = 4
);

  import ats_pkg::*;
  import ats_common_tb_pkg::tb_random;

  localparam int MAX_CYCLES = 400000;
  localparam int NODE = 1;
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
      .refresh_interval           (TIMER_WIDTH'(REFRESH)),
      .link_state                 (link_state),
      .link_reachable             (link_reachable),
      .link_hold                  (link_hold),
      .hub_session_entry_valid    (entry_valid),
      .hub_session_entry_source   (entry_source),
      .hub_session_entry_ack      (entry_ack),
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
      .quiet_drop                 (quiet_drop),
      .flush_event                (flush_event)
  );

  // ---------------------------------------------------------------------------
  // Peer model: what each peer last received, and the flushes seen
  // ---------------------------------------------------------------------------
  int ready_percent;
  int flush_ready_percent;
  int sent_count[NUM_FI];
  int last_sent[NUM_FI];
  bit last_ack[NUM_FI];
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
  task automatic send_session(int peer, bit ack);
    @(negedge clk);
    entry_valid  = 1'b1;
    entry_source = FI_ID_WIDTH'(peer);
    entry_ack    = ack;
    @(negedge clk);
    entry_valid = 1'b0;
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
    if (!ok || !ack) fail("no answer with ACK in UP");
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
    // A late ACK entry of the old handshake must not flush it, and is not
    // answered once the settle time is over
    wait_cycles(QUIET);
    send_session(2, 1'b1);
    wait_sent(2, 2 * NUM_FI + 8, ok, ack);
    if (ok) fail("entry with ACK answered after the settle time");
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

  // Cells from a peer without a session are counted as quiet drops
  task automatic test_quiet_drop();
    do_reset();
    $display("[%0d] cells in the quiet time are counted", cycle);
    quiet_drops = 0;
    @(negedge clk);
    cell_valid = '1;
    for (int plane = 0; plane < NUM_PLANES; plane++) cell_source[plane] = FI_ID_WIDTH'(plane);
    @(negedge clk);
    cell_valid = '0;
    wait_cycles(4);
    if (quiet_drops != 1)
      fail($sformatf("%0d quiet drop pulses for one cycle of cells", quiet_drops));
    for (int peer = 0; peer < NUM_FI; peer++) handshake(peer);
    quiet_drops = 0;
    @(negedge clk);
    cell_valid = '1;
    @(negedge clk);
    cell_valid = '0;
    wait_cycles(4);
    if (quiet_drops != 0) fail("quiet drop counted for a peer that is UP");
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
    other_valid = '0;
    other_source = '0;
    cell_valid = '0;
    cell_source = '0;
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
