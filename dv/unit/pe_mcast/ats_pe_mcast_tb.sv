// PE multicast admission testbench

// The FI models update their counts in order inside one clocked process
/* verilator lint_off BLKSEQ */
module ats_pe_mcast_tb;
  import ats_pkg::*;
  import ats_common_tb_pkg::*;

  localparam int NUM_LINKS = 4;
  localparam int PE_CELLS = 1024;
  localparam int MAX_CYCLES = 200000;
  localparam int FI_DELAY = 40;
  localparam int CELL_GAP = 10;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  frame_t frame;

  logic [NUM_LINKS-1:0] beat_valid;
  cell_beat_t [NUM_LINKS-1:0] beat;
  logic [NUM_LINKS-1:0] up;
  pe_route_t [MAX_FI-1:0] route_table;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] uc_over;
  logic [NUM_LINKS-1:0] room;
  logic [CELL_COUNT_WIDTH-1:0] cap;
  logic [$clog2(PE_CELLS+1)-1:0] freed;
  logic [$clog2(PE_CELLS+1)-1:0] free_cells;
  logic [NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] allow_total;
  logic [NUM_LINKS-1:0][PE_MCAST_WINDOW_WIDTH-1:0] allow_outstanding;
  logic [CELL_COUNT_WIDTH-1:0] committed;

  logic [NUM_LINKS-1:0] start_valid;
  pe_cell_desc_t [NUM_LINKS-1:0] start;
  logic [NUM_LINKS-1:0][BEAT_WIDTH-1:0] start_beat;
  logic [NUM_LINKS-1:0] start_good;
  logic [NUM_LINKS-1:0] accepted;
  logic [NUM_LINKS-1:0] header_drop;
  logic [NUM_LINKS-1:0] down_drop;
  logic [NUM_LINKS-1:0] elastic_drop;
  logic [NUM_LINKS-1:0] refused;
  pe_cell_desc_t [NUM_LINKS-1:0] refused_desc;
  logic [NUM_LINKS-1:0] arrival;
  logic [NUM_LINKS-1:0][SEG_LEN_WIDTH-1:0] charge;
  logic [NUM_LINKS-1:0] reserve;
  logic [NUM_LINKS-1:0][SEG_LEN_WIDTH-1:0] allow_release;
  logic [NUM_LINKS-1:0] no_allowance;
  logic [NUM_LINKS-1:0] room_drop;

  // FI models: the total each one has seen, cells sent, and the segment it sends
  tb_random rng;
  int errors;
  longint cycle;
  logic [CREDIT_COUNT_WIDTH-1:0] seen_q[NUM_LINKS][FI_DELAY];
  logic [CREDIT_COUNT_WIDTH-1:0] sent[NUM_LINKS];
  int seg_left[NUM_LINKS];
  int seg_len[NUM_LINKS];
  bit seg_covered[NUM_LINKS];
  int gap[NUM_LINKS];
  int beat_index[NUM_LINKS];
  cell_header_t header_q[NUM_LINKS];
  bit fi_on[NUM_LINKS];
  bit fi_cheat[NUM_LINKS];
  int charge_due[NUM_LINKS];
  int lose_percent;
  int lost[NUM_LINKS];
  int max_len;
  int free_percent;
  bit rows_off;

  // Counts
  int held;
  int received[NUM_LINKS];
  int expected_starts[NUM_LINKS];
  int starts[NUM_LINKS];
  int closes[NUM_LINKS];
  int segments_sent[NUM_LINKS];
  int segments_dropped[NUM_LINKS];
  int no_allowance_events[NUM_LINKS];
  int room_events[NUM_LINKS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ats_frame_timer u_frame_timer (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_cycle    (frame.frame_cycle),
      .control_slot   (frame.control_slot),
      .data_slot      (frame.data_slot),
      .data_slot_index(frame.data_slot_index)
  );

  for (genvar link = 0; link < NUM_LINKS; link++) begin : gen_input
    ats_pe_input #(
        .NUM_LINKS (NUM_LINKS),
        .LINK_INDEX(link)
    ) dut_input (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .frame                   (frame),
        .link_input_beat_valid   (beat_valid[link]),
        .link_input_beat         (beat[link]),
        .link_input_cell_good    (1'b1),
        .route_input_table       (route_table),
        .link_input_up           (up),
        .buffer_input_uc_over    (uc_over),
        .allow_input_outstanding (allow_outstanding[link]),
        .buffer_input_mcast_room (room[link]),
        .input_buffer_start_valid(start_valid[link]),
        .input_buffer_start      (start[link]),
        .input_buffer_beat       (start_beat[link]),
        .input_buffer_good       (start_good[link]),
        .input_cell_accepted     (accepted[link]),
        .input_header_drop       (header_drop[link]),
        .input_down_drop         (down_drop[link]),
        .input_elastic_drop      (elastic_drop[link]),
        .input_uc_refused        (refused[link]),
        .input_refused_desc      (refused_desc[link]),
        .input_mcast_arrival     (arrival[link]),
        .input_mcast_charge      (charge[link]),
        .input_mcast_reserve     (reserve[link]),
        .input_mcast_release     (allow_release[link]),
        .input_mcast_no_allowance(no_allowance[link]),
        .input_mcast_room_drop   (room_drop[link])
    );
  end

  ats_pe_mcast_allow #(
      .NUM_LINKS(NUM_LINKS),
      .PE_CELLS (PE_CELLS)
  ) dut_allow (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_mcast_cap          (cap),
      .link_allow_up          (up),
      .input_allow_arrival    (arrival),
      .input_allow_charge     (charge),
      .input_allow_reserve    (reserve),
      .input_allow_release    (allow_release),
      .buffer_allow_freed     (freed),
      .buffer_allow_free_cells(free_cells),
      .allow_total            (allow_total),
      .allow_outstanding      (allow_outstanding),
      .allow_committed        (committed)
  );

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  // Every window covers the longest segment, and a cap below one window acts as one
  function automatic int window();
    return PE_MCAST_WINDOW;
  endfunction

  function automatic int cap_in_force();
    return (int'(cap) < PE_MCAST_WINDOW) ? PE_MCAST_WINDOW : int'(cap);
  endfunction

  // Allowance the PE has given and not yet seen used, by the FI's own count
  function automatic int outstanding_model(int link);
    logic [CREDIT_COUNT_WIDTH-1:0] diff;
    diff = allow_total[link] - CREDIT_COUNT_WIDTH'(received[link]);
    return diff[CREDIT_COUNT_WIDTH-1] ? 0 : int'(diff);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= '0;
      freed <= '0;
    end else begin
      int pool;
      cycle++;

      // Cells the PE keeps, and close markers
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (start_valid[link]) begin
          if (!start[link].mcast) fail($sformatf("input %0d: unicast start", link));
          if (start[link].close_only) begin
            closes[link]++;
          end else begin
            starts[link]++;
            held++;
          end
        end
        // A first cell uses its whole segment when it arrives, a cycle after it is driven
        received[link] += charge_due[link];
        charge_due[link] = 0;
        // The FI takes the advertised total as used while the link is down
        if (!up[link]) received[link] = int'(allow_total[link]);
        if (no_allowance[link]) no_allowance_events[link]++;
        if (room_drop[link]) room_events[link]++;
        if (header_drop[link] || down_drop[link] || elastic_drop[link] || refused[link]) begin
          fail($sformatf(
               "input %0d: unexpected drop (header %0b down %0b elastic %0b refused %0b)",
               link,
               header_drop[link],
               down_drop[link],
               elastic_drop[link],
               refused[link]
               ));
        end
      end

      // Buffer model: held cells leave at random
      freed <= '0;
      if (held > 0 && rng.chance(free_percent)) begin
        int count;
        count = int'(rng.range(1, (held < 3) ? held : 3));
        held -= count;
        freed <= $bits(freed)'(count);
      end
      free_cells <= rows_off ? '0 : $bits(free_cells)'(PE_CELLS - held);

      // Allowance is never over-committed, counted from outside the unit
      pool = held;
      for (int link = 0; link < NUM_LINKS; link++) pool += up[link] ? outstanding_model(link) : 0;
      if (pool > cap_in_force() + NUM_LINKS * 4) begin
        fail($sformatf("pool of %0d over cap %0d", pool, cap_in_force()));
      end

      // FI models: start a segment only against allowance that covers it
      for (int link = 0; link < NUM_LINKS; link++) begin
        logic [CREDIT_COUNT_WIDTH-1:0] seen;
        logic [CREDIT_COUNT_WIDTH-1:0] avail;
        for (int age = FI_DELAY - 1; age > 0; age--) seen_q[link][age] = seen_q[link][age-1];
        seen_q[link][0] = allow_total[link];
        seen = seen_q[link][FI_DELAY-1];
        if (!up[link]) sent[link] = seen;
        avail = seen - sent[link];
        if (avail[CREDIT_COUNT_WIDTH-1]) avail = '0;
        beat_valid[link] <= 1'b0;
        if (beat_index[link] >= 0) begin
          logic [BEAT_WIDTH-1:0] data;
          data = rng.bits256();
          if (beat_index[link] == 0) data[CHUNK_WIDTH-1:0] = header_q[link];
          beat_valid[link] <= 1'b1;
          beat[link] <= '{
              sop: (beat_index[link] == 0),
              eop: (beat_index[link] == BEATS_PER_CELL - 1),
              data: data
          };
          beat_index[link]++;
          if (beat_index[link] == BEATS_PER_CELL) begin
            beat_index[link] = -1;
            gap[link] = CELL_GAP - BEATS_PER_CELL;
          end
        end else if (gap[link] > 0) begin
          gap[link]--;
        end else if (up[link] && (seg_left[link] > 0 || fi_on[link])) begin
          cell_header_t header;
          bit lose;
          if (seg_left[link] == 0) begin
            // A cheating FI sends window-long segments whatever it holds. No
            // top-up comes while it cheats, so the allowance left decides.
            seg_len[link] = fi_cheat[link] ? PE_MCAST_WINDOW : int'(rng.range(1, max_len));
            if (!fi_cheat[link] && int'(avail) < seg_len[link]) continue;
            seg_left[link] = seg_len[link];
            seg_covered[link] = !fi_cheat[link] || (outstanding_model(link) >= seg_len[link]);
            segments_sent[link]++;
            // A lane with no room drops the segment whole
            if (seg_covered[link] && room[link]) expected_starts[link] += seg_len[link];
            if (!seg_covered[link]) segments_dropped[link]++;
          end
          // A lost cell is counted as sent but never reaches the PE. First
          // and last cells are never lost, so the segment still closes.
          lose = (seg_left[link] < seg_len[link]) && (seg_left[link] > 1) &&
              rng.chance(lose_percent);
          if (lose) begin
            sent[link]++;
            seg_left[link]--;
            lost[link]++;
            expected_starts[link]--;
            gap[link] = CELL_GAP;
            continue;
          end
          header = '0;
          header.cell_type = CELL_MCAST;
          header.traffic_class = 3'(link);
          header.dest = DEST_WIDTH'(100 + link);
          header.seg_start = (seg_left[link] == seg_len[link]);
          header.seg_end = (seg_left[link] == 1);
          header.seg_len = header.seg_start ? SEG_LEN_WIDTH'(seg_len[link]) : '0;
          header_q[link] = header;
          if (header.seg_start) charge_due[link] = seg_len[link];
          sent[link]++;
          seg_left[link]--;
          beat_index[link] = 0;
        end
      end
    end
  end

  // Watchdog
  initial begin
    #1;
    wait (cycle >= longint'(MAX_CYCLES));
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic quiesce();
    for (int link = 0; link < NUM_LINKS; link++) fi_on[link] = 1'b0;
    run(200);
  endtask

  function automatic void check_starts(string name);
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (starts[link] != expected_starts[link]) begin
        fail($sformatf(
             "%s: input %0d kept %0d cells, expected %0d",
             name,
             link,
             starts[link],
             expected_starts[link]
             ));
      end
      if (no_allowance_events[link] != segments_dropped[link]) begin
        fail($sformatf(
             "%s: input %0d counted %0d segments without allowance, expected %0d",
             name,
             link,
             no_allowance_events[link],
             segments_dropped[link]
             ));
      end
    end
  endfunction

  // Every FI sends segments as its allowance allows, and the PE frees slowly,
  // so the pool is the limit most of the time
  task automatic scenario_pool();
    $display("[%0d] pool: four FIs against cap %0d", cycle, cap);
    max_len = 20;
    free_percent = 20;
    for (int link = 0; link < NUM_LINKS; link++) fi_on[link] = 1'b1;
    run(20000);
    quiesce();
    check_starts("pool");
    for (int link = 0; link < NUM_LINKS; link++) begin
      $display("  link %0d: %0d segments, %0d cells kept", link, segments_sent[link], starts[link]);
      if (segments_sent[link] < 20)
        fail($sformatf("pool: link %0d sent only %0d segments", link, segments_sent[link]));
    end
  endtask

  // A segment sent without allowance is dropped whole and counted once. The
  // buffer shows no free row, so no link is topped up meanwhile.
  task automatic scenario_no_allowance();
    $display("[%0d] no allowance: FI 2 ignores its allowance", cycle);
    free_percent = 50;
    rows_off = 1'b1;
    run(10);
    fi_cheat[2] = 1'b1;
    fi_on[2] = 1'b1;
    run(8000);
    quiesce();
    fi_cheat[2] = 1'b0;
    rows_off = 1'b0;
    lose_percent = 0;
    check_starts("no allowance");
    if (segments_dropped[2] < 4) fail("no allowance: too few segments went without allowance");
    $display("  %0d of %0d segments dropped", segments_dropped[2], segments_sent[2]);
  endtask

  // A link that leaves UP inside a segment gets a close marker, and its
  // allowance goes back to the pool for the other links
  task automatic scenario_link_down();
    int closes_before;
    int waited;
    $display("[%0d] link down inside a segment", cycle);
    max_len = 30;
    free_percent = 30;
    fi_on[1] = 1'b1;
    // Wait until the segment's first two cells are on their way
    do
      @(negedge clk);
    while (!(seg_left[1] > 2 && seg_len[1] - seg_left[1] >= 2 && beat_index[1] < 0));
    closes_before = closes[1];
    up[1] = 1'b0;
    fi_on[1] = 1'b0;
    // Cells not yet sent are never expected
    expected_starts[1] -= seg_left[1];
    seg_left[1] = 0;
    run(100);
    if (closes[1] != closes_before + 1) fail("link down: no close marker for the open segment");
    if (starts[1] != expected_starts[1]) fail("link down: cells kept after the link went down");
    for (int link = 0; link < NUM_LINKS; link++) if (link != 1) fi_on[link] = 1'b1;
    run(3000);
    quiesce();
    // The pool holds two windows, so link 1 waits for an idle one to be taken
    // back after its grace time, and a holder may just have been topped up
    // before it waits
    up[1] = 1'b1;
    waited = 0;
    while (outstanding_model(1) != window() && waited < 4 * 2048 + 500) begin
      run(1);
      waited++;
    end
    $display("  link 1 had its window %0d cycles after it came back", waited);
    if (outstanding_model(1) != window()) begin
      fail($sformatf(
           "link down: link 1 holds %0d after it came back, expected %0d",
           outstanding_model(
               1
           ),
           window()
           ));
    end
    check_starts("link down");
  endtask

  // Two links hold the pool and stay idle while a third waits: one of them
  // gives its allowance back after the idle time
  task automatic scenario_idle_reclaim();
    int waiting;
    int kept_before;
    $display("[%0d] idle allowance taken back", cycle);
    free_percent = 100;
    run(500);
    waiting = -1;
    for (int link = 0; link < NUM_LINKS; link++) begin
      $display("  link %0d holds %0d", link, outstanding_model(link));
      if (outstanding_model(link) == 0) waiting = link;
    end
    if (waiting < 0) begin
      fail("idle reclaim: every link holds allowance with a pool of two windows");
      return;
    end
    kept_before = starts[waiting];
    max_len = 4;
    fi_on[waiting] = 1'b1;
    run(9000);
    quiesce();
    if (starts[waiting] == kept_before)
      fail($sformatf("idle reclaim: link %0d never got allowance", waiting));
    check_starts("idle reclaim");
  endtask

  // No room in the lane queue drops the segment as a room error
  task automatic scenario_room();
    int kept_before;
    int sent_before;
    int waited;
    $display("[%0d] no room for a segment", cycle);
    max_len = 3;
    free_percent = 100;
    room[3] = 1'b0;
    kept_before = starts[3];
    sent_before = segments_sent[3];
    fi_on[3] = 1'b1;
    // Link 3 may first wait for a window
    waited = 0;
    while (segments_sent[3] < sent_before + 3 && waited < 8000) begin
      run(1);
      waited++;
    end
    quiesce();
    room[3] = 1'b1;
    if (room_events[3] == 0) fail("room: no segment dropped for lack of room");
    if (starts[3] != kept_before) fail("room: cells kept while the lane had no room");
  endtask

  // Cells that the link loses inside a segment cost no allowance, because
  // the first cell takes the whole segment as the FI counts it: once the
  // link is quiet, the FI's count and the PE's allowance agree
  task automatic scenario_lost_cells();
    logic [CREDIT_COUNT_WIDTH-1:0] view;
    $display("[%0d] cells lost inside segments", cycle);
    max_len = 20;
    free_percent = 100;
    lose_percent = 20;
    fi_on[0] = 1'b1;
    run(6000);
    fi_on[0] = 1'b0;
    lose_percent = 0;
    run(200);
    view = allow_total[0] - sent[0];
    $display("  link 0: %0d cells lost, FI holds %0d, PE holds %0d", lost[0], view,
             allow_outstanding[0]);
    if (lost[0] < 10) fail("lost cells: too few cells lost");
    if (int'(view) != int'(allow_outstanding[0]))
      fail($sformatf("lost cells: FI holds %0d, PE holds %0d", view, allow_outstanding[0]));
    check_starts("lost cells");
  endtask

  // A cap below one window acts as one window: a single link holds the
  // allowance, and the longest segment is still admitted whole
  task automatic scenario_small_cap();
    int holders;
    int sent_before;
    $display("[%0d] cap of 40 cells, below one window", cycle);
    cap = CELL_COUNT_WIDTH'(40);
    free_percent = 100;
    run(4 * 2048 + 500);
    holders = 0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      $display("  link %0d holds %0d", link, outstanding_model(link));
      if (outstanding_model(link) != 0) holders++;
    end
    if (holders > 1) fail($sformatf("small cap: %0d links hold allowance", holders));
    sent_before = segments_sent[0];
    max_len = PE_MCAST_WINDOW;
    fi_on[0] = 1'b1;
    run(30000);
    quiesce();
    check_starts("small cap");
    $display("  link 0 sent %0d segments of up to %0d cells", segments_sent[0] - sent_before,
             max_len);
    if (segments_sent[0] - sent_before < 10)
      fail($sformatf("small cap: link 0 sent only %0d segments", segments_sent[0] - sent_before));
  endtask

  initial begin
    rng = new(plusarg_seed(13));
    errors = 0;
    cycle = 0;
    held = 0;
    up = '1;
    uc_over = '0;
    room = '1;
    cap = CELL_COUNT_WIDTH'(2 * PE_MCAST_WINDOW);
    rows_off = 1'b0;
    free_cells = $bits(free_cells)'(PE_CELLS);
    max_len = 8;
    free_percent = 20;
    for (int fi = 0; fi < MAX_FI; fi++) begin
      route_table[fi] = '{valid: (fi < NUM_LINKS), out_link: LINK_ID_WIDTH'(fi)};
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int age = 0; age < FI_DELAY; age++) seen_q[link][age] = '0;
      sent[link] = '0;
      seg_left[link] = 0;
      gap[link] = 0;
      beat_index[link] = -1;
      fi_on[link] = 1'b0;
      fi_cheat[link] = 1'b0;
      charge_due[link] = 0;
      lost[link] = 0;
      received[link] = 0;
      expected_starts[link] = 0;
      starts[link] = 0;
      closes[link] = 0;
      segments_sent[link] = 0;
      segments_dropped[link] = 0;
      no_allowance_events[link] = 0;
      room_events[link] = 0;
    end
    beat  = '0;
    rst_n = 1'b0;
    $display("ats_pe_mcast_tb: %0d links, %0d cells", NUM_LINKS, PE_CELLS);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run(200);

    // Links get whole windows while the pool has room: two of them with a
    // cap of two windows
    begin
      int holders;
      holders = 0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (outstanding_model(link) == window()) holders++;
        else if (outstanding_model(link) != 0)
          fail($sformatf("start: link %0d holds %0d", link, outstanding_model(link)));
      end
      if (holders != 2) fail($sformatf("start: %0d links hold a window of %0d", holders, window()));
    end
    scenario_pool();
    scenario_no_allowance();
    scenario_link_down();
    scenario_idle_reclaim();
    scenario_room();
    scenario_lost_cells();
    scenario_small_cap();

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on BLKSEQ */
