// Egress credit scheduler testbench

`timescale 1ns / 1ps

module ats_fi_credit_sched_tb;
  import ats_pkg::*;

`ifdef ATS_CREDIT_TB_FULL
  localparam int NUM_FI = 64;
`else
  localparam int NUM_FI = 4;
`endif
  localparam int NUM_FLOWS = NUM_FI * NUM_CLASSES;
  localparam int CNT_MOD = 1 << CREDIT_COUNT_WIDTH;
  localparam int SEQ_MOD = 1 << SEQ_WIDTH;
  localparam int NODE = 5;
  localparam int WATCHDOG = 400000;
  localparam int NUM_PLANES = 8;

  logic clk = 1'b0;
  logic rst_n;
  fi_cfg_t cfg;
  logic [NUM_PLANES-1:0] link_up = '1;
  logic hub_credit_entry_valid;
  ctrl_entry_t hub_credit_entry;
  logic egress_credit_end_valid;
  credit_end_t egress_credit_end;
  logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] egress_credit_occupancy;
  logic credit_hub_entry_valid;
  ctrl_entry_t credit_hub_entry;
  logic credit_hub_entry_ready;
  logic credit_reseq_status_valid;
  source_status_t credit_reseq_status;
  logic credit_reseq_discard_valid;
  source_discard_t credit_reseq_discard;
  logic table_req_valid;
  table_req_t table_req;
  logic table_req_ready;
  logic table_rsp_valid;
  table_rsp_t table_rsp;
  logic flush_valid;
  logic [FI_ID_WIDTH-1:0] flush_source;
  logic flush_ready;
  logic init_done;
  logic entry_dropped;
  logic conservation_error;

  ats_fi_credit_sched #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .link_up                   (link_up),
      .hub_credit_entry_valid    (hub_credit_entry_valid),
      .hub_credit_entry          (hub_credit_entry),
      .egress_credit_end_valid   (egress_credit_end_valid),
      .egress_credit_end         (egress_credit_end),
      .egress_credit_occupancy   (egress_credit_occupancy),
      .credit_hub_entry_valid    (credit_hub_entry_valid),
      .credit_hub_entry          (credit_hub_entry),
      .credit_hub_entry_ready    (credit_hub_entry_ready),
      .credit_reseq_status_valid (credit_reseq_status_valid),
      .credit_reseq_status       (credit_reseq_status),
      .credit_reseq_discard_valid(credit_reseq_discard_valid),
      .credit_reseq_discard      (credit_reseq_discard),
      .table_req_valid           (table_req_valid),
      .table_req                 (table_req),
      .table_req_ready           (table_req_ready),
      .table_rsp_valid           (table_rsp_valid),
      .table_rsp                 (table_rsp),
      .flush_valid               (flush_valid),
      .flush_source              (flush_source),
      .flush_ready               (flush_ready),
      .init_done                 (init_done),
      .entry_dropped             (entry_dropped),
      .conservation_error        (conservation_error)
  );

  always #1 clk = !clk;

  // Loop bounds held in variables, which keeps Verilator from unrolling the
  // loops over every flow and makes the model build in minutes
  int flow_count = NUM_FLOWS;
  int source_count = NUM_FI;

  // Source model per flow, in unbounded counts
  int req_total[NUM_FLOWS];
  int seg_ends[NUM_FLOWS][$];
  int grant_seen[NUM_FLOWS];
  int sent[NUM_FLOWS];
  int ended[NUM_FLOWS];
  int returned[NUM_FLOWS];
  int backlog[NUM_FLOWS];
  int window[NUM_FLOWS];
  int granted_cells[NUM_FLOWS];
  longint last_grant_cycle[NUM_FLOWS];
  int refreshes[NUM_FLOWS];
  bit sent_request[NUM_FLOWS];
  bit sent_status[NUM_FLOWS];
  bit frozen[NUM_FLOWS];
  bit unsent[NUM_FLOWS];
  int last_seq_reported[NUM_FLOWS];
  ctrl_entry_t history[NUM_FLOWS][$];

  // Cells in flight to the egress and cells held there
  typedef struct {
    int flow;
    longint   due;
  } cell_t;
  cell_t in_flight[$];
  int occupancy[NUM_CLASSES];
  int occupancy_rise[NUM_CLASSES];
  // Classes whose egress occupancy does not drain
  bit drain_hold[NUM_CLASSES];

  source_status_t expect_status[$];
  source_discard_t expect_discard[$];
  bit check_reports;

  int errors = 0;
  longint cycle = 0;
  int seed = 1;
  string test_name;
  int stale_sent = 0;
  int returns_sent = 0;
  int grants_seen = 0;
  int entry_ready_percent = 100;
  // Hub turns per three frames, when set in place of the percentage
  int hub_entries = 0;
  int send_percent = 100;
  int drain_percent = 30;
  int segment_max = 16;
  int segment_min = 1;
  int min_flight = 4;
  bit traffic_on;
  bit bursty;
  // Every source sends a cell a cycle against its credit, as source FIs do
  bit parallel_send;

  function automatic int flow_of(int source, int traffic_class);
    return source * NUM_CLASSES + traffic_class;
  endfunction

  function automatic void error(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // The pool is CREDIT_POOL cells for each UP plane link
  function automatic int pool_cells();
    return int'(cfg.credit_pool) * $countones(link_up);
  endfunction

  function automatic void set_pool(int cells);
    cfg.credit_pool = 14'(cells / $countones(link_up));
  endfunction

  function automatic void set_defaults();
    cfg = '0;
    cfg.node_id = FI_ID_WIDTH'(NODE);
    cfg.refresh_interval = 16'd256;
    link_up = '1;
    cfg.credit_pool = 14'd44;
    cfg.total_limit = 14'd512;
    cfg.source_cap = 14'd264;
    for (int c = 0; c < NUM_CLASSES; c++) cfg.class_limit[c] = 14'd512;
  endfunction

  function automatic void reset_models();
    for (int f = 0; f < flow_count; f++) begin
      req_total[f] = 0;
      seg_ends[f].delete();
      grant_seen[f] = 0;
      sent[f] = 0;
      ended[f] = 0;
      returned[f] = 0;
      backlog[f] = 0;
      window[f] = 64;
      granted_cells[f] = 0;
      last_grant_cycle[f] = 0;
      refreshes[f] = 0;
      sent_request[f] = 1;
      sent_status[f] = 1;
      frozen[f] = 0;
      unsent[f] = 0;
      last_seq_reported[f] = 0;
      history[f].delete();
    end
    in_flight.delete();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      occupancy[c] = 0;
      occupancy_rise[c] = 0;
      drain_hold[c] = 0;
    end
    expect_status.delete();
    expect_discard.delete();
  endfunction

  function automatic int seg_end_field(int f);
    foreach (seg_ends[f][i]) if (seg_ends[f][i] > grant_seen[f]) return seg_ends[f][i];
    return req_total[f];
  endfunction

  function automatic ctrl_entry_t make_entry(entry_type_e kind, int f,
                                             logic [ENTRY_PAYLOAD_WIDTH-1:0] payload);
    addr_entry_t body;
    body = '{
        dst_fi: FI_ID_WIDTH'(NODE),
        src_fi: FI_ID_WIDTH'(f / NUM_CLASSES),
        traffic_class: CLASS_WIDTH'(f % NUM_CLASSES),
        flags: '0,
        payload: payload
    };
    return '{entry_type: kind, body: ENTRY_BODY_WIDTH'(body)};
  endfunction

  function automatic ctrl_entry_t request_entry(int f);
    request_payload_t payload;
    payload = '{
        reserved: '0,
        req_total: CREDIT_COUNT_WIDTH'(req_total[f] % CNT_MOD),
        seg_end: CREDIT_COUNT_WIDTH'(seg_end_field(f) % CNT_MOD)
    };
    return make_entry(ENTRY_REQUEST, f, ENTRY_PAYLOAD_WIDTH'(payload));
  endfunction

  function automatic ctrl_entry_t status_entry(int f);
    status_payload_t payload;
    payload = '{
        reserved: '0,
        ret_total: CREDIT_COUNT_WIDTH'(returned[f] % CNT_MOD),
        next_seq: SEQ_WIDTH'(sent[f] % SEQ_MOD)
    };
    return make_entry(ENTRY_STATUS, f, ENTRY_PAYLOAD_WIDTH'(payload));
  endfunction

  // Expected reports for an entry the scheduler takes
  function automatic void expect_reports(ctrl_entry_t entry);
    addr_entry_t body;
    int f;
    body = addr_entry_t'(entry.body);
    f = int'(body.src_fi) * NUM_CLASSES + int'(body.traffic_class);
    if (!check_reports) return;
    if (entry.entry_type == ENTRY_STATUS) begin
      status_payload_t payload;
      payload = status_payload_t'(body.payload);
      if (seq_after(payload.next_seq, SEQ_WIDTH'(last_seq_reported[f]))) begin
        last_seq_reported[f] = int'(payload.next_seq);
        expect_status.push_back('{src_fi: body.src_fi, traffic_class: body.traffic_class,
                                next_seq: payload.next_seq});
      end
    end else if (entry.entry_type == ENTRY_DISCARD) begin
      discard_payload_t payload;
      payload = discard_payload_t'(body.payload);
      expect_discard.push_back('{src_fi: body.src_fi, traffic_class: body.traffic_class,
                               b_valid: payload.b_valid, seq_b: payload.seq_b,
                               seq_a: payload.seq_a});
    end
  endfunction

  // Take a grant entry
  // Expected cells per source of one class under DWRR, from the weights of
  // the sources that can take a grant when it is seen. A source held by its
  // own cap is passed over, so its weight drops out while it is held.
  bit share_model_on;
  int share_class;
  int share_weights[4];
  real share_expected[4];
  int share_cells[4];

  function automatic bit source_capped(int f);
    int outstanding;
    int next_segment;
    outstanding = grant_seen[f] - ended[f] - returned[f];
    next_segment = seg_end_field(f) - grant_seen[f];
    return outstanding + next_segment > int'(cfg.source_cap);
  endfunction

  function automatic void note_grant(int f, int delta);
    int weight_sum;
    bit capped[4];
    if (!share_model_on || f % NUM_CLASSES != share_class || f / NUM_CLASSES >= 4) return;
    weight_sum = 0;
    for (int s = 0; s < 4; s++) begin
      capped[s] = source_capped(flow_of(s, share_class));
      if (!capped[s]) weight_sum += share_weights[s];
    end
    for (int s = 0; s < 4; s++) begin
      if (!capped[s] && weight_sum > 0)
        share_expected[s] += real'(delta) * real'(share_weights[s]) / real'(weight_sum);
    end
    share_cells[f/NUM_CLASSES] += delta;
  endfunction

  function automatic void start_share_model();
    share_model_on = 1;
    for (int s = 0; s < 4; s++) begin
      share_expected[s] = 0.0;
      share_cells[s] = 0;
    end
  endfunction

  function automatic int share_total();
    return share_cells[0] + share_cells[1] + share_cells[2] + share_cells[3];
  endfunction

  // Request one more segment of a flow
  function automatic void add_segment(int f, int cells);
    req_total[f] += cells;
    seg_ends[f].push_back(req_total[f]);
    sent_request[f] = 0;
  endfunction

  function automatic void take_grant(ctrl_entry_t entry);
    addr_entry_t body;
    grant_payload_t payload;
    int f;
    int delta;
    int total;
    body = addr_entry_t'(entry.body);
    payload = grant_payload_t'(body.payload);
    if (entry.entry_type != ENTRY_GRANT) error($sformatf("entry type %0d", entry.entry_type));
    if (int'(body.src_fi) != NODE) error("grant entry without this node as its source");
    if (int'(body.dst_fi) >= NUM_FI) error("grant entry to a source that does not exist");
    f = int'(body.dst_fi) * NUM_CLASSES + int'(body.traffic_class);
    delta = (int'(payload.grant_total) - grant_seen[f] % CNT_MOD + CNT_MOD) % CNT_MOD;
    if (frozen[f]) return;
    if (delta == 0) begin
      refreshes[f]++;
      return;
    end
    if (delta >= CNT_MOD / 2) begin
      error($sformatf("flow %0d grant total went back by %0d", f, CNT_MOD - delta));
      return;
    end
    total = grant_seen[f] + delta;
    if (total > req_total[f])
      error($sformatf("flow %0d granted %0d beyond its request %0d", f, total, req_total[f]));
    if (total != req_total[f]) begin
      bit found = 0;
      foreach (seg_ends[f][i]) if (seg_ends[f][i] == total) found = 1;
      if (!found) error($sformatf("flow %0d grant %0d is not a segment end", f, total));
    end
    while (seg_ends[f].size() > 0 && seg_ends[f][0] <= total) void'(seg_ends[f].pop_front());
    granted_cells[f] += delta;
    last_grant_cycle[f] = cycle;
    note_grant(f, delta);
    grants_seen++;
    grant_seen[f]   = total;
    sent_request[f] = 0;
  endfunction

  // Credit above a shrunken pool is not reclaimed, and no grant is made while
  // it stays above. A limit change reaches the decision a few cycles late.
  int pool_limit_seen = -1;
  int pool_limit_before = 0;
  int pool_grace = 0;
  int pool_floor = 0;

  function automatic void check_pool(int pool);
    int limit;
    limit = pool_cells();
    if (limit != pool_limit_seen) begin
      pool_limit_before = (pool_limit_seen < 0) ? limit : pool_limit_seen;
      pool_limit_seen = limit;
      pool_grace = 16;
    end
    if (pool_grace > 0) begin
      pool_grace--;
      pool_floor = pool;
      if (pool > limit && pool > pool_limit_before)
        error($sformatf("pool exceeded: %0d over %0d", pool, limit));
    end else begin
      if (pool < pool_floor) pool_floor = pool;
      if (pool > limit && pool > pool_floor)
        error($sformatf("pool exceeded: %0d over %0d, grants above a shrunken pool", pool, limit));
    end
  endfunction

  // Conservation and limits, from the model alone
  function automatic void check_limits();
    int pool;
    int total;
    int by_class[NUM_CLASSES];
    pool = 0;
    for (int c = 0; c < NUM_CLASSES; c++) by_class[c] = 0;
    for (int f = 0; f < flow_count; f++) begin
      int outstanding;
      if (frozen[f]) continue;
      outstanding = grant_seen[f] - ended[f] - returned[f];
      if (outstanding < 0) error($sformatf("flow %0d has %0d credits outstanding", f, outstanding));
      if (ended[f] > sent[f]) error($sformatf("flow %0d ended more cells than it sent", f));
      if (sent[f] + returned[f] > grant_seen[f])
        error($sformatf("flow %0d sent beyond its grant", f));
      if (outstanding > int'(cfg.source_cap)) error($sformatf("flow %0d over its cap", f));
      pool += outstanding;
      by_class[f%NUM_CLASSES] += outstanding;
    end
    check_pool(pool);
    total = pool;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      total += occupancy[c];
      if (by_class[c] + occupancy[c] > int'(cfg.class_limit[c]))
        error($sformatf("class %0d limit exceeded", c));
    end
    if (total > int'(cfg.total_limit)) error($sformatf("total limit exceeded: %0d", total));
  endfunction

  // Drive one cycle of sources, fabric and egress
  task automatic step();
    int f;
    ctrl_entry_t entry;
    bit have_entry;
    hub_credit_entry_valid  <= 1'b0;
    egress_credit_end_valid <= 1'b0;
    have_entry = 0;

    // Sources go idle and come back
    if (bursty) begin
      f = $urandom_range(NUM_FLOWS - 1);
      if (backlog[f] == 0 && $urandom_range(99) < 10) backlog[f] = 1 + $urandom_range(200);
      else if (backlog[f] > 1000) backlog[f] = $urandom_range(100);
    end

    // Grow requests within the window
    if (traffic_on) begin
      for (int i = 0; i < flow_count; i++) begin
        if (!frozen[i] && backlog[i] > 0 && req_total[i] - grant_seen[i] < window[i]) begin
          int size;
          size = segment_min + $urandom_range(segment_max - segment_min);
          if (size > backlog[i]) size = backlog[i];
          backlog[i] -= size;
          req_total[i] += size;
          seg_ends[i].push_back(req_total[i]);
          sent_request[i] = 0;
        end
      end
    end

    // One entry: news first, sometimes a stale or repeated one
    f = $urandom_range(NUM_FLOWS - 1);
    if (!frozen[f] && history[f].size() > 0 && $urandom_range(99) < 8) begin
      entry = history[f][$urandom_range(history[f].size()-1)];
      have_entry = 1;
      stale_sent++;
    end else begin
      for (int k = 0; k < flow_count && !have_entry; k++) begin
        int g;
        g = (f + k) % NUM_FLOWS;
        if (frozen[g]) continue;
        if (!sent_request[g]) begin
          entry = request_entry(g);
          sent_request[g] = 1;
          have_entry = 1;
        end else if (!sent_status[g]) begin
          entry = status_entry(g);
          sent_status[g] = 1;
          have_entry = 1;
        end
      end
      if (!have_entry && $urandom_range(99) < 5 && !frozen[f]) begin
        discard_payload_t payload;
        payload = '{
            reserved: '0,
            b_valid: 1'($urandom_range(1)),
            seq_b: SEQ_WIDTH'($urandom),
            seq_a: SEQ_WIDTH'($urandom)
        };
        entry = make_entry(ENTRY_DISCARD, f, ENTRY_PAYLOAD_WIDTH'(payload));
        have_entry = 1;
      end else if (!have_entry && $urandom_range(99) < 10 && !frozen[f]) begin
        entry = ($urandom_range(1) == 0) ? request_entry(f) : status_entry(f);
        have_entry = 1;
      end
      // Keep the entry with its own flow, so that a flush of that flow's
      // source also forgets it and no entry of an old session is repeated
      if (have_entry) begin
        addr_entry_t body;
        int own;
        body = addr_entry_t'(entry.body);
        own  = int'(body.src_fi) * NUM_CLASSES + int'(body.traffic_class);
        history[own].push_back(entry);
        if (history[own].size() > 4) void'(history[own].pop_front());
      end
    end
    if (have_entry) begin
      hub_credit_entry_valid <= 1'b1;
      hub_credit_entry <= entry;
      expect_reports(entry);
    end

    // Return unused credit of an idle flow, or send a cell against credit
    f = $urandom_range(NUM_FLOWS - 1);
    if (traffic_on && bursty && !frozen[f] && $urandom_range(
            99
        ) < 5 && grant_seen[f] - sent[f] - returned[f] > 0) begin
      int unused;
      unused = grant_seen[f] - sent[f] - returned[f];
      returned[f] += unused;
      backlog[f] += unused;
      sent_status[f] = 0;
      returns_sent++;
    end else if (traffic_on && parallel_send) begin
      for (int g = 0; g < flow_count; g++) begin
        if (!frozen[g] && !unsent[g] && grant_seen[g] - sent[g] - returned[g] > 0) begin
          in_flight.push_back('{flow : g, due: cycle + min_flight});
          sent[g]++;
          sent_status[g] = 0;
        end
      end
    end else if (traffic_on && $urandom_range(99) < send_percent) begin
      for (int k = 0; k < flow_count; k++) begin
        int g;
        g = (f + k) % NUM_FLOWS;
        if (!frozen[g] && !unsent[g] && grant_seen[g] - sent[g] - returned[g] > 0) begin
          in_flight.push_back('{flow : g, due: cycle + min_flight + $urandom_range(20)});
          sent[g]++;
          sent_status[g] = 0;
          break;
        end
      end
    end

    // Credit end of the oldest cell that is due, occupancy one cycle later
    for (int c = 0; c < NUM_CLASSES; c++) begin
      occupancy[c] += occupancy_rise[c];
      occupancy_rise[c] = 0;
    end
    if (in_flight.size() > 0 && in_flight[0].due <= cycle) begin
      cell_t arrival;
      arrival = in_flight.pop_front();
      if (!frozen[arrival.flow]) begin
        egress_credit_end_valid <= 1'b1;
        egress_credit_end <= '{
            src_fi: FI_ID_WIDTH'(arrival.flow / NUM_CLASSES),
            traffic_class: CLASS_WIDTH'(arrival.flow % NUM_CLASSES)
        };
        ended[arrival.flow]++;
        occupancy_rise[arrival.flow%NUM_CLASSES]++;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (occupancy[c] > 0 && !drain_hold[c] && $urandom_range(99) < drain_percent)
        occupancy[c]--;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      egress_credit_occupancy[c] <= CELL_COUNT_WIDTH'(occupancy[c]);
    end
    if (hub_entries > 0)
      credit_hub_entry_ready <= ((cycle + 1) * hub_entries / (3 * FRAME_CYCLES)) !=
          (cycle * hub_entries / (3 * FRAME_CYCLES));
    else credit_hub_entry_ready <= ($urandom_range(99) < entry_ready_percent);
  endtask

  // Monitor the outputs every cycle
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (credit_hub_entry_valid && credit_hub_entry_ready) take_grant(credit_hub_entry);
      if (credit_reseq_status_valid) begin
        if (!check_reports) begin
        end else if (expect_status.size() == 0) begin
          error("unexpected status report");
        end else begin
          source_status_t want;
          want = expect_status.pop_front();
          if (want != credit_reseq_status) error("status report differs");
        end
      end
      if (credit_reseq_discard_valid) begin
        if (!check_reports) begin
        end else if (expect_discard.size() == 0) begin
          error("unexpected discard report");
        end else begin
          source_discard_t want;
          want = expect_discard.pop_front();
          if (want != credit_reseq_discard) error("discard report differs");
        end
      end
      check_limits();
      if (conservation_error) error("the scheduler flags a credit count below zero");
    end
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

  task automatic run(int cycles);
    repeat (cycles) begin
      step();
      @(posedge clk);
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    hub_credit_entry_valid <= 1'b0;
    egress_credit_end_valid <= 1'b0;
    table_req_valid <= 1'b0;
    flush_valid <= 1'b0;
    repeat (4) @(posedge clk);
    reset_models();
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);
    $display("init done at cycle %0d", cycle);
  endtask

  task automatic idle_inputs();
    hub_credit_entry_valid  <= 1'b0;
    egress_credit_end_valid <= 1'b0;
  endtask

  task automatic table_write(int f, int weight);
    idle_inputs();
    table_req_valid <= 1'b1;
    table_req <= '{
        write: 1'b1,
        table_id: TABLE_SOURCE_WEIGHT,
        index: 16'(f),
        wdata: 32'(weight)
    };
    @(posedge clk);
    while (!table_req_ready) @(posedge clk);
    table_req_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic table_read_check(int f, int weight);
    idle_inputs();
    table_req_valid <= 1'b1;
    table_req <= '{write: 1'b0, table_id: TABLE_SOURCE_WEIGHT, index: 16'(f), wdata: '0};
    @(posedge clk);
    while (!table_req_ready) @(posedge clk);
    table_req_valid <= 1'b0;
    @(negedge clk);
    while (!table_rsp_valid) @(negedge clk);
    if (int'(table_rsp.rdata) != weight)
      error($sformatf("weight of flow %0d reads %0d, want %0d", f, table_rsp.rdata, weight));
  endtask

  // Let every cell end and every occupancy drain, then check no credit is left
  task automatic drain(int limit);
    int waited;
    traffic_on = 0;
    for (int f = 0; f < flow_count; f++) backlog[f] = 0;
    waited = 0;
    // Cells granted and not yet sent are sent by the sources
    traffic_on = 1;
    send_percent = 100;
    for (int f = 0; f < flow_count; f++) begin
      window[f] = 0;
    end
    while (waited < limit) begin
      bit busy;
      busy = in_flight.size() > 0;
      for (int f = 0; f < flow_count; f++) begin
        if (!frozen[f] && (grant_seen[f] != ended[f] + returned[f] || req_total[f] != grant_seen[f]))
          busy = 1;
      end
      if (!busy) break;
      run(1);
      waited++;
    end
    run(400);
    for (int f = 0; f < flow_count; f++) begin
      if (grant_seen[f] != ended[f] + returned[f] || req_total[f] != grant_seen[f]) begin
        $display("flow %0d: R %0d G %0d sent %0d ended %0d returned %0d", f, req_total[f],
                 grant_seen[f], sent[f], ended[f], returned[f]);
      end
      if (!frozen[f] && grant_seen[f] != ended[f] + returned[f]) begin
        error($sformatf(
              "flow %0d left with %0d credits after the drain",
              f,
              grant_seen[f] - ended[f] - returned[f]
              ));
      end
    end
    $display("drained after %0d cycles", waited);
  endtask

  // The whole pool can be granted again to one flow: no credit was lost
  task automatic full_pool_check(int f);
    int earlier;
    int got;
    traffic_on = 1;
    send_percent = 0;
    window[f] = 1 << 20;
    earlier = grant_seen[f];
    cfg.total_limit = 14'd512;
    cfg.source_cap = 14'd512;
    for (int c = 0; c < NUM_CLASSES; c++) cfg.class_limit[c] = 14'd512;
    req_total[f] += pool_cells();
    seg_ends[f].push_back(req_total[f]);
    sent_request[f] = 0;
    run(200);
    got = grant_seen[f] - earlier;
    if (got != pool_cells())
      error($sformatf("after the drain flow %0d got %0d of a pool of %0d", f, got, pool_cells()
            ));
    else $display("full pool of %0d granted again after the drain", got);
    send_percent = 100;
  endtask

  // Scenarios
  task automatic test_random(bit with_reset);
    set_pool(64);
    cfg.total_limit = 14'd96;
    cfg.source_cap  = 14'd40;
    for (int c = 0; c < NUM_CLASSES; c++) cfg.class_limit[c] = 14'd48;
    entry_ready_percent = 70;
    traffic_on = 1;
    for (int f = 0; f < flow_count; f++) backlog[f] = 1 << 30;
    bursty = 1;
    send_percent = 60;
    for (int phase = 0; phase < 4; phase++) begin
      run(5000);
      $display("cycle %0d: %0d grants, %0d stale entries, %0d returns", cycle, grants_seen,
               stale_sent, returns_sent);
      if (with_reset && phase == 1) begin
        $display("reset in mid-traffic");
        do_reset();
        traffic_on = 1;
        for (int f = 0; f < flow_count; f++) backlog[f] = $urandom_range(100);
      end
    end
    begin
      int cells;
      cells = 0;
      for (int f = 0; f < flow_count; f++) cells += granted_cells[f];
      $display("%0d cells granted in all", cells);
      if (cells < 3000) error($sformatf("only %0d cells granted", cells));
    end
    if (stale_sent < 100) error("too few stale entries sent");
    if (returns_sent < 5) error("too few returns");
    bursty = 0;
    entry_ready_percent = 100;
    drain(20000);
    full_pool_check(flow_of(1, 3));
  endtask

  task automatic measure_shares(int traffic_class, int weights[4], int cells);
    int start [4];
    int total;
    for (int s = 0; s < 4; s++) start[s] = granted_cells[flow_of(s, traffic_class)];
    total = 0;
    while (total < cells) begin
      run(100);
      total = 0;
      for (int s = 0; s < 4; s++) total += granted_cells[flow_of(s, traffic_class)] - start[s];
    end
    begin
      int weight_sum;
      weight_sum = 0;
      for (int s = 0; s < 4; s++) weight_sum += weights[s];
      for (int s = 0; s < 4; s++) begin
        real share;
        real want;
        share = real'(granted_cells[flow_of(s, traffic_class)] - start[s]) / real'(total);
        want  = real'(weights[s]) / real'(weight_sum);
        $display("source %0d weight %0d: share %0.4f, expected %0.4f", s, weights[s], share, want);
        if (share < want * 0.98 || share > want * 1.02)
          error($sformatf("source %0d share %0.4f outside 2%% of %0.4f", s, share, want));
      end
    end
  endtask

  task automatic test_dwrr(bit change);
    int weights[4];
    weights = '{1, 1, 2, 4};
    set_pool(48);
    segment_max = 8;
    for (int s = 0; s < 4; s++) begin
      table_write(flow_of(s, 2), weights[s]);
      table_read_check(flow_of(s, 2), weights[s]);
    end
    table_read_check(flow_of(0, 3), 1);
    traffic_on = 1;
    for (int s = 0; s < 4; s++) begin
      backlog[flow_of(s, 2)] = 1 << 30;
      window[flow_of(s, 2)]  = 32;
    end
    run(2000);
    measure_shares(2, weights, 20000);
    if (change) begin
      // Change the weights with credits outstanding
      weights = '{4, 2, 1, 1};
      for (int s = 0; s < 4; s++) table_write(flow_of(s, 2), weights[s]);
      run(3000);
      measure_shares(2, weights, 20000);
    end
    drain(20000);
    full_pool_check(flow_of(2, 2));
  endtask

  // Fairness at the fabric's sizes: four sources always backlogged in one
  // class with weights 1:1:2:4, segments of one 9,216-byte packet (39 cells),
  // the reset pool, limits and cap and a request window of 128. Each source
  // sends as soon as it holds credit, the cells take 40 cycles to reach the
  // egress and then queue for its one write a cycle, as at a PE output.
  task automatic test_dwrr_backlog();
    int weights[4];
    int cap;
    weights = '{1, 1, 2, 4};
    if ($value$plusargs("source_cap=%d", cap)) cfg.source_cap = 14'(cap);
    $display("pool %0d, source cap %0d", pool_cells(), cfg.source_cap);
    segment_min = 39;
    segment_max = 39;
    min_flight = 40;
    parallel_send = 1;
    drain_percent = 100;
    for (int s = 0; s < 4; s++) table_write(flow_of(s, 0), weights[s]);
    traffic_on = 1;
    for (int s = 0; s < 4; s++) begin
      backlog[flow_of(s, 0)] = 1 << 30;
      window[flow_of(s, 0)]  = 128;
    end
    run(4000);
    for (int window_cells = 20000; window_cells <= 80000; window_cells += 60000) begin
      measure_shares(0, weights, window_cells);
    end
    segment_min = 1;
    parallel_send = 0;
    closing_flow = flow_of(3, 0);
  endtask

  // As above, but the weight-4 source keeps its credit unsent, so it sits at
  // its own cap for good. After one wait of 127 cycles it holds no round, and
  // the other three take the egress's one write a cycle between them.
  task automatic test_cap_hold();
    int weights[4];
    longint start;
    real rate;
    weights = '{1, 1, 2, 0};
    segment_min = 39;
    segment_max = 39;
    min_flight = 40;
    parallel_send = 1;
    drain_percent = 100;
    for (int s = 0; s < 4; s++) table_write(flow_of(s, 0), (s == 3) ? 4 : weights[s]);
    unsent[flow_of(3, 0)] = 1;
    traffic_on = 1;
    for (int s = 0; s < 4; s++) begin
      backlog[flow_of(s, 0)] = 1 << 30;
      window[flow_of(s, 0)]  = 128;
    end
    run(4000);
    $display("cycle %0d: source 3 holds %0d credits unsent against a cap of %0d", cycle,
             grant_seen[flow_of(3, 0)], cfg.source_cap);
    if (grant_seen[flow_of(3, 0)] + 39 <= int'(cfg.source_cap))
      error("source 3 is not held by its cap");
    start = cycle;
    measure_shares(0, weights, 20000);
    rate = 20000.0 / real'(cycle - start);
    $display("sources 0 to 2 granted 20000 cells in %0d cycles, %0.4f a cycle", cycle - start,
             rate);
    if (rate < 0.95) error($sformatf("the capped source held the others to %0.4f a cycle", rate));
    unsent[flow_of(3, 0)] = 0;
    segment_min = 1;
    parallel_send = 0;
    closing_flow = flow_of(3, 0);
  endtask

  task automatic test_strict();
    int start[NUM_CLASSES];
    set_pool(32);
    segment_max = 6;
    traffic_on = 1;
    backlog[flow_of(1, 7)] = 1 << 30;
    backlog[flow_of(2, 6)] = 1 << 30;
    backlog[flow_of(3, 0)] = 1 << 30;
    backlog[flow_of(0, 0)] = 1 << 30;
    for (int f = 0; f < flow_count; f++) window[f] = 128;
    run(300);
    for (int c = 0; c < NUM_CLASSES; c++) start[c] = 0;
    for (int f = 0; f < flow_count; f++) start[f%NUM_CLASSES] += granted_cells[f];
    run(4000);
    begin
      int now[NUM_CLASSES];
      for (int c = 0; c < NUM_CLASSES; c++) now[c] = 0;
      for (int f = 0; f < flow_count; f++) now[f%NUM_CLASSES] += granted_cells[f];
      $display("class 7 %0d, class 6 %0d, class 0 %0d cells", now[7] - start[7], now[6] - start[6],
               now[0] - start[0]);
      if (now[7] - start[7] < 1000) error("class 7 starved");
      if (now[6] != start[6] || now[0] != start[0])
        error("a lower class was granted while class 7 waited");
    end
    // Class 7 stops: class 6 takes over, class 0 still waits
    backlog[flow_of(1, 7)] = 0;
    run(500);
    for (int c = 0; c < NUM_CLASSES; c++) start[c] = 0;
    for (int f = 0; f < flow_count; f++) start[f%NUM_CLASSES] += granted_cells[f];
    run(3000);
    begin
      int now[NUM_CLASSES];
      for (int c = 0; c < NUM_CLASSES; c++) now[c] = 0;
      for (int f = 0; f < flow_count; f++) now[f%NUM_CLASSES] += granted_cells[f];
      $display("class 6 %0d, class 0 %0d cells", now[6] - start[6], now[0] - start[0]);
      if (now[6] - start[6] < 1000) error("class 6 starved");
      if (now[0] != start[0]) error("class 0 was granted while class 6 waited");
    end
    backlog[flow_of(2, 6)] = 0;
    run(3000);
    if (granted_cells[flow_of(3, 0)] == 0 || granted_cells[flow_of(0, 0)] == 0)
      error("class 0 never served");
    drain(20000);
    full_pool_check(flow_of(0, 5));
  endtask

  // Flow that the drain and full pool check at the end of a test use, for the
  // tests that leave them to the end of the run
  int closing_flow = -1;

  // Every request granted and every credit ended or returned
  function automatic bit settled();
    if (in_flight.size() > 0) return 0;
    for (int f = 0; f < flow_count; f++) begin
      if (grant_seen[f] != ended[f] + returned[f] || req_total[f] != grant_seen[f]) return 0;
    end
    return 1;
  endfunction

  // Cells granted per class since the counts were taken
  int class_mark[NUM_CLASSES];

  function automatic void mark_classes();
    for (int c = 0; c < NUM_CLASSES; c++) class_mark[c] = 0;
    for (int f = 0; f < flow_count; f++) class_mark[f%NUM_CLASSES] -= granted_cells[f];
  endfunction

  function automatic int class_granted(int traffic_class);
    int sum;
    sum = class_mark[traffic_class];
    for (int s = 0; s < source_count; s++) sum += granted_cells[flow_of(s, traffic_class)];
    return sum;
  endfunction

  // A strict flow that cannot be granted, first for a request above the pool
  // and then for its own source cap, must not stop the classes below it
  task automatic test_strict_block();
    int alone;
    int blocked;
    int strict_cells;
    set_pool(96);
    cfg.source_cap = 14'd96;
    drain_percent = 100;
    min_flight = 200;
    segment_min = 8;
    segment_max = 8;
    traffic_on = 1;
    for (int f = 0; f < flow_count; f++) window[f] = 32;
    backlog[flow_of(2, 0)] = 1 << 30;
    backlog[flow_of(3, 0)] = 1 << 30;
    backlog[flow_of(0, 6)] = 1 << 30;
    run(1000);
    mark_classes();
    run(4000);
    alone = class_granted(0) + class_granted(6);
    $display("classes 6 and 0 alone: %0d cells in 4000 cycles", alone);

    // One class 7 segment of 120 cells, above the pool
    req_total[flow_of(1, 7)] += 120;
    seg_ends[flow_of(1, 7)].push_back(req_total[flow_of(1, 7)]);
    sent_request[flow_of(1, 7)] = 0;
    run(500);
    mark_classes();
    run(4000);
    blocked = class_granted(0) + class_granted(6);
    $display("with class 7 above the pool: %0d cells in 4000 cycles", blocked);
    if (class_granted(7) != 0) error("a request above the pool was granted");
    if (blocked * 10 < alone * 9) error("a class 7 request above the pool held back lower classes");

    // Raising the pool lets the parked request through
    set_pool(352);
    cfg.source_cap = 14'd176;
    run(3000);
    if (grant_seen[flow_of(1, 7)] != req_total[flow_of(1, 7)])
      error("the class 7 request was not granted after the pool was raised");
    else $display("class 7 request granted after the pool was raised");

    // Let every request be granted and every credit end before the limits
    // are lowered
    backlog[flow_of(2, 0)] = 0;
    backlog[flow_of(3, 0)] = 0;
    backlog[flow_of(0, 6)] = 0;
    begin
      int waited;
      waited = 0;
      while (!settled() && waited < 20000) begin
        run(1);
        waited++;
      end
      if (!settled()) error("credits still outstanding before the limits were lowered");
    end
    backlog[flow_of(2, 0)] = 1 << 30;
    backlog[flow_of(3, 0)] = 1 << 30;
    backlog[flow_of(0, 6)] = 1 << 30;

    // A class 7 flow held by its own source cap leaves the rest of the pool.
    // With a credit life of 200 to 220 cycles after a cell is sent, class 7
    // gets at least one 16-cell segment per 300 cycles and the lower classes
    // at least half of the 72 cells of pool it leaves per 220 cycles.
    set_pool(96);
    cfg.source_cap = 14'd24;
    segment_min = 16;
    segment_max = 16;
    backlog[flow_of(1, 7)] = 1 << 30;
    run(1000);
    mark_classes();
    run(4000);
    blocked = class_granted(0) + class_granted(6);
    strict_cells = class_granted(7);
    $display("with class 7 at its cap: class 7 %0d cells, classes 6 and 0 %0d cells", strict_cells,
             blocked);
    if (strict_cells < 4000 / 300 * 16) error("class 7 starved while at its cap");
    if (blocked < 4000 / 220 * 36) error("class 7 at its own cap held back lower classes");
    min_flight = 4;
    backlog[flow_of(1, 7)] = 0;
    backlog[flow_of(2, 0)] = 0;
    backlog[flow_of(3, 0)] = 0;
    backlog[flow_of(0, 6)] = 0;
    segment_min = 1;
    closing_flow = flow_of(1, 7);
  endtask


  // Cells granted to a set of flows since a mark
  function automatic int cells_of(int flows[$]);
    int sum;
    sum = 0;
    foreach (flows[i]) sum += granted_cells[flows[i]];
    return sum;
  endfunction

  // A flow held by its own cap, first weighted and then strict, beside flows
  // that can be granted: grants to the others never stop
  task automatic test_cap_beside();
    int others[$];
    int capped[2];
    int start;
    longint gap;
    capped = '{flow_of(3, 0), flow_of(3, 7)};
    others = '{flow_of(0, 0), flow_of(1, 0), flow_of(2, 6)};
    cfg.source_cap = 14'd64;
    segment_min = 16;
    segment_max = 16;
    min_flight = 40;
    parallel_send = 1;
    drain_percent = 100;
    traffic_on = 1;
    for (int f = 0; f < flow_count; f++) window[f] = 64;
    foreach (others[i]) backlog[others[i]] = 1 << 30;
    for (int round = 0; round < 2; round++) begin
      int f;
      f = capped[round];
      unsent[f] = 1;
      backlog[f] = 1 << 30;
      run(2000);
      $display("flow %0d holds %0d credits unsent against a cap of %0d", f,
               grant_seen[f] - ended[f] - returned[f], cfg.source_cap);
      if (grant_seen[f] - ended[f] - returned[f] + 16 <= int'(cfg.source_cap))
        error($sformatf("flow %0d is not held by its cap", f));
      start = cells_of(others);
      gap = 0;
      for (int t = 0; t < 4000; t++) begin
        longint latest;
        run(1);
        latest = 0;
        foreach (others[i]) if (last_grant_cycle[others[i]] > latest) latest = last_grant_cycle[others[i]];
        if (cycle - latest > gap) gap = cycle - latest;
      end
      $display("flow %0d capped: others granted %0d cells in 4000 cycles, longest gap %0d cycles",
               f, cells_of(others) - start, gap);
      if (gap > 100) error($sformatf("grants to the others stopped for %0d cycles", gap));
      if (cells_of(others) - start < 3800)
        error($sformatf("the others got %0d cells in 4000 cycles", cells_of(others) - start));
      unsent[f] = 0;
      backlog[f] = 0;
    end
    foreach (others[i]) backlog[others[i]] = 0;
    parallel_send = 0;
    segment_min = 1;
    closing_flow = flow_of(0, 0);
  endtask

  // A flow at its class limit stops its own class and no other
  task automatic test_class_block();
    int alone[NUM_CLASSES];
    int held[NUM_CLASSES];
    int classes[3];
    classes = '{0, 1, 7};
    cfg.class_limit[0] = 14'd64;
    segment_min = 8;
    segment_max = 8;
    min_flight = 20;
    parallel_send = 1;
    drain_percent = 100;
    traffic_on = 1;
    for (int f = 0; f < flow_count; f++) window[f] = 32;
    // Class 7 takes about a third of the egress, so the others have room
    window[flow_of(3, 7)] = 8;
    backlog[flow_of(0, 0)] = 1 << 30;
    backlog[flow_of(1, 0)] = 1 << 30;
    backlog[flow_of(2, 1)] = 1 << 30;
    backlog[flow_of(3, 7)] = 1 << 30;
    run(1000);
    mark_classes();
    run(4000);
    foreach (classes[i]) alone[classes[i]] = class_granted(classes[i]);
    $display("free: class 0 %0d, class 1 %0d, class 7 %0d cells", alone[0], alone[1], alone[7]);

    // Class 0 cells stay in the egress, so class 0 reaches its limit
    drain_hold[0] = 1;
    run(1000);
    mark_classes();
    run(4000);
    foreach (classes[i]) held[classes[i]] = class_granted(classes[i]);
    $display("class 0 at its limit: class 0 %0d, class 1 %0d, class 7 %0d cells", held[0], held[1],
             held[7]);
    if (held[0] != 0) error("class 0 granted beyond its limit");
    if (held[1] * 10 < alone[1] * 9) error("class 1 held back by the class 0 limit");
    if (held[7] * 10 < alone[7] * 9) error("class 7 held back by the class 0 limit");

    // Class 0 moves again once its cells drain
    drain_hold[0] = 0;
    mark_classes();
    run(2000);
    if (class_granted(0) == 0) error("class 0 not granted after its cells drained");
    for (int f = 0; f < flow_count; f++) backlog[f] = 0;
    parallel_send = 0;
    segment_min = 1;
    closing_flow = flow_of(0, 0);
  endtask

  // A 39-cell segment among 16-cell ones at the total limit gets its share
  task automatic test_total_mix();
    share_class = 0;
    share_weights = '{1, 1, 1, 1};
    cfg.total_limit = 14'd96;
    cfg.source_cap = 14'd352;
    min_flight = 20;
    parallel_send = 1;
    drain_percent = 60;
    traffic_on = 1;
    for (int s = 0; s < 4; s++) begin
      backlog[flow_of(s, 0)] = 1 << 30;
      window[flow_of(s, 0)] = 64;
    end
    // Source 0 sends 39-cell segments, the others 16-cell ones
    segment_min = 16;
    segment_max = 16;
    backlog[flow_of(0, 0)] = 0;
    add_segment(flow_of(0, 0), 39);
    add_segment(flow_of(0, 0), 39);
    run(2000);
    start_share_model();
    while (share_total() < 20000) begin
      // Keep two 39-cell segments requested ahead of the grant
      if (req_total[flow_of(0, 0)] - grant_seen[flow_of(0, 0)] < 78) add_segment(flow_of(0, 0), 39);
      run(1);
    end
    share_model_on = 0;
    check_model_shares();
    for (int f = 0; f < flow_count; f++) backlog[f] = 0;
    parallel_send = 0;
    segment_min = 1;
    closing_flow = flow_of(1, 0);
  endtask

  function automatic void check_model_shares();
    int total;
    total = share_total();
    for (int s = 0; s < 4; s++) begin
      real share;
      real want;
      share = real'(share_cells[s]) / real'(total);
      want  = share_expected[s] / real'(total);
      $display("source %0d weight %0d: share %0.4f, expected %0.4f", s, share_weights[s], share,
               want);
      if (share < want * 0.98 || share > want * 1.02)
        error($sformatf("source %0d share %0.4f outside 2%% of %0.4f", s, share, want));
    end
  endfunction

  // DWRR 1:1:2:4 with the weight-4 source held at its cap for part of the
  // window
  task automatic test_dwrr_capped();
    share_class = 2;
    share_weights = '{1, 1, 2, 4};
    set_pool(96);
    cfg.source_cap = 14'd80;
    segment_max = 4;
    for (int s = 0; s < 4; s++) table_write(flow_of(s, 2), share_weights[s]);
    traffic_on = 1;
    for (int s = 0; s < 4; s++) begin
      backlog[flow_of(s, 2)] = 1 << 30;
      window[flow_of(s, 2)]  = 32;
    end
    run(2000);
    start_share_model();
    while (share_total() < 20000) begin
      int total;
      total = share_total();
      if (unsent[flow_of(3, 2)] != (total >= 6000 && total < 12000)) begin
        $display("cycle %0d: %0d cells, source 3 %0d against %0.1f expected, %s", cycle, total,
                 share_cells[3], share_expected[3], unsent[flow_of(3, 2)] ? "sends again" :
                 "keeps its credit");
      end
      unsent[flow_of(3, 2)] = total >= 6000 && total < 12000;
      run(1);
    end
    share_model_on = 0;
    unsent[flow_of(3, 2)] = 0;
    check_model_shares();
    closing_flow = flow_of(2, 2);
  endtask

  // Credits outstanding of the flows of one class
  function automatic int class_outstanding(int traffic_class);
    int sum;
    sum = 0;
    for (int source = 0; source < source_count; source++) begin
      int f;
      f = flow_of(source, traffic_class);
      sum += grant_seen[f] - ended[f] - returned[f];
    end
    return sum;
  endfunction

  // The pool follows the UP links, and credit above a shrunken pool is not
  // reclaimed but ends before the next grant
  task automatic test_pool_links();
    int levels[4];
    int links[4];
    levels = '{8, 4, 8, 1};
    links = '{'hff, 'h0f, 'hff, 'h10};
    cfg.credit_pool = 14'd44;
    cfg.source_cap = 14'd352;
    cfg.total_limit = 14'd1024;
    for (int c = 0; c < NUM_CLASSES; c++) cfg.class_limit[c] = 14'd1024;
    segment_min = 4;
    segment_max = 4;
    traffic_on = 1;
    for (int s = 0; s < 4; s++) begin
      backlog[flow_of(s, 1)] = 1 << 30;
      window[flow_of(s, 1)] = 128;
      unsent[flow_of(s, 1)] = 1;
    end
    parallel_send = 1;
    min_flight = 30;
    drain_percent = 100;
    for (int step_index = 0; step_index < 4; step_index++) begin
      int outstanding;
      int prior;
      link_up = NUM_PLANES'(links[step_index]);
      prior = class_outstanding(1);
      // Sources keep their credit for a while, then send it
      run(600);
      outstanding = class_outstanding(1);
      $display("%0d links up: pool %0d, %0d credits outstanding, %0d before", levels[step_index],
               pool_cells(), outstanding, prior);
      if (prior >= pool_cells() ? outstanding != prior :
          (outstanding > pool_cells() || outstanding <= pool_cells() - 4))
        error($sformatf("%0d credits outstanding with a pool of %0d and %0d before the change",
                        outstanding, pool_cells(), prior));
      for (int s = 0; s < 4; s++) unsent[flow_of(s, 1)] = 0;
      run(100);
      for (int s = 0; s < 4; s++) unsent[flow_of(s, 1)] = 1;
      run(600);
      outstanding = class_outstanding(1);
      $display("after sending: %0d credits outstanding", outstanding);
      // Credits end one by one and grants are 4-cell segments
      if (outstanding > pool_cells() || outstanding <= pool_cells() - 4)
        error($sformatf("%0d credits outstanding settle against a pool of %0d", outstanding,
                        pool_cells()));
    end
    for (int s = 0; s < 4; s++) begin
      unsent[flow_of(s, 1)] = 0;
      backlog[flow_of(s, 1)] = 0;
    end
    link_up = '1;
    parallel_send = 0;
    segment_min = 1;
    closing_flow = flow_of(0, 1);
  endtask

  // A register write that raises a limit wakes the flow parked on it
  localparam int WAKE_BOUND = 24;

  task automatic wait_grant(int f, string what);
    longint start;
    start = cycle;
    while (grant_seen[f] != req_total[f] && cycle - start < 1000) run(1);
    $display("%s: granted %0d cycles after the write", what, cycle - start);
    if (grant_seen[f] != req_total[f]) error({what, ": never granted"});
    else if (cycle - start > WAKE_BOUND)
      error($sformatf("%s: granted %0d cycles after the write, bound %0d", what, cycle - start,
                      WAKE_BOUND));
  endtask

  task automatic test_limit_wake();
    int strict_flow;
    int weighted_flow;
    strict_flow = flow_of(1, 7);
    weighted_flow = flow_of(2, 3);
    cfg.class_limit[7] = 14'd32;
    cfg.source_cap = 14'd40;
    drain_percent = 100;
    segment_min = 4;
    segment_max = 4;
    traffic_on = 1;
    for (int f = 0; f < flow_count; f++) window[f] = 128;
    backlog[flow_of(0, 0)] = 1 << 30;
    backlog[flow_of(3, 5)] = 1 << 30;
    // One segment above the class 7 limit, one above the source cap
    add_segment(strict_flow, 36);
    add_segment(weighted_flow, 60);
    run(3000);
    if (grant_seen[strict_flow] != 0 || grant_seen[weighted_flow] != 0)
      error("a segment above its limit was granted");
    cfg.class_limit[7] = 14'd512;
    wait_grant(strict_flow, "class 7 limit raised");
    run(500);
    cfg.source_cap = 14'd176;
    wait_grant(weighted_flow, "source cap raised");
    backlog[flow_of(0, 0)] = 0;
    backlog[flow_of(3, 5)] = 0;
    run(2000);
    // The pool raised by a link that comes up
    for (int f = 0; f < flow_count; f++) backlog[f] = 0;
    drain(20000);
    link_up = NUM_PLANES'(1);
    run(100);
    add_segment(flow_of(0, 6), 60);
    run(500);
    if (grant_seen[flow_of(0, 6)] != 0) error("a segment above the pool was granted");
    link_up = NUM_PLANES'(3);
    wait_grant(flow_of(0, 6), "second link up");
    link_up = '1;
    segment_min = 1;
    closing_flow = flow_of(0, 0);
  endtask

  task automatic test_refresh();
    int earlier[NUM_FLOWS];
    cfg.refresh_interval = 16'd100;
    traffic_on = 1;
    for (int f = 0; f < 6; f++) begin
      backlog[f*5] = 12;
    end
    send_percent = 0;
    run(300);
    for (int f = 0; f < flow_count; f++) earlier[f] = refreshes[f];
    run(2000);
    for (int f = 0; f < 6; f++) begin
      int n;
      n = refreshes[f*5] - earlier[f*5];
      $display("flow %0d: grant %0d repeated %0d times in 2000 cycles", f * 5, grant_seen[f*5], n);
      if (grant_seen[f*5] == 0) error($sformatf("flow %0d never granted", f * 5));
      if (n < 2000 / (int'(cfg.refresh_interval) + NUM_FLOWS) - 1)
        error($sformatf("flow %0d refreshed %0d times", f * 5, n));
    end
    send_percent = 100;
    drain(20000);
    full_pool_check(flow_of(3, 1));
  endtask

  // Resend time of every grant entry at the refresh interval under test.
  // Each flow is granted once, then kept changing or left alone; the gap
  // between two entries of a flow and the wait of a changed total are measured
  // against the interval, from the outputs and the grant write alone.
  longint last_entry[NUM_FLOWS];
  longint worst_gap;
  int worst_gap_flow;
  longint change_at[NUM_FLOWS];
  longint worst_change;
  bit measuring = 0;

  always @(posedge clk) begin
    if (rst_n && measuring) begin
      if (credit_hub_entry_valid && credit_hub_entry_ready) begin
        addr_entry_t body;
        int f;
        body = addr_entry_t'(credit_hub_entry.body);
        f = int'(body.dst_fi) * NUM_CLASSES + int'(body.traffic_class);
        if (last_entry[f] >= 0 && cycle - last_entry[f] > worst_gap) begin
          worst_gap = cycle - last_entry[f];
          worst_gap_flow = f;
        end
        last_entry[f] = cycle;
        if (change_at[f] >= 0) begin
          if (cycle - change_at[f] > worst_change) worst_change = cycle - change_at[f];
          change_at[f] = -1;
        end
      end
      if (dut.grant_wr_valid && change_at[dut.grant_wr_flow] < 0) begin
        change_at[dut.grant_wr_flow] = cycle;
      end
    end
  end

  // With +beat_entries the hub takes what the control slots leave when every
  // data slot carries a cell: eight links with that many addressed entries in
  // each control beat, of which the credit scheduler gets every third turn.
  // Without it the hub takes an entry every cycle.
  task automatic test_refresh_full();
    int interval;
    int segment;
    int beat_entries;
    longint change_bound;
    if (!$value$plusargs("interval=%d", interval)) interval = 4096;
    if (!$value$plusargs("segment=%d", segment)) segment = 16;
    if (!$value$plusargs("beat_entries=%d", beat_entries)) beat_entries = 0;
    hub_entries = 8 * beat_entries;
    // A changed total waits at most two slots for each changed flow ahead of
    // it, and one flow of every source keeps changing
    change_bound = 2 * NUM_FI + 8;
    if (hub_entries > 0) change_bound = (change_bound * 3 * FRAME_CYCLES + hub_entries - 1) / hub_entries;
    cfg.refresh_interval = 16'(interval);
    traffic_on = 1;
    send_percent = 100;
    $display("%0d flows, refresh interval %0d, segments up to %0d cells, hub %0s", NUM_FLOWS,
             interval, segment, (hub_entries > 0) ? $sformatf(
             "taking %0d entries in %0d cycles", hub_entries, 3 * FRAME_CYCLES) : "taking every cycle");

    // Grant every flow once
    segment_max = 4;
    for (int f = 0; f < flow_count; f++) backlog[f] = 4;
    run(6000);
    for (int f = 0; f < flow_count; f++) begin
      if (grant_seen[f] == 0) error($sformatf("flow %0d never granted", f));
      last_entry[f] = -1;
      change_at[f]  = -1;
    end

    // Keep one weighted flow of every source changing, and measure
    segment_max = segment;
    for (int source = 0; source < source_count; source++) begin
      backlog[flow_of(source, source % 6)] = 1 << 30;
    end
    worst_gap = 0;
    worst_change = 0;
    measuring = 1;
    run(8 * interval + 4000);
    measuring = 0;
    for (int f = 0; f < flow_count; f++) begin
      if (last_entry[f] < 0) error($sformatf("flow %0d never resent", f));
    end
    $display("%0d grants seen; worst resend time %0d cycles (flow %0d), worst wait of a changed total %0d cycles",
             grants_seen, worst_gap, worst_gap_flow, worst_change);
    if (worst_gap > interval) begin
      error($sformatf("a grant entry waited %0d cycles, over the interval of %0d", worst_gap,
                      interval));
    end
    if (worst_change > change_bound) begin
      error($sformatf("a changed grant total waited %0d cycles, over %0d", worst_change,
                      change_bound));
    end
    hub_entries = 0;
    drain(40000);
  endtask

  // Grant after a flush (credit protocol chapter, counterexample tests): the
  // flush comes in the cycle after stage 1 picked a flow of the source
  int watch_source = -1;
  int watched_entries = 0;

  always @(posedge clk) begin
    if (rst_n && watch_source >= 0 && credit_hub_entry_valid && credit_hub_entry_ready) begin
      addr_entry_t body;
      grant_payload_t payload;
      body = addr_entry_t'(credit_hub_entry.body);
      payload = grant_payload_t'(body.payload);
      if (int'(body.dst_fi) == watch_source) begin
        watched_entries++;
        if (payload.grant_total != '0) begin
          error($sformatf("grant total %0d sent to flushed source %0d", payload.grant_total,
                          watch_source));
        end
      end
    end
  end

  task automatic test_flush_after_pick();
    int victim;
    int waited;
    victim = 1;
    set_pool(64);
    traffic_on = 1;
    check_reports = 0;
    for (int f = 0; f < flow_count; f++) backlog[f] = 1 << 30;
    run(2000);

    // Wait for stage 1 to pick a flow of the victim
    waited = 0;
    forever begin
      step();
      @(negedge clk);
      if (dut.pick_take && int'(dut.pick_flow) / NUM_CLASSES == victim) break;
      @(posedge clk);
      waited++;
      if (waited > 5000) begin
        error("stage 1 never picked a flow of the victim");
        break;
      end
    end
    @(posedge clk);
    $display("cycle %0d: flush of source %0d in the cycle after its pick", cycle, victim);
    for (int c = 0; c < NUM_CLASSES; c++) frozen[flow_of(victim, c)] = 1;
    idle_inputs();
    flush_valid  <= 1'b1;
    flush_source <= FI_ID_WIDTH'(victim);
    @(posedge clk);
    while (!flush_ready) @(posedge clk);
    flush_valid <= 1'b0;

    // Entries queued toward the hub before the flush ends may still leave
    @(posedge clk);
    while (!flush_ready) @(posedge clk);
    repeat (8) @(posedge clk);
    watch_source = victim;
    run(3000);
    $display("%0d entries to the flushed source after the flush", watched_entries);
    watch_source = -1;

    // The source starts again from zero
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int f;
      f = flow_of(victim, c);
      req_total[f] = 0;
      seg_ends[f].delete();
      grant_seen[f] = 0;
      sent[f] = 0;
      ended[f] = 0;
      returned[f] = 0;
      history[f].delete();
      sent_request[f] = 1;
      sent_status[f] = 1;
      frozen[f] = 0;
    end
    run(3000);
    drain(20000);
    full_pool_check(flow_of(victim, 2));
  endtask

  task automatic test_flush();
    int victim;
    victim = 2;
    set_pool(64);
    traffic_on = 1;
    check_reports = 0;
    for (int f = 0; f < flow_count; f++) backlog[f] = 1 << 30;
    run(3000);
    // The source restarts: its cells in flight are dropped without a credit end
    for (int c = 0; c < NUM_CLASSES; c++) frozen[flow_of(victim, c)] = 1;
    idle_inputs();
    flush_valid  <= 1'b1;
    flush_source <= FI_ID_WIDTH'(victim);
    @(posedge clk);
    while (!flush_ready) @(posedge clk);
    flush_valid <= 1'b0;
    run(40);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int f;
      f = flow_of(victim, c);
      req_total[f] = 0;
      seg_ends[f].delete();
      grant_seen[f] = 0;
      sent[f] = 0;
      ended[f] = 0;
      returned[f] = 0;
      history[f].delete();
      sent_request[f] = 1;
      sent_status[f] = 1;
      frozen[f] = 0;
    end
    run(3000);
    drain(20000);
    full_pool_check(flow_of(victim, 4));
  endtask

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("credit scheduler test %s, seed %0d", test_name, seed);
    set_defaults();
    check_reports = 1;
    traffic_on = 0;
    credit_hub_entry_ready = 1'b1;
    egress_credit_occupancy = '0;
    table_req_valid = 1'b0;
    table_req = '0;
    flush_valid = 1'b0;
    flush_source = '0;
    hub_credit_entry_valid = 1'b0;
    hub_credit_entry = '0;
    egress_credit_end_valid = 1'b0;
    egress_credit_end = '0;
    do_reset();
    case (test_name)
      "random": test_random(0);
      "reset": test_random(1);
      "dwrr": test_dwrr(0);
      "weight": test_dwrr(1);
      "dwrr_backlog": test_dwrr_backlog();
      "cap_hold": test_cap_hold();
      "strict": test_strict();
      "strict_block": test_strict_block();
      "refresh": test_refresh();
      "flush": test_flush();
      "flush_after_pick": test_flush_after_pick();
      "refresh_full": test_refresh_full();
      "cap_beside": test_cap_beside();
      "class_block": test_class_block();
      "total_mix": test_total_mix();
      "dwrr_capped": test_dwrr_capped();
      "pool_links": test_pool_links();
      "limit_wake": test_limit_wake();
      default: error({"unknown test ", test_name});
    endcase
    if (closing_flow >= 0) begin
      drain(20000);
      full_pool_check(closing_flow);
    end
    idle_inputs();
    repeat (10) @(posedge clk);
    if (check_reports && (expect_status.size() > 0 || expect_discard.size() > 0)) begin
      error(
          $sformatf(
          "%0d status and %0d discard reports missing", expect_status.size(), expect_discard.size()
          ));
    end
    if (errors != 0) begin
      $display("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
