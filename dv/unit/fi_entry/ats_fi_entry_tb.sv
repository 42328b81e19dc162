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
  localparam int SOURCE_SESSION = 2;
  localparam int NUM_SOURCES = 3;
  // Transmit outcome of an entry
  localparam int TX_DROP = 0;
  localparam int TX_SEND = 1;
  localparam int TX_CLOSED = 2;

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
  logic [NUM_FI-1:0] session_open;
  logic session_in_valid;
  logic [FI_ID_WIDTH-1:0] session_in_source;
  logic session_in_ack;
  logic session_in_up;
  logic [1:0] other_valid;
  logic [1:0][FI_ID_WIDTH-1:0] other_source;
  logic [1:0] event_session_drop;
  logic session_hub_entry_valid;
  ctrl_entry_t session_hub_entry;
  logic hub_session_entry_ready;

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
  logic spray_hub_cut_valid;
  mcast_cut_t spray_hub_cut;
  logic event_cut_drop;
  logic hub_egress_cut_valid;
  mcast_cut_t hub_egress_cut;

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
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_rx (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .node_id                 (FI_ID_WIDTH'(NODE)),
      .rx_entry_valid          (rx_entry_valid),
      .rx_entry                (rx_entry),
      .hub_sched_entry_valid   (hub_sched_entry_valid),
      .hub_sched_entry         (hub_sched_entry),
      .hub_credit_entry_valid  (hub_credit_entry_valid),
      .hub_credit_entry        (hub_credit_entry),
      .hub_egress_cut_valid    (hub_egress_cut_valid),
      .hub_egress_cut          (hub_egress_cut),
      .session_open            (session_open),
      .hub_session_entry_valid (session_in_valid),
      .hub_session_entry_source(session_in_source),
      .hub_session_entry_ack   (session_in_ack),
      .hub_session_entry_up    (session_in_up),
      .hub_session_other_valid (other_valid),
      .hub_session_other_source(other_source),
      .event_session_drop      (event_session_drop),
      .event_foreign           (event_foreign),
      .event_overflow          (event_overflow)
  );

  ats_fi_entry_tx #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_tx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .node_id                (FI_ID_WIDTH'(NODE)),
      .sched_hub_entry_valid  (sched_hub_entry_valid),
      .sched_hub_entry        (sched_hub_entry),
      .hub_sched_entry_ready  (hub_sched_entry_ready),
      .credit_hub_entry_valid (credit_hub_entry_valid),
      .credit_hub_entry       (credit_hub_entry),
      .hub_credit_entry_ready (hub_credit_entry_ready),
      .session_hub_entry_valid(session_hub_entry_valid),
      .session_hub_entry      (session_hub_entry),
      .hub_session_entry_ready(hub_session_entry_ready),
      .spray_hub_cut_valid    (spray_hub_cut_valid),
      .spray_hub_cut          (spray_hub_cut),
      .session_open           (session_open),
      .link_state             (link_state),
      .link_reachable         (link_reachable),
      .tx_entry_ready         (tx_entry_ready),
      .tx_entry_valid         (tx_entry_valid),
      .tx_entry               (tx_entry),
      .event_no_plane         (event_no_plane),
      .event_cut_drop         (event_cut_drop)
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

  function automatic ctrl_entry_t with_flags(ctrl_entry_t e, bit sync, bit ack, bit up = 1'b0);
    addr_entry_t body;
    body = addr_entry_t'(e.body);
    body.flags = {up, ack, sync};
    body.traffic_class = '0;
    e.body = ENTRY_BODY_WIDTH'(body);
    return e;
  endfunction

  function automatic bit is_cut(ctrl_entry_t e);
    return e.entry_type == ENTRY_DISCARD && e.body[ENTRY_PAYLOAD_WIDTH-1];
  endfunction

  // Session state as the hub sees it
  function automatic bit peer_open(int peer);
    return peer < NUM_FI && session_open[peer];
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
  bit rx_session_mode;
  bit [1:0] rx_expect_session[NUM_PLANES][$];
  int rx_filtered;
  int rx_session_drops;
  int rx_others_expected;
  int rx_others_seen;
  int rx_sessions_seen;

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

      // Session entries and notes of other entries
      rx_session_drops += int'(event_session_drop[0]) + int'(event_session_drop[1]);
      rx_others_seen += int'(other_valid[0]) + int'(other_valid[1]);
      if (session_in_valid) begin
        int p;
        p = int'(session_in_source);
        rx_sessions_seen++;
        if (p >= NUM_PLANES || rx_expect_session[p].size() == 0 ||
            rx_expect_session[p][0] != {session_in_up, session_in_ack}) begin
          fail($sformatf("unexpected session entry from %0d, ACK %b, UP %b", p, session_in_ack,
                         session_in_up));
        end else begin
          void'(rx_expect_session[p].pop_front());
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
          if (rx_session_mode) begin
            int form;
            bit ack;
            bit up;
            form = rng.range(0, 9);
            ack = rng.range(0, 1);
            up = ack && rng.range(0, 1);
            dst = NODE;
            rx_entry[p] = make_entry(kind, dst, p, rx_serial);
            rx_last_mine[p] = kind inside {ENTRY_GRANT, ENTRY_REQUEST, ENTRY_STATUS, ENTRY_DISCARD}
                || form < 3;
            rx_last_sched[p] = kind == ENTRY_GRANT && form >= 3;
            if (form < 3) begin
              // Session entry
              rx_entry[p] = with_flags(make_entry(ENTRY_STATUS, dst, p, 0), 1'b1, ack, up);
              rx_entry[p].body[ENTRY_PAYLOAD_WIDTH-1:0] = '0;
              rx_expect_session[p].push_back({up, ack});
            end else if (form == 3 && kind inside {ENTRY_GRANT, ENTRY_REQUEST, ENTRY_DISCARD}) begin
              // Flags on any other entry make it malformed
              rx_entry[p] = with_flags(rx_entry[p], ack, 1'b1);
              rx_filtered++;
            end else if (kind inside {ENTRY_GRANT, ENTRY_REQUEST, ENTRY_STATUS, ENTRY_DISCARD}) begin
              rx_others_expected++;
              if (!peer_open(p)) rx_filtered++;
              else if (kind == ENTRY_GRANT) rx_expect_sched[p].push_back(rx_entry[p]);
              else rx_expect_credit[p].push_back(rx_entry[p]);
            end
          end else if (dst == NODE && kind == ENTRY_GRANT) begin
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
  int tx_rate[NUM_SOURCES];
  int tx_dst_limit;
  int tx_ready_percent;
  ctrl_entry_t tx_expect[NUM_SOURCES][$];
  int tx_routable[NUM_SOURCES][$];
  bit tx_hold[NUM_SOURCES];
  ctrl_entry_t tx_entry_held[NUM_SOURCES];
  int tx_serial;
  int tx_sent[NUM_SOURCES];
  int tx_dropped_seen;
  int tx_closed_seen;
  int tx_no_plane_events;
  int tx_plane_count[NUM_PLANES];
  int tx_plane_order[$];

  function automatic int routable(int dst, int source);
    if (dst >= NUM_FI) return TX_DROP;
    if (source != SOURCE_SESSION && !peer_open(dst)) return TX_CLOSED;
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (link_state[p] == LINK_UP && link_reachable[p][dst]) return TX_SEND;
    end
    return TX_DROP;
  endfunction

  task automatic count_unsent(int s);
    if (tx_routable[s][0] == TX_SEND)
      fail($sformatf("routable entry %h was dropped", tx_expect[s][0]));
    else if (tx_routable[s][0] == TX_CLOSED) tx_closed_seen++;
    else tx_dropped_seen++;
  endtask

  // Outputs depend on the plane readiness driven at the falling edge, so they
  // are sampled at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      tx_no_plane_events += int'(event_no_plane);
      cut_drops += int'(event_cut_drop);
      if (hub_egress_cut_valid) fail("a cut passed to the egress without a cut entry");

      // Outputs: the oldest routable entry of their source, the others dropped
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (tx_entry_valid[p] && is_cut(tx_entry[p])) begin
          cut_seen.push_back(tx_entry[p]);
        end else if (tx_entry_valid[p]) begin
          int s;
          s = entry_tag(tx_entry[p]);
          tx_plane_count[p]++;
          tx_plane_order.push_back(p);
          while (tx_expect[s].size() > 0 && tx_expect[s][0] != tx_entry[p]) begin
            count_unsent(s);
            void'(tx_expect[s].pop_front());
            void'(tx_routable[s].pop_front());
          end
          if (tx_expect[s].size() == 0) begin
            fail($sformatf("unexpected entry %h on plane %0d", tx_entry[p], p));
          end else begin
            if (tx_routable[s][0] != TX_SEND)
              fail($sformatf("unroutable entry %h was sent", tx_entry[p]));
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
      tx_hold[2] = 1'b0;
      sched_hub_entry_valid = 1'b0;
      credit_hub_entry_valid = 1'b0;
      session_hub_entry_valid = 1'b0;
      tx_entry_ready = '0;
    end else begin
      // Plane readiness
      for (int p = 0; p < NUM_PLANES; p++)
      tx_entry_ready[p] = (rng.range(0, 99) < tx_ready_percent);

      // Sources hold an entry until it is taken
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (!tx_hold[s] && rng.range(0, 99) < tx_rate[s]) begin
          int dst;
          dst = rng.range(0, tx_dst_limit - 1);
          tx_entry_held[s] =
              make_entry((s == SOURCE_SCHED) ? ENTRY_REQUEST : ENTRY_GRANT, dst, s, tx_serial++);
          if (s == SOURCE_SESSION)
            tx_entry_held[s] = with_flags(
              make_entry(ENTRY_STATUS, dst, s, tx_serial), 1'b1, tx_serial[0]
            );
          tx_hold[s] = 1'b1;
        end
      end
      session_hub_entry_valid = tx_hold[SOURCE_SESSION];
      session_hub_entry = tx_entry_held[SOURCE_SESSION];
      if (tx_hold[SOURCE_SESSION] && hub_session_entry_ready) begin
        tx_expect[SOURCE_SESSION].push_back(tx_entry_held[SOURCE_SESSION]);
        tx_routable[SOURCE_SESSION].push_back(
            routable(entry_dst(tx_entry_held[SOURCE_SESSION]), SOURCE_SESSION));
        tx_hold[SOURCE_SESSION] = 1'b0;
      end
      sched_hub_entry_valid = tx_hold[SOURCE_SCHED];
      sched_hub_entry = tx_entry_held[SOURCE_SCHED];
      credit_hub_entry_valid = tx_hold[SOURCE_CREDIT];
      credit_hub_entry = tx_entry_held[SOURCE_CREDIT];
      if (tx_hold[SOURCE_SCHED] && hub_sched_entry_ready) begin
        tx_expect[SOURCE_SCHED].push_back(tx_entry_held[SOURCE_SCHED]);
        tx_routable[SOURCE_SCHED].push_back(routable(
                                            entry_dst(tx_entry_held[SOURCE_SCHED]), SOURCE_SCHED));
        tx_hold[SOURCE_SCHED] = 1'b0;
      end
      if (tx_hold[SOURCE_CREDIT] && hub_credit_entry_ready) begin
        tx_expect[SOURCE_CREDIT].push_back(tx_entry_held[SOURCE_CREDIT]);
        tx_routable[SOURCE_CREDIT].push_back(
            routable(entry_dst(tx_entry_held[SOURCE_CREDIT]), SOURCE_CREDIT));
        tx_hold[SOURCE_CREDIT] = 1'b0;
      end
    end
  end

  // Settle the transmit side and account for trailing drops
  task automatic tx_drain();
    tx_rate[0] = 0;
    tx_rate[1] = 0;
    tx_rate[2] = 0;
    tx_ready_percent = 100;
    wait_cycles(20);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      while (tx_expect[s].size() > 0) begin
        count_unsent(s);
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

  // Multicast cuts: each named to every FI with a session and a plane
  ctrl_entry_t cut_seen[$];
  int cut_drops;

  task automatic give_cut(int plane, int traffic_class, int first, int cut);
    spray_hub_cut_valid = 1'b1;
    spray_hub_cut = '{
        src_fi: '0,
        traffic_class: CLASS_WIDTH'(traffic_class),
        plane: PLANE_ID_WIDTH'(plane),
        seq_first: SEQ_WIDTH'(first),
        seq_cut: SEQ_WIDTH'(cut)
    };
    wait_cycles(1);
    spray_hub_cut_valid = 1'b0;
  endtask

  function automatic ctrl_entry_t cut_entry(int dst, int plane, int traffic_class, int first,
                                            int cut);
    addr_entry_t body;
    mcast_discard_payload_t payload;
    payload = '0;
    payload.mcast = 1'b1;
    payload.plane = PLANE_ID_WIDTH'(plane);
    payload.seq_first = SEQ_WIDTH'(first);
    payload.seq_cut = SEQ_WIDTH'(cut);
    body = '0;
    body.dst_fi = FI_ID_WIDTH'(dst);
    body.src_fi = FI_ID_WIDTH'(NODE);
    body.traffic_class = CLASS_WIDTH'(traffic_class);
    body.payload = payload;
    return '{entry_type: ENTRY_DISCARD, body: body};
  endfunction

  // Compare the cut entries seen with a list of cuts, in order
  task automatic check_cuts(int cuts[$][4], int closed, int unreached);
    int index;
    index = 0;
    foreach (cuts[c]) begin
      for (int dst = 0; dst < NUM_FI; dst++) begin
        ctrl_entry_t want;
        if (dst == closed || dst == unreached) continue;
        want = cut_entry(dst, cuts[c][0], cuts[c][1], cuts[c][2], cuts[c][3]);
        if (index >= cut_seen.size()) begin
          fail($sformatf("cut %0d not named to fi%0d", c, dst));
          return;
        end
        if (cut_seen[index] != want)
          fail($sformatf("cut entry %h, expected %h", cut_seen[index], want));
        index++;
      end
    end
    if (index != cut_seen.size())
      fail($sformatf("%0d cut entries, expected %0d", cut_seen.size(), index));
  endtask

  task automatic test_cut();
    int cuts[$][4];
    int closed;
    int unreached;
    int given;
    $display("[%0d] multicast cuts: named to every FI with a session and a plane", cycle);
    closed = 1;
    unreached = 3;
    tx_ready_percent = 100;
    for (int p = 0; p < NUM_PLANES; p++) begin
      link_state[p] = LINK_UP;
      link_reachable[p] = '1;
      link_reachable[p][unreached] = 1'b0;
    end
    session_open[closed] = 1'b0;
    cut_seen.delete();
    cut_drops = 0;
    wait_cycles(4);
    cuts.push_back('{1, 4, 10, 15});
    cuts.push_back('{NUM_PLANES - 1, 6, 4090, 3});
    foreach (cuts[c]) give_cut(cuts[c][0], cuts[c][1], cuts[c][2], cuts[c][3]);
    wait_cycles(4 * NUM_FI + 40);
    check_cuts(cuts, closed, unreached);
    $display("[%0d] %0d cut entries for %0d cuts", cycle, cut_seen.size(), cuts.size());

    // Busy planes hold the cuts, and the queue drops what it cannot hold
    cut_seen.delete();
    cuts.delete();
    tx_ready_percent = 0;
    wait_cycles(2);
    given = NUM_PLANES + 4;
    for (int n = 0; n < given; n++) begin
      cuts.push_back('{n % NUM_PLANES, n % NUM_CLASSES, 100 * n, 100 * n + 7});
      give_cut(cuts[n][0], cuts[n][1], cuts[n][2], cuts[n][3]);
    end
    wait_cycles(20);
    tx_ready_percent = 100;
    wait_cycles(given * (4 * NUM_FI + 10));
    $display("[%0d] %0d of %0d cuts dropped with every plane busy", cycle, cut_drops, given);
    if (cut_drops == 0 || cut_drops > 4)
      fail($sformatf("%0d cuts dropped, expected 1 to 4", cut_drops));
    cuts = cuts[0:given-cut_drops-1];
    check_cuts(cuts, closed, unreached);
    session_open = '1;
  endtask

  // Session filter on both sides, with a fixed pattern of open peers per round
  task automatic test_session();
    $display("[%0d] session filter: receive", cycle);
    rx_session_mode = 1'b1;
    for (int round = 0; round < 8; round++) begin
      session_open = NUM_FI'(rng.next());
      if (round == 0) session_open = '1;
      if (round == 1) session_open = '0;
      rx_rate = 10;
      wait_cycles(400);
      rx_rate = 0;
      wait_cycles(40);
    end
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (rx_expect_sched[p].size() + rx_expect_credit[p].size() + rx_expect_session[p].size() != 0)
        fail($sformatf("plane %0d: entries never delivered", p));
    end
    $display("[%0d] %0d session entries, %0d filtered (%0d drop events), %0d notes of %0d", cycle,
             rx_sessions_seen, rx_filtered, rx_session_drops, rx_others_seen, rx_others_expected);
    if (rx_overflow != 0) fail("overflow at the low rate");
    if (rx_filtered != rx_session_drops)
      fail("session drop events do not match the filtered entries");
    if (rx_others_seen != rx_others_expected) fail("notes of other entries do not match");
    if (rx_sessions_seen == 0 || rx_filtered == 0) fail("no session entry or no filtered entry");
    rx_session_mode = 1'b0;

    $display("[%0d] session filter: transmit", cycle);
    for (int round = 0; round < 20; round++) begin
      session_open = NUM_FI'(rng.next());
      set_planes(80, 70);
      tx_ready_percent = 60;
      tx_dst_limit = NUM_FI;
      tx_rate[SOURCE_SCHED] = 50;
      tx_rate[SOURCE_CREDIT] = 50;
      tx_rate[SOURCE_SESSION] = 30;
      wait_cycles(100);
      tx_drain();
    end
    $display(
        "[%0d] %0d session entries sent, %0d entries to closed peers dropped, %0d without a plane",
        cycle, tx_sent[SOURCE_SESSION], tx_closed_seen, tx_dropped_seen);
    if (tx_sent[SOURCE_SESSION] == 0 || tx_closed_seen == 0)
      fail("no session entry sent or none dropped");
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
    tx_sent[2] = 0;
    tx_rate[2] = 0;
    tx_closed_seen = 0;
    session_open = '1;
    rx_session_mode = 1'b0;
    rx_filtered = 0;
    rx_session_drops = 0;
    rx_others_expected = 0;
    rx_others_seen = 0;
    rx_sessions_seen = 0;
    tx_dropped_seen = 0;
    tx_no_plane_events = 0;
    spray_hub_cut_valid = 1'b0;
    spray_hub_cut = '0;
    cut_drops = 0;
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
    if ($test$plusargs("test=session")) begin
      test_session();
    end else begin
      test_rx();
      test_tx();
      test_cut();
      run_reset();
    end
    finish_test();
  end

  task automatic run_reset();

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
    for (int s = 0; s < NUM_SOURCES; s++) begin
      tx_expect[s].delete();
      tx_routable[s].delete();
    end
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
  endtask

  task automatic finish_test();
    if (errors != 0) begin
      $display("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
