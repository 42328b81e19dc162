// FI entry hub testbench

module ats_fi_entry_tb #(
    parameter int NUM_PLANES = 4,
    parameter int NUM_FI = 4
);

  import ats_pkg::*;
  import ats_common_tb_pkg::tb_random;

  localparam int MAX_CYCLES = 200000;
  localparam int NODE = 2;
  localparam int DST_FI_LSB = ENTRY_BODY_WIDTH - FI_ID_WIDTH;
  localparam int SOURCE_SCHED = 0;
  localparam int SOURCE_CREDIT = 1;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  logic [NUM_PLANES-1:0] rx_entry_valid;
  ctrl_entry_t [NUM_PLANES-1:0] rx_entry;
  logic hub_sched_entry_valid;
  ctrl_entry_t hub_sched_entry;
  logic hub_credit_entry_valid;
  ctrl_entry_t hub_credit_entry;
  logic [NUM_PLANES-1:0] event_foreign;
  logic [NUM_PLANES-1:0] event_overflow;

  logic sched_hub_entry_valid;
  ctrl_entry_t sched_hub_entry;
  logic hub_sched_entry_ready;
  logic credit_hub_entry_valid;
  ctrl_entry_t credit_hub_entry;
  logic hub_credit_entry_ready;
  link_state_e [NUM_PLANES-1:0] link_state;
  logic [NUM_PLANES-1:0][MAX_FI-1:0] link_reachable;
  logic [NUM_PLANES-1:0] tx_entry_ready;
  logic [NUM_PLANES-1:0] tx_entry_valid;
  ctrl_entry_t [NUM_PLANES-1:0] tx_entry;
  logic event_no_plane;

  int errors;
  int cycle;
  tb_random rng;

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

  ats_fi_entry_rx #(
      .NUM_PLANES(NUM_PLANES)
  ) u_rx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .node_id               (FI_ID_WIDTH'(NODE)),
      .rx_entry_valid        (rx_entry_valid),
      .rx_entry              (rx_entry),
      .hub_sched_entry_valid (hub_sched_entry_valid),
      .hub_sched_entry       (hub_sched_entry),
      .hub_credit_entry_valid(hub_credit_entry_valid),
      .hub_credit_entry      (hub_credit_entry),
      .event_foreign         (event_foreign),
      .event_overflow        (event_overflow)
  );

  ats_fi_entry_tx #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_tx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_hub_entry_valid (sched_hub_entry_valid),
      .sched_hub_entry       (sched_hub_entry),
      .hub_sched_entry_ready (hub_sched_entry_ready),
      .credit_hub_entry_valid(credit_hub_entry_valid),
      .credit_hub_entry      (credit_hub_entry),
      .hub_credit_entry_ready(hub_credit_entry_ready),
      .link_state            (link_state),
      .link_reachable        (link_reachable),
      .tx_entry_ready        (tx_entry_ready),
      .tx_entry_valid        (tx_entry_valid),
      .tx_entry              (tx_entry),
      .event_no_plane        (event_no_plane)
  );

  function automatic ctrl_entry_t make_entry(entry_type_e kind, int dst, int tag, int serial);
    addr_entry_t body;
    body = '0;
    body.dst_fi = FI_ID_WIDTH'(dst);
    body.src_fi = FI_ID_WIDTH'(tag);
    body.payload = ENTRY_PAYLOAD_WIDTH'(serial);
    return '{entry_type: kind, body: body};
  endfunction

  function automatic int entry_tag(ctrl_entry_t e);
    addr_entry_t body;
    body = addr_entry_t'(e.body);
    return int'(body.src_fi);
  endfunction

  function automatic int entry_dst(ctrl_entry_t e);
    return int'(e.body[DST_FI_LSB+:FI_ID_WIDTH]);
  endfunction

  // ---------------------------------------------------------------------------
  // Receive side: model of what each plane should deliver
  // ---------------------------------------------------------------------------
  int rx_rate;
  int rx_mine_percent;
  bit rx_grant_only;
  ctrl_entry_t rx_expect_sched[NUM_PLANES][$];
  ctrl_entry_t rx_expect_credit[NUM_PLANES][$];
  bit rx_last_valid[NUM_PLANES];
  bit rx_last_mine[NUM_PLANES];
  bit rx_last_sched[NUM_PLANES];
  int rx_serial;
  int rx_offered;
  int rx_delivered_sched[NUM_PLANES];
  int rx_delivered_credit;
  int rx_foreign;
  int rx_overflow;

  always @(negedge clk) begin
    if (!rst_n) begin
      rx_entry_valid = '0;
      for (int p = 0; p < NUM_PLANES; p++) rx_last_valid[p] = 1'b0;
    end else begin
      // Drops reported for the entries of the last cycle
      for (int p = 0; p < NUM_PLANES; p++) begin
        bit foreign_expected;
        foreign_expected = rx_last_valid[p] && !rx_last_mine[p];
        if (event_foreign[p] != foreign_expected) begin
          fail($sformatf(
               "plane %0d: event_foreign %b, expected %b", p, event_foreign[p], foreign_expected));
        end
        rx_foreign += int'(event_foreign[p]);
        if (event_overflow[p]) begin
          rx_overflow++;
          if (!(rx_last_valid[p] && rx_last_mine[p])) begin
            fail($sformatf("plane %0d: overflow without an entry", p));
          end else if (rx_last_sched[p]) begin
            void'(rx_expect_sched[p].pop_back());
          end else begin
            void'(rx_expect_credit[p].pop_back());
          end
        end
      end

      // Outputs must be the oldest entry of their plane
      if (hub_sched_entry_valid) begin
        int p;
        p = entry_tag(hub_sched_entry);
        if (p >= NUM_PLANES || rx_expect_sched[p].size() == 0 ||
            rx_expect_sched[p][0] != hub_sched_entry) begin
          fail($sformatf("unexpected grant %h", hub_sched_entry));
        end else begin
          void'(rx_expect_sched[p].pop_front());
          rx_delivered_sched[p]++;
        end
      end
      if (hub_credit_entry_valid) begin
        int p;
        p = entry_tag(hub_credit_entry);
        if (p >= NUM_PLANES || rx_expect_credit[p].size() == 0 ||
            rx_expect_credit[p][0] != hub_credit_entry) begin
          fail($sformatf("unexpected credit entry %h", hub_credit_entry));
        end else begin
          void'(rx_expect_credit[p].pop_front());
          rx_delivered_credit++;
        end
      end

      // New entries
      for (int p = 0; p < NUM_PLANES; p++) begin
        rx_entry_valid[p] = (rng.range(0, 99) < rx_rate);
        rx_last_valid[p] = rx_entry_valid[p];
        rx_last_mine[p] = 1'b0;
        rx_last_sched[p] = 1'b0;
        rx_entry[p] = '0;
        if (rx_entry_valid[p]) begin
          entry_type_e kind;
          int dst;
          int pick;
          pick = rng.range(0, 6);
          kind = (rx_grant_only || pick == 0) ? ENTRY_GRANT :
              (pick == 1) ? ENTRY_REQUEST : (pick == 2) ? ENTRY_STATUS :
              (pick == 3) ? ENTRY_DISCARD : (pick == 4) ? ENTRY_HELLO :
              (pick == 5) ? entry_type_e'(4'd12) : ENTRY_GRANT;
          dst = (rng.range(0, 99) < rx_mine_percent) ? NODE : NODE + 1 + rng.range(0, 60);
          rx_entry[p] = make_entry(kind, dst, p, rx_serial++);
          rx_offered++;
          if (dst == NODE && kind == ENTRY_GRANT) begin
            rx_last_mine[p]  = 1'b1;
            rx_last_sched[p] = 1'b1;
            rx_expect_sched[p].push_back(rx_entry[p]);
          end else if (dst == NODE && kind inside {ENTRY_REQUEST, ENTRY_STATUS, ENTRY_DISCARD}) begin
            rx_last_mine[p] = 1'b1;
            rx_expect_credit[p].push_back(rx_entry[p]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit side
  // ---------------------------------------------------------------------------
  int tx_rate[2];
  int tx_dst_limit;
  int tx_ready_percent;
  ctrl_entry_t tx_expect[2][$];
  bit tx_routable[2][$];
  bit tx_hold[2];
  ctrl_entry_t tx_entry_held[2];
  int tx_serial;
  int tx_sent[2];
  int tx_dropped_seen;
  int tx_no_plane_events;
  int tx_plane_count[NUM_PLANES];
  int tx_plane_order[$];

  function automatic bit routable(int dst);
    if (dst >= NUM_FI) return 1'b0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (link_state[p] == LINK_UP && link_reachable[p][dst]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Outputs depend on the plane readiness driven at the falling edge, so they
  // are sampled at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      tx_no_plane_events += int'(event_no_plane);

      // Outputs: the oldest routable entry of their source, the others dropped
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (tx_entry_valid[p]) begin
          int s;
          s = entry_tag(tx_entry[p]);
          tx_plane_count[p]++;
          tx_plane_order.push_back(p);
          while (tx_expect[s].size() > 0 && tx_expect[s][0] != tx_entry[p]) begin
            if (tx_routable[s][0])
              fail($sformatf("routable entry %h was dropped", tx_expect[s][0]));
            tx_dropped_seen++;
            void'(tx_expect[s].pop_front());
            void'(tx_routable[s].pop_front());
          end
          if (tx_expect[s].size() == 0) begin
            fail($sformatf("unexpected entry %h on plane %0d", tx_entry[p], p));
          end else begin
            if (!tx_routable[s][0]) fail($sformatf("unroutable entry %h was sent", tx_entry[p]));
            void'(tx_expect[s].pop_front());
            void'(tx_routable[s].pop_front());
            tx_sent[s]++;
          end
        end
      end

    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      tx_hold[0] = 1'b0;
      tx_hold[1] = 1'b0;
      sched_hub_entry_valid = 1'b0;
      credit_hub_entry_valid = 1'b0;
      tx_entry_ready = '0;
    end else begin
      // Plane readiness
      for (int p = 0; p < NUM_PLANES; p++)
      tx_entry_ready[p] = (rng.range(0, 99) < tx_ready_percent);

      // Sources hold an entry until it is taken
      for (int s = 0; s < 2; s++) begin
        if (!tx_hold[s] && rng.range(0, 99) < tx_rate[s]) begin
          int dst;
          dst = rng.range(0, tx_dst_limit - 1);
          tx_entry_held[s] =
              make_entry((s == SOURCE_SCHED) ? ENTRY_REQUEST : ENTRY_GRANT, dst, s, tx_serial++);
          tx_hold[s] = 1'b1;
        end
      end
      sched_hub_entry_valid = tx_hold[SOURCE_SCHED];
      sched_hub_entry = tx_entry_held[SOURCE_SCHED];
      credit_hub_entry_valid = tx_hold[SOURCE_CREDIT];
      credit_hub_entry = tx_entry_held[SOURCE_CREDIT];
      if (tx_hold[SOURCE_SCHED] && hub_sched_entry_ready) begin
        tx_expect[SOURCE_SCHED].push_back(tx_entry_held[SOURCE_SCHED]);
        tx_routable[SOURCE_SCHED].push_back(routable(entry_dst(tx_entry_held[SOURCE_SCHED])));
        tx_hold[SOURCE_SCHED] = 1'b0;
      end
      if (tx_hold[SOURCE_CREDIT] && hub_credit_entry_ready) begin
        tx_expect[SOURCE_CREDIT].push_back(tx_entry_held[SOURCE_CREDIT]);
        tx_routable[SOURCE_CREDIT].push_back(routable(entry_dst(tx_entry_held[SOURCE_CREDIT])));
        tx_hold[SOURCE_CREDIT] = 1'b0;
      end
    end
  end

  // Settle the transmit side and account for trailing drops
  task automatic tx_drain();
    tx_rate[0] = 0;
    tx_rate[1] = 0;
    tx_ready_percent = 100;
    wait_cycles(20);
    for (int s = 0; s < 2; s++) begin
      while (tx_expect[s].size() > 0) begin
        if (tx_routable[s][0]) fail($sformatf("routable entry %h never sent", tx_expect[s][0]));
        tx_dropped_seen++;
        void'(tx_expect[s].pop_front());
        void'(tx_routable[s].pop_front());
      end
    end
    if (tx_no_plane_events != tx_dropped_seen) begin
      fail($sformatf("%0d drop events for %0d dropped entries", tx_no_plane_events, tx_dropped_seen
           ));
    end
  endtask

  task automatic set_planes(int up_percent, int reach_percent);
    for (int p = 0; p < NUM_PLANES; p++) begin
      link_state[p] = (rng.range(0, 99) < up_percent) ?
          LINK_UP : (rng.range(0, 1) == 0) ? LINK_TRAINING : LINK_DOWN;
      for (int f = 0; f < MAX_FI; f++) link_reachable[p][f] = (rng.range(0, 99) < reach_percent);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_rx();
    int counts_min;
    int counts_max;
    $display("[%0d] receive: random types, destinations and rates", cycle);
    rx_rate = 30;
    rx_mine_percent = 70;
    wait_cycles(3000);
    rx_rate = 0;
    wait_cycles(40);
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (rx_expect_sched[p].size() + rx_expect_credit[p].size() != 0) begin
        fail($sformatf("plane %0d: entries never delivered", p));
      end
    end
    $display("[%0d] %0d offered, %0d foreign, %0d overflow drops", cycle, rx_offered, rx_foreign,
             rx_overflow);
    if (rx_foreign == 0) fail("no foreign entries seen");

    $display("[%0d] receive: every plane sends grants every cycle", cycle);
    for (int p = 0; p < NUM_PLANES; p++) rx_delivered_sched[p] = 0;
    rx_rate = 100;
    rx_mine_percent = 100;
    rx_grant_only = 1'b1;
    wait_cycles(400 * NUM_PLANES);
    rx_rate = 0;
    wait_cycles(40);
    counts_min = rx_delivered_sched[0];
    counts_max = rx_delivered_sched[0];
    for (int p = 1; p < NUM_PLANES; p++) begin
      counts_min = (rx_delivered_sched[p] < counts_min) ? rx_delivered_sched[p] : counts_min;
      counts_max = (rx_delivered_sched[p] > counts_max) ? rx_delivered_sched[p] : counts_max;
    end
    $display("[%0d] grants per plane between %0d and %0d, %0d overflow drops", cycle, counts_min,
             counts_max, rx_overflow);
    if (counts_max - counts_min > 1) fail("round robin over the planes is not fair");
    if (counts_min < 390) fail("the grant output did not run at one per cycle");
    if (rx_overflow == 0) fail("no overflow drops under saturation");
    rx_grant_only = 1'b0;
  endtask

  task automatic test_tx();
    int sent_base[2];
    $display("[%0d] transmit: all planes open, round robin", cycle);
    for (int p = 0; p < NUM_PLANES; p++) begin
      link_state[p] = LINK_UP;
      link_reachable[p] = '1;
    end
    tx_ready_percent = 100;
    tx_dst_limit = NUM_FI;
    tx_rate[SOURCE_SCHED] = 100;
    tx_rate[SOURCE_CREDIT] = 100;
    wait_cycles(10);
    tx_plane_order.delete();
    sent_base[0] = tx_sent[0];
    sent_base[1] = tx_sent[1];
    wait_cycles(400);
    for (int i = 1; i < tx_plane_order.size(); i++) begin
      if (tx_plane_order[i] != (tx_plane_order[i-1] + 1) % NUM_PLANES) begin
        fail($sformatf("plane order %0d after %0d", tx_plane_order[i], tx_plane_order[i-1]));
        break;
      end
    end
    if (tx_plane_order.size() < 390) fail("transmit side below one entry per cycle");
    // While both wait, the credit scheduler takes every third turn
    if ((tx_sent[0] - sent_base[0]) - 2 * (tx_sent[1] - sent_base[1]) > 2 ||
        2 * (tx_sent[1] - sent_base[1]) - (tx_sent[0] - sent_base[0]) > 2) begin
      fail($sformatf(
           "sources not served two to one: %0d and %0d",
           tx_sent[0] - sent_base[0],
           tx_sent[1] - sent_base[1]
           ));
    end
    $display("[%0d] %0d scheduler and %0d credit entries in 400 cycles", cycle,
             tx_sent[0] - sent_base[0], tx_sent[1] - sent_base[1]);
    tx_drain();

    $display("[%0d] transmit: planes down, unreachable and busy", cycle);
    for (int round = 0; round < 40; round++) begin
      set_planes(60, 40);
      if (round % 5 == 0) begin
        for (int p = 0; p < NUM_PLANES; p++) link_state[p] = LINK_DOWN;
      end
      tx_ready_percent = 50;
      tx_dst_limit = (NUM_FI < MAX_FI) ? NUM_FI + 2 : MAX_FI;
      tx_rate[SOURCE_SCHED] = 60;
      tx_rate[SOURCE_CREDIT] = 40;
      wait_cycles(100);
      tx_drain();
    end
    $display("[%0d] %0d entries sent, %0d dropped for want of a plane", cycle,
             tx_sent[0] + tx_sent[1], tx_dropped_seen);
    if (tx_dropped_seen == 0) fail("no entry was dropped");

    $display("[%0d] transmit: backpressure holds entries", cycle);
    for (int p = 0; p < NUM_PLANES; p++) begin
      link_state[p] = LINK_UP;
      link_reachable[p] = '1;
    end
    tx_dst_limit = NUM_FI;
    tx_rate[SOURCE_SCHED] = 100;
    tx_rate[SOURCE_CREDIT] = 100;
    tx_ready_percent = 0;
    wait_cycles(50);
    if (hub_sched_entry_ready || hub_credit_entry_ready)
      fail("hub ready while every plane is busy");
    tx_drain();
  endtask

  initial begin
    int unsigned seed;
    seed = ats_common_tb_pkg::plusarg_seed(1);
    rng = new(seed);
    rx_rate = 0;
    rx_mine_percent = 0;
    rx_grant_only = 1'b0;
    rx_serial = 0;
    rx_offered = 0;
    rx_delivered_credit = 0;
    rx_foreign = 0;
    rx_overflow = 0;
    tx_rate[0] = 0;
    tx_rate[1] = 0;
    tx_dst_limit = NUM_FI;
    tx_ready_percent = 100;
    tx_serial = 0;
    tx_sent[0] = 0;
    tx_sent[1] = 0;
    tx_dropped_seen = 0;
    tx_no_plane_events = 0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      tx_plane_count[p] = 0;
      rx_delivered_sched[p] = 0;
      link_state[p] = LINK_DOWN;
      link_reachable[p] = '0;
    end
    $display("ats_fi_entry_tb: %0d planes, %0d FIs, seed %0d", NUM_PLANES, NUM_FI, seed);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    test_rx();
    test_tx();

    // Reset in mid-traffic, then run again
    $display("[%0d] reset in mid-traffic", cycle);
    rx_rate = 50;
    rx_mine_percent = 80;
    for (int p = 0; p < NUM_PLANES; p++) begin
      link_state[p] = LINK_UP;
      link_reachable[p] = '1;
    end
    tx_rate[0] = 80;
    tx_rate[1] = 80;
    tx_ready_percent = 70;
    wait_cycles(137);
    rst_n = 1'b0;
    wait_cycles(3);
    for (int p = 0; p < NUM_PLANES; p++) begin
      rx_expect_sched[p].delete();
      rx_expect_credit[p].delete();
    end
    tx_expect[0].delete();
    tx_expect[1].delete();
    tx_routable[0].delete();
    tx_routable[1].delete();
    tx_no_plane_events = 0;
    tx_dropped_seen = 0;
    rst_n = 1'b1;
    wait_cycles(300);
    rx_rate = 0;
    wait_cycles(40);
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (rx_expect_sched[p].size() + rx_expect_credit[p].size() != 0) begin
        fail($sformatf("plane %0d: entries lost after the reset", p));
      end
    end
    tx_drain();

    if (errors != 0) begin
      $display("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
