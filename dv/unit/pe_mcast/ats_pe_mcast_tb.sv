// PE multicast admission testbench

// The FI models update their counts in order inside one clocked process
/* verilator lint_off BLKSEQ */
module ats_pe_mcast_tb #(
    parameter int NUM_LINKS = 4
);
  import ats_pkg::*;
  import ats_common_tb_pkg::*;

  localparam int PE_CELLS = (NUM_LINKS > 16) ? 4096 : 1024;
  localparam int MAX_CYCLES = (NUM_LINKS > 16) ? 400000 : 300000;
  localparam int FI_DELAY = 40;
  localparam int CELL_GAP = 10;
  localparam int QUEUE_MAX = 2;
  localparam int COUNT_MOD = 1 << CREDIT_COUNT_WIDTH;

  // Longest wait the PE chapter allows: other links take at most
  // 2 x (NUM_LINKS - 1) grants first, and with room in the pool the grant
  // comes within 2 x NUM_LINKS + 1 cycles
  localparam int OTHER_GRANTS_BOUND = 2 * (NUM_LINKS - 1);
  localparam int ROOM_WAIT_BOUND = 2 * NUM_LINKS + 1;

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
  logic [NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] wanted_view;
  logic [NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] sent_view;
  logic [NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] allow_total;
  logic [NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] allow_outstanding;
  logic [NUM_LINKS-1:0] allow_grant;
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
  logic [NUM_LINKS-1:0][SEG_LEN_WIDTH-1:0] charge;
  logic [NUM_LINKS-1:0] reserve;
  logic [NUM_LINKS-1:0][SEG_LEN_WIDTH-1:0] allow_release;
  logic [NUM_LINKS-1:0] no_allowance;
  logic [NUM_LINKS-1:0] room_drop;

  tb_random rng;
  int errors;
  longint cycle;

  // FI models: segments waiting, the session counts, the ALLOW total seen
  // after the link delay, and the segment being sent
  int queue[NUM_LINKS][$];
  int registered[NUM_LINKS];
  int wanted[NUM_LINKS];
  int started[NUM_LINKS];
  int sent[NUM_LINKS];
  logic [CREDIT_COUNT_WIDTH-1:0] seen_q[NUM_LINKS][FI_DELAY];
  int seg_left[NUM_LINKS];
  int seg_len[NUM_LINKS];
  bit seg_stray[NUM_LINKS];
  int gap[NUM_LINKS];
  int beat_index[NUM_LINKS];
  cell_header_t header_q[NUM_LINKS];
  bit fi_on[NUM_LINKS];
  int max_len;
  int lose_percent;
  int lose_first_percent;
  int lose_entry_percent;
  int entries_lost_left[NUM_LINKS];
  int free_percent;

  // Counts
  int held;
  int expected_starts[NUM_LINKS];
  int expected_strays[NUM_LINKS];
  int starts[NUM_LINKS];
  int closes[NUM_LINKS];
  int strays[NUM_LINKS];
  int segments_sent[NUM_LINKS];
  int firsts_lost[NUM_LINKS];
  int entries_lost[NUM_LINKS];
  int cells_lost[NUM_LINKS];
  int no_allowance_events[NUM_LINKS];
  int room_events[NUM_LINKS];
  bit expect_room_drop;

  // Waits: since when a link wants, as the PE sees it, and grants to others since
  longint want_since[NUM_LINKS];
  bit wanting[NUM_LINKS];
  int others_since[NUM_LINKS];
  int grants[NUM_LINKS];
  int wanted_ever[NUM_LINKS];
  int longest_wait;
  int most_others;
  bit check_room_wait;
  int longest_room_wait;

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
        .link_input_session      (up[link]),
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
      .link_allow_session     (up),
      .link_allow_wanted      (wanted_view),
      .link_allow_sent        (sent_view),
      .input_allow_charge     (charge),
      .input_allow_reserve    (reserve),
      .input_allow_release    (allow_release),
      .buffer_allow_freed     (freed),
      .buffer_allow_free_cells(free_cells),
      .allow_total            (allow_total),
      .allow_outstanding      (allow_outstanding),
      .allow_grant            (allow_grant),
      .allow_committed        (committed)
  );

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic int cap_in_force();
    return (int'(cap) < PE_MCAST_WINDOW) ? PE_MCAST_WINDOW : int'(cap);
  endfunction

  function automatic int wrap(int value);
    return ((value % COUNT_MOD) + COUNT_MOD) % COUNT_MOD;
  endfunction

  // a is ahead of b by 1 to half the count range
  function automatic bit ahead(int a, int b);
    int diff;
    diff = wrap(a - b);
    return diff != 0 && diff < COUNT_MOD / 2;
  endfunction

  // The FI's registrations restart with the session
  function automatic void fi_session_restart(int link);
    wanted[link] = 0;
    started[link] = 0;
    sent[link] = 0;
    registered[link] = 0;
    for (int age = 0; age < FI_DELAY; age++) seen_q[link][age] = '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= '0;
      freed <= '0;
    end else begin
      int pool;
      cycle++;

      // Cells the PE keeps, close markers and strays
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
        if (no_allowance[link]) no_allowance_events[link]++;
        if (room_drop[link]) begin
          room_events[link]++;
          if (!expect_room_drop) fail($sformatf("input %0d: segment dropped for lane room", link));
        end
        if (header_drop[link]) strays[link]++;
        if (down_drop[link] || elastic_drop[link] || refused[link]) begin
          fail($sformatf(
               "input %0d: unexpected drop (down %0b elastic %0b refused %0b)",
               link,
               down_drop[link],
               elastic_drop[link],
               refused[link]
               ));
        end
      end

      // Grants: never past what the FI wants, never to a link out of
      // session, and each waiting link served within the bound
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (allow_grant[link]) begin
          grants[link]++;
          if (!up[link]) fail($sformatf("grant to link %0d out of session", link));
          if (!wanting[link]) begin
            fail($sformatf("grant to link %0d, which wants nothing", link));
          end else begin
            int wait_cycles;
            wait_cycles = int'(cycle - want_since[link]);
            if (wait_cycles > longest_wait) longest_wait = wait_cycles;
            if (others_since[link] > most_others) most_others = others_since[link];
            if (others_since[link] > OTHER_GRANTS_BOUND) begin
              fail($sformatf(
                   "link %0d waited through %0d grants to others, bound %0d",
                   link,
                   others_since[link],
                   OTHER_GRANTS_BOUND
                   ));
            end
            if (check_room_wait) begin
              if (wait_cycles > longest_room_wait) longest_room_wait = wait_cycles;
              if (wait_cycles > ROOM_WAIT_BOUND) begin
                fail($sformatf(
                     "link %0d waited %0d cycles with room, bound %0d",
                     link,
                     wait_cycles,
                     ROOM_WAIT_BOUND
                     ));
              end
            end
          end
          for (int other = 0; other < NUM_LINKS; other++) begin
            if (other != link && wanting[other]) others_since[other]++;
          end
          wanting[link] = 1'b0;
        end
      end
      for (int link = 0; link < NUM_LINKS; link++) begin
        bit wants;
        wants = up[link] && ahead(int'(wanted_view[link]), int'(allow_total[link]));
        if (ahead(int'(allow_total[link]), int'(wanted_view[link])))
          fail($sformatf("link %0d granted %0d past %0d wanted", link, allow_total[link],
                         wanted_view[link]));
        if (wanted_ever[link] == 0 && (allow_total[link] != '0 || allow_outstanding[link] != '0))
          fail($sformatf("idle link %0d holds allowance", link));
        if (wants && !wanting[link]) begin
          wanting[link] = 1'b1;
          want_since[link] = cycle;
          others_since[link] = 0;
        end else if (!wants) begin
          wanting[link] = 1'b0;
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
      free_cells <= $bits(free_cells)'(PE_CELLS - held);

      // Allowance is never over-committed, counted from outside the unit
      pool = held;
      for (int link = 0; link < NUM_LINKS; link++) pool += int'(allow_outstanding[link]);
      if (pool > cap_in_force()) fail($sformatf("pool of %0d over cap %0d", pool, cap_in_force()));
      if (int'(committed) > cap_in_force())
        fail($sformatf("committed %0d over cap %0d", committed, cap_in_force()));

      // FI models
      for (int link = 0; link < NUM_LINKS; link++) begin
        logic [CREDIT_COUNT_WIDTH-1:0] seen;
        int avail;
        for (int age = FI_DELAY - 1; age > 0; age--) seen_q[link][age] = seen_q[link][age-1];
        seen_q[link][0] = allow_total[link];
        seen = seen_q[link][FI_DELAY-1];
        avail = wrap(int'(seen) - started[link]);
        if (avail >= COUNT_MOD / 2) avail = 0;

        // New segments are registered as wanted in order, while the wanted
        // count stays within one longest segment of the ALLOW total seen
        if (up[link] && fi_on[link] && queue[link].size() < QUEUE_MAX && rng.chance(10)) begin
          queue[link].push_back(int'(rng.range(1, max_len)));
        end
        if (up[link] && registered[link] < queue[link].size() &&
            wrap(wanted[link] + queue[link][registered[link]] - int'(seen)) <= PE_MCAST_WINDOW) begin
          wanted[link] = wrap(wanted[link] + queue[link][registered[link]]);
          registered[link]++;
          wanted_ever[link]++;
        end

        // Counts reach the PE in the control slot, unless the beat is lost
        if (!up[link]) begin
          wanted_view[link] <= '0;
          sent_view[link] <= '0;
        end else if (frame.control_slot) begin
          if (entries_lost_left[link] > 0) begin
            entries_lost_left[link]--;
            entries_lost[link]++;
          end else begin
            wanted_view[link] <= CREDIT_COUNT_WIDTH'(wanted[link]);
            sent_view[link] <= CREDIT_COUNT_WIDTH'(sent[link]);
            if (rng.chance(lose_entry_percent)) entries_lost_left[link] = int'(rng.range(1, 20));
          end
        end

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
        end else if (up[link] && (seg_left[link] > 0 || queue[link].size() > 0)) begin
          cell_header_t header;
          bit lose;
          if (seg_left[link] == 0) begin
            if (registered[link] == 0 || avail < queue[link][0]) continue;
            seg_len[link] = queue[link].pop_front();
            registered[link]--;
            seg_left[link] = seg_len[link];
            started[link] = wrap(started[link] + seg_len[link]);
            segments_sent[link]++;
            seg_stray[link] = rng.chance(lose_first_percent);
            if (!seg_stray[link] && room[link]) expected_starts[link] += seg_len[link];
          end
          // The sent count takes the segment with its first cell, lost or not
          if (seg_left[link] == seg_len[link]) sent[link] = wrap(sent[link] + seg_len[link]);
          lose = seg_stray[link] ? (seg_left[link] == seg_len[link]) :
              ((seg_left[link] < seg_len[link]) && (seg_left[link] > 1) &&
               rng.chance(lose_percent));
          if (lose) begin
            if (seg_stray[link]) firsts_lost[link]++;
            else begin
              cells_lost[link]++;
              expected_starts[link]--;
            end
            seg_left[link]--;
            gap[link] = CELL_GAP;
            continue;
          end
          if (seg_stray[link]) expected_strays[link]++;
          header = '0;
          header.cell_type = CELL_MCAST;
          header.traffic_class = 3'(link);
          header.dest = DEST_WIDTH'(100 + link);
          header.seg_start = (seg_left[link] == seg_len[link]);
          header.seg_end = (seg_left[link] == 1);
          header.seg_len = header.seg_start ? SEG_LEN_WIDTH'(seg_len[link]) : '0;
          header_q[link] = header;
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

  // Stop new segments, let the FIs send what they registered, and wait for
  // the settle time and the buffer. The allowance is then back at its start:
  // nothing outstanding and nothing in the pool.
  task automatic settle(string name);
    int waited;
    for (int link = 0; link < NUM_LINKS; link++) fi_on[link] = 1'b0;
    waited = 0;
    while (waited < 60000) begin
      bit busy;
      busy = held > 0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        busy = busy || queue[link].size() > 0 || seg_left[link] > 0 || beat_index[link] >= 0;
      end
      if (!busy) break;
      run(1);
      waited++;
    end
    lose_entry_percent = 0;
    run(600);
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (allow_outstanding[link] != '0)
        fail($sformatf("%s: link %0d still holds %0d", name, link, allow_outstanding[link]));
      if (up[link] && allow_total[link] != CREDIT_COUNT_WIDTH'(wanted[link]))
        fail($sformatf("%s: link %0d granted %0d of %0d wanted", name, link, allow_total[link],
                       wanted[link]));
      if (starts[link] != expected_starts[link])
        fail($sformatf("%s: input %0d kept %0d cells, expected %0d", name, link, starts[link],
                       expected_starts[link]));
      if (strays[link] != expected_strays[link])
        fail($sformatf("%s: input %0d dropped %0d cells without a segment, expected %0d", name,
                       link, strays[link], expected_strays[link]));
      if (no_allowance_events[link] != 0)
        fail($sformatf("%s: input %0d dropped %0d segments for allowance", name, link,
                       no_allowance_events[link]));
    end
    if (held != 0 || committed != '0)
      fail($sformatf("%s: pool reads %0d with %0d cells held", name, committed, held));
    $display("[%0d] %s: allowance back at its start after %0d cycles", cycle, name, waited);
  endtask

  // Two links want, two stay idle: only the wanting ones are granted, in turn
  task automatic scenario_round_robin();
    int grants_before[NUM_LINKS];
    $display("[%0d] round robin: links 0 and 2 want, 1 and 3 idle", cycle);
    max_len = 20;
    free_percent = 30;
    for (int link = 0; link < NUM_LINKS; link++) grants_before[link] = grants[link];
    fi_on[0] = 1'b1;
    fi_on[2] = 1'b1;
    run(20000);
    settle("round robin");
    for (int link = 0; link < NUM_LINKS; link++) begin
      $display("  link %0d: %0d grants, %0d segments", link, grants[link] - grants_before[link],
               segments_sent[link]);
    end
    if (grants[0] - grants_before[0] < 20 || grants[2] - grants_before[2] < 20)
      fail("round robin: too few grants to the wanting links");
    if (grants[1] != grants_before[1] || grants[3] != grants_before[3])
      fail("round robin: an idle link was granted");
  endtask

  // Every link wants and the pool is the limit
  task automatic scenario_pool();
    $display("[%0d] pool: every link wants against cap %0d", cycle, cap);
    max_len = 40;
    free_percent = 15;
    for (int link = 0; link < NUM_LINKS; link++) fi_on[link] = 1'b1;
    run(20000);
    settle("pool");
  endtask

  // A first cell lost on the link: the rest are dropped, and the FI's sent
  // count gives the allowance back
  task automatic scenario_lost_first();
    $display("[%0d] lost first cells on link 1", cycle);
    max_len = 20;
    free_percent = 30;
    lose_first_percent = 30;
    fi_on[1] = 1'b1;
    fi_on[3] = 1'b1;
    run(10000);
    lose_first_percent = 0;
    settle("lost first cell");
    $display("  %0d first cells lost", firsts_lost[1] + firsts_lost[3]);
    if (firsts_lost[1] + firsts_lost[3] < 5) fail("lost first cell: too few first cells lost");
  endtask

  // Control beats lost on the way: the counts arrive late, never wrong
  task automatic scenario_lost_entry();
    $display("[%0d] lost wanted and sent counts", cycle);
    max_len = 30;
    free_percent = 30;
    lose_entry_percent = 30;
    for (int link = 0; link < NUM_LINKS; link++) fi_on[link] = 1'b1;
    run(10000);
    settle("lost entry");
    $display("  %0d control slots lost on link 0", entries_lost[0]);
    if (entries_lost[0] < 20) fail("lost entry: too few counts lost");
  endtask

  // A link that leaves UP inside a segment: the open segment is closed and
  // its allowance goes back, and the counts restart at zero
  task automatic scenario_link_down();
    int closes_before;
    int grants_before;
    $display("[%0d] link down inside a segment", cycle);
    max_len = 30;
    free_percent = 30;
    for (int link = 0; link < NUM_LINKS; link++) fi_on[link] = 1'b1;
    do
      @(negedge clk);
    while (!(seg_left[1] > 2 && seg_len[1] - seg_left[1] >= 2 && beat_index[1] < 0 &&
             !seg_stray[1]));
    closes_before = closes[1];
    up[1] = 1'b0;
    expected_starts[1] -= seg_left[1];
    seg_left[1] = 0;
    run(3);
    if (allow_total[1] != '0) fail("link down: the ALLOW total did not restart at zero");
    run(100);
    if (closes[1] != closes_before + 1) fail("link down: no close marker for the open segment");
    if (allow_outstanding[1] != '0) fail("link down: allowance kept while down");
    run(2000);
    grants_before = grants[1];
    fi_session_restart(1);
    up[1] = 1'b1;
    run(6000);
    if (grants[1] == grants_before) fail("link down: no grant after the link came back");
    settle("link down");
  endtask

  // Cells lost inside segments cost nothing
  task automatic scenario_lost_cells();
    $display("[%0d] cells lost inside segments", cycle);
    max_len = 20;
    free_percent = 100;
    lose_percent = 20;
    fi_on[0] = 1'b1;
    run(6000);
    lose_percent = 0;
    settle("lost cells");
    if (cells_lost[0] < 10) fail("lost cells: too few cells lost");
  endtask

  // A segment that finds no lane room is dropped whole, and its charge leaves the pool
  task automatic scenario_room();
    int sent_before;
    $display("[%0d] no lane room on link 3", cycle);
    max_len = 3;
    free_percent = 100;
    room[3] = 1'b0;
    expect_room_drop = 1'b1;
    sent_before = segments_sent[3];
    fi_on[3] = 1'b1;
    run(3000);
    for (int link = 0; link < NUM_LINKS; link++) fi_on[link] = 1'b0;
    run(300);
    room[3] = 1'b1;
    expect_room_drop = 1'b0;
    settle("room");
    if (room_events[3] == 0) fail("room: no segment dropped for lack of room");
  endtask

  // A cap below one window acts as one window, so the longest segment passes
  task automatic scenario_small_cap();
    int sent_before;
    $display("[%0d] cap of 40 cells, below one window", cycle);
    cap = CELL_COUNT_WIDTH'(40);
    max_len = PE_MCAST_WINDOW;
    free_percent = 100;
    sent_before = segments_sent[0] + segments_sent[2];
    fi_on[0] = 1'b1;
    fi_on[2] = 1'b1;
    run(30000);
    settle("small cap");
    if (segments_sent[0] + segments_sent[2] - sent_before < 10)
      fail("small cap: too few segments of up to 127 cells");
  endtask

  // One link wants among idle ones, with room: served within the bound
  task automatic scenario_sparse();
    $display("[%0d] sparse: single wanting links with room", cycle);
    max_len = 8;
    free_percent = 100;
    check_room_wait = 1'b1;
    for (int round = 0; round < 8; round++) begin
      int link;
      link = int'(rng.range(0, NUM_LINKS - 1));
      fi_on[link] = 1'b1;
      run(600);
      fi_on[link] = 1'b0;
      run(400);
    end
    check_room_wait = 1'b0;
    settle("sparse");
    $display("  longest wait with room %0d cycles, bound %0d", longest_room_wait, ROOM_WAIT_BOUND);
  endtask

  initial begin
    string test;
    rng = new(plusarg_seed(13));
    if (!$value$plusargs("test=%s", test)) test = "all";
    errors = 0;
    cycle = 0;
    held = 0;
    up = '1;
    uc_over = '0;
    room = '1;
    cap = CELL_COUNT_WIDTH'(2 * PE_MCAST_WINDOW);
    free_cells = $bits(free_cells)'(PE_CELLS);
    wanted_view = '0;
    sent_view = '0;
    max_len = 8;
    free_percent = 20;
    lose_percent = 0;
    lose_first_percent = 0;
    lose_entry_percent = 0;
    expect_room_drop = 1'b0;
    check_room_wait = 1'b0;
    longest_wait = 0;
    longest_room_wait = 0;
    most_others = 0;
    for (int fi = 0; fi < MAX_FI; fi++) begin
      route_table[fi] = '{valid: (fi < NUM_LINKS), out_link: LINK_ID_WIDTH'(fi)};
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int age = 0; age < FI_DELAY; age++) seen_q[link][age] = '0;
      wanted[link] = 0;
      registered[link] = 0;
      started[link] = 0;
      sent[link] = 0;
      seg_left[link] = 0;
      seg_len[link] = 0;
      seg_stray[link] = 1'b0;
      gap[link] = 0;
      beat_index[link] = -1;
      fi_on[link] = 1'b0;
      entries_lost_left[link] = 0;
      expected_starts[link] = 0;
      expected_strays[link] = 0;
      starts[link] = 0;
      closes[link] = 0;
      strays[link] = 0;
      segments_sent[link] = 0;
      firsts_lost[link] = 0;
      entries_lost[link] = 0;
      cells_lost[link] = 0;
      no_allowance_events[link] = 0;
      room_events[link] = 0;
      wanting[link] = 1'b0;
      want_since[link] = 0;
      others_since[link] = 0;
      grants[link] = 0;
      wanted_ever[link] = 0;
    end
    beat  = '0;
    rst_n = 1'b0;
    $display("ats_pe_mcast_tb: %0d links, %0d cells, test %s", NUM_LINKS, PE_CELLS, test);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run(200);

    // No link wants anything yet, so none holds allowance
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (allow_total[link] != '0) fail($sformatf("start: idle link %0d was granted", link));
    end

    if (test == "wait") begin
      // Every link wants segments of up to 127 cells against the cap at its
      // reset value for this size, and the buffer drains at one output's rate
      cap = CELL_COUNT_WIDTH'(PE_CELLS * 5 / 16 - NUM_LINKS - 16);
      $display("[%0d] wait: %0d links against cap %0d", cycle, NUM_LINKS, cap);
      max_len = PE_MCAST_WINDOW;
      free_percent = 40;
      for (int link = 0; link < NUM_LINKS; link++) fi_on[link] = 1'b1;
      run(150000);
      settle("wait");
      scenario_sparse();
    end else begin
      scenario_round_robin();
      scenario_pool();
      scenario_lost_first();
      scenario_lost_entry();
      scenario_link_down();
      scenario_lost_cells();
      scenario_room();
      scenario_small_cap();
      scenario_sparse();
    end

    $display("longest wait %0d cycles, most grants to others %0d (bound %0d)", longest_wait,
             most_others, OTHER_GRANTS_BOUND);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on BLKSEQ */
