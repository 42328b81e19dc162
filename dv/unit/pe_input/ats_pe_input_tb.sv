// PE input testbench

// The peer models and the scoreboard update their state in order inside one clocked process
/* verilator lint_off BLKSEQ */
module ats_pe_input_tb #(
    parameter int NUM_LINKS = 4
);
  import ats_pkg::*;
  import ats_common_tb_pkg::*;

  localparam int MAX_CYCLES = 400000;
  localparam int PEER_FRAME = int'(FRAME_CYCLES);
  localparam int SEG_MAX = 40;

  // A kept cell starts in a phase slot at most ten cycles after its beat 0.
  // A close marker needs a phase slot that no stored cell takes. When the
  // peer stops at the session end, that comes after the stored cells. A cut
  // first cell frees a phase slot once the peer's cells no longer lag the
  // phase slots, which their spacings bring about once per frame, so the
  // marker comes within one frame and one phase slot of its close.
  localparam int WAIT_BOUND = 10;
  localparam int MARKER_BOUND = int'(FRAME_CYCLES) + 9;

  typedef enum int {
    PEER_QUIET,
    PEER_LIVE,
    PEER_DOWN
  } peer_state_e;

  // One cell as the peer sent it
  class cell_rec;
    logic [BEAT_WIDTH-1:0] beats[BEATS_PER_CELL];
    cell_header_t header;
    bit good;
    longint sop_cycle;
  endclass

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  frame_t frame;

  logic [NUM_LINKS-1:0] beat_valid;
  cell_beat_t [NUM_LINKS-1:0] beat;
  logic [NUM_LINKS-1:0] cell_good;
  logic [NUM_LINKS-1:0] out_up;
  logic [NUM_LINKS-1:0] session;
  pe_route_t [MAX_FI-1:0] route_table;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] uc_over;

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
  longint peer_cycle;

  // Peer models: frame offset and phase, load, the cell on the line and
  // the multicast segment being sent
  peer_state_e peer_state[NUM_LINKS];
  int peer_offset[NUM_LINKS];
  int peer_phase[NUM_LINKS];
  int load_percent[NUM_LINKS];
  int mcast_percent[NUM_LINKS];
  int bad_percent;
  cell_rec line_cell[NUM_LINKS];
  int line_beat[NUM_LINKS];
  bit line_fill[NUM_LINKS];
  int serial[NUM_LINKS];
  int seg_left[NUM_LINKS];
  int seg_len[NUM_LINKS];
  int seg_group[NUM_LINKS];
  int seg_class[NUM_LINKS];
  bit cut_next[NUM_LINKS];

  // Scoreboard: cells kept and not yet started, the cell being read, the
  // segment the input holds open and the one the starts have open
  cell_rec kept[NUM_LINKS][$];
  cell_rec reading[NUM_LINKS];
  int read_index[NUM_LINKS];
  bit in_open[NUM_LINKS];
  int in_count[NUM_LINKS];
  int in_len[NUM_LINKS];
  bit out_open[NUM_LINKS];
  int out_group[NUM_LINKS];
  int out_class[NUM_LINKS];
  int markers_due[NUM_LINKS];
  longint marker_since[NUM_LINKS];
  bit marker_timed[NUM_LINKS];
  bit marker_cut[NUM_LINKS];

  // Counts
  int cells_kept[NUM_LINKS];
  int cells_started[NUM_LINKS];
  int cells_refused[NUM_LINKS];
  int markers[NUM_LINKS];
  int segments_closed[NUM_LINKS];
  int firsts_cut[NUM_LINKS];
  int firsts_held_back[NUM_LINKS];
  int longest_wait;
  int longest_marker_wait;
  int longest_marker_cut;
  int longest_marker_hold;
  int most_stored;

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
        .link_input_cell_good    (cell_good[link]),
        .route_input_table       (route_table),
        .link_input_up           (out_up),
        .link_input_session      (session[link]),
        .buffer_input_uc_over    (uc_over),
        .allow_input_outstanding (CREDIT_COUNT_WIDTH'(PE_MCAST_WINDOW)),
        .buffer_input_mcast_room (1'b1),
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

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  // Build the next cell of a peer: a multicast cell while a segment is
  // being sent or one starts, a unicast cell otherwise
  function automatic cell_rec next_cell(int link);
    cell_rec item;
    cell_header_t header;
    item = new();
    header = '0;
    if (seg_left[link] == 0 && session[link] && rng.chance(mcast_percent[link])) begin
      seg_len[link] = int'(rng.range(1, SEG_MAX));
      seg_left[link] = seg_len[link];
      seg_group[link] = int'(rng.range(0, 4095));
      seg_class[link] = int'(rng.range(0, NUM_CLASSES - 1));
    end
    if (seg_left[link] > 0 && (cut_next[link] || rng.chance(50))) begin
      header.cell_type = CELL_MCAST;
      header.traffic_class = CLASS_WIDTH'(seg_class[link]);
      header.dest = DEST_WIDTH'(seg_group[link]);
      header.seg_start = (seg_left[link] == seg_len[link]) || cut_next[link];
      header.seg_end = (seg_left[link] == 1);
      header.seg_len = header.seg_start ? SEG_LEN_WIDTH'(seg_len[link]) : '0;
      if (cut_next[link]) begin
        header.seg_len = SEG_LEN_WIDTH'(seg_left[link]);
        header.seg_end = (seg_left[link] == 1);
        seg_len[link] = seg_left[link];
        cut_next[link] = 1'b0;
      end
      seg_left[link]--;
    end else begin
      header.cell_type = CELL_UNICAST;
      header.traffic_class = CLASS_WIDTH'(rng.range(0, NUM_CLASSES - 1));
      header.dest = DEST_WIDTH'(rng.range(0, NUM_LINKS - 1));
    end
    header.src_fi = FI_ID_WIDTH'(link);
    header.seq = SEQ_WIDTH'(serial[link]);
    item.header = header;
    for (int b = 0; b < BEATS_PER_CELL; b++) begin
      item.beats[b] = rng.bits256();
      item.beats[b][BEAT_WIDTH-1-:32] = 32'(link);
      item.beats[b][BEAT_WIDTH-33-:32] = 32'(serial[link]);
      item.beats[b][BEAT_WIDTH-65-:32] = 32'(b);
    end
    item.beats[0][CHUNK_WIDTH-1:0] = header;
    item.good = !rng.chance(bad_percent);
    serial[link]++;
    return item;
  endfunction

  // Peers: a cell starts at the peer's phase slot and its beats follow in
  // the peer's data slots, with one gap at the peer's control slot. A cell
  // cut by a link failure is filled up at once and fails its CRC, as the
  // link receiver does.
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= '0;
      cell_good  <= '0;
    end else begin
      peer_cycle++;
      for (int link = 0; link < NUM_LINKS; link++) begin
        int position;
        bit data_slot;
        position = int'((peer_cycle + longint'(peer_offset[link])) % longint'(PEER_FRAME));
        data_slot = (position < int'(DATA_SLOTS_PER_FRAME));
        beat_valid[link] <= 1'b0;
        if (line_beat[link] >= 0 && (data_slot || line_fill[link])) begin
          int index;
          index = line_beat[link];
          beat_valid[link] <= 1'b1;
          beat[link] <= '{
              sop: (index == 0),
              eop: (index == BEATS_PER_CELL - 1),
              data: line_cell[link].beats[index]
          };
          cell_good[link] <= (index == BEATS_PER_CELL - 1) && line_cell[link].good;
          line_beat[link] = (index == BEATS_PER_CELL - 1) ? -1 : index + 1;
          if (line_beat[link] < 0) line_fill[link] = 1'b0;
        end else if (line_beat[link] < 0 && peer_state[link] == PEER_LIVE && data_slot &&
                     position % 8 == peer_phase[link] &&
                     rng.chance(load_percent[link])) begin
          line_cell[link] = next_cell(link);
          beat_valid[link] <= 1'b1;
          beat[link] <= '{sop: 1'b1, eop: 1'b0, data: line_cell[link].beats[0]};
          cell_good[link] <= 1'b0;
          line_beat[link] = 1;
        end
      end
    end
  end

  // Scoreboard, on the values of this cycle
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int link = 0; link < NUM_LINKS; link++) begin
        cell_header_t header;
        bit mc;
        bit first;
        header = cell_header_t'(beat[link].data[CHUNK_WIDTH-1:0]);
        mc = beat_valid[link] && beat[link].sop && header.cell_type == CELL_MCAST;
        first = mc && header.seg_start;

        // Beats of the cell being read, one cycle after the start each
        if (reading[link] != null) begin
          if (start_beat[link] != reading[link].beats[read_index[link]])
            fail($sformatf("input %0d: beat %0d of cell %0d", link, read_index[link],
                           reading[link].header.seq));
          if (read_index[link] == BEATS_PER_CELL - 1) begin
            if (start_good[link] != reading[link].good)
              fail($sformatf("input %0d: verdict of cell %0d", link, reading[link].header.seq));
            reading[link] = null;
          end else begin
            read_index[link]++;
          end
        end

        // Starts: cells in the order kept, with their descriptors
        if (start_valid[link] && start[link].close_only) begin
          int waited;
          markers[link]++;
          waited = int'(cycle - marker_since[link]);
          if (markers_due[link] == 0) fail($sformatf("input %0d: close marker not due", link));
          else markers_due[link]--;
          if (!start[link].mcast || !start[link].seg_last || start[link].seg_first)
            fail($sformatf("input %0d: close marker flags", link));
          if (!out_open[link]) fail($sformatf("input %0d: close marker without a segment", link));
          else if (int'(start[link].group) != out_group[link] ||
                   int'(start[link].traffic_class) != out_class[link])
            fail($sformatf("input %0d: close marker for group %0d, segment of group %0d", link,
                           start[link].group, out_group[link]));
          out_open[link] = 1'b0;
          if (waited > longest_marker_hold) longest_marker_hold = waited;
          if (marker_timed[link]) begin
            if (marker_cut[link] && waited > longest_marker_cut) longest_marker_cut = waited;
            if (!marker_cut[link] && waited > longest_marker_wait) longest_marker_wait = waited;
            if (waited > MARKER_BOUND)
              fail($sformatf("input %0d: close marker %0d cycles after its close", link, waited));
          end
        end else if (start_valid[link] || refused[link]) begin
          pe_cell_desc_t desc;
          cell_rec item;
          int waited;
          desc = start_valid[link] ? start[link] : refused_desc[link];
          if (kept[link].size() == 0) begin
            fail($sformatf("input %0d: start without a kept cell", link));
          end else begin
            item = kept[link].pop_front();
            cells_started[link]++;
            if (refused[link]) cells_refused[link]++;
            waited = int'(cycle - item.sop_cycle);
            if (waited > longest_wait) longest_wait = waited;
            if (waited > WAIT_BOUND)
              fail($sformatf("input %0d: cell %0d started %0d cycles after its beat 0", link,
                             item.header.seq, waited));
            if (desc.mcast != (item.header.cell_type == CELL_MCAST) ||
                desc.traffic_class != item.header.traffic_class)
              fail($sformatf("input %0d: descriptor of cell %0d", link, item.header.seq));
            if (desc.mcast) begin
              if (desc.seg_first == out_open[link])
                fail($sformatf("input %0d: cell %0d breaks its segment", link, item.header.seq));
              if (desc.seg_first) begin
                out_group[link] = int'(desc.group);
                out_class[link] = int'(desc.traffic_class);
              end else if (int'(desc.group) != out_group[link]) begin
                fail($sformatf("input %0d: cell %0d in the wrong group", link, item.header.seq));
              end
              out_open[link] = !desc.seg_last;
              if (desc.seg_last) segments_closed[link]++;
            end else if (int'(desc.out_link) != int'(item.header.dest)) begin
              fail($sformatf("input %0d: cell %0d to output %0d", link, item.header.seq,
                             desc.out_link));
            end
            if (start_valid[link]) begin
              reading[link] = item;
              read_index[link] = 0;
            end
          end
        end


        // Cell arrivals: every unicast cell for an UP output is kept
        if (elastic_drop[link]) fail($sformatf("input %0d: elastic buffer overflow", link));
        if (beat_valid[link] && beat[link].sop && header.cell_type == CELL_UNICAST &&
            out_up[header.dest[FI_ID_WIDTH-1:0]] && !accepted[link])
          fail($sformatf("input %0d: unicast cell %0d not kept", link, header.seq));
        if (beat_valid[link] && beat[link].sop && header.cell_type == CELL_UNICAST &&
            !out_up[header.dest[FI_ID_WIDTH-1:0]] && accepted[link])
          fail($sformatf("input %0d: cell %0d for a DOWN output kept", link, header.seq));
        if (accepted[link]) begin
          cell_rec item;
          item = line_cell[link];
          if (item.header.seq != header.seq)
            fail($sformatf("input %0d: kept cell %0d is not the cell on the line", link,
                           header.seq));
          item.sop_cycle = cycle;
          kept[link].push_back(item);
          cells_kept[link]++;
          if (kept[link].size() > most_stored) most_stored = kept[link].size();
        end

        // Segments as the input holds them: a first cell opens one when
        // nothing is open and no marker is due, and an open segment closes
        // at its last cell, at a cut or when the session ends
        if (first && (in_open[link] || markers_due[link] > 0)) begin
          if (!header_drop[link]) fail($sformatf("input %0d: cutting first cell kept", link));
          if (in_open[link]) begin
            firsts_cut[link]++;
            markers_due[link]++;
            marker_since[link] = cycle;
            marker_timed[link] = 1'b1;
            marker_cut[link] = 1'b1;
            in_open[link] = 1'b0;
          end else begin
            firsts_held_back[link]++;
          end
        end else if (first && session[link]) begin
          if (!accepted[link]) fail($sformatf("input %0d: first cell in session not kept", link));
          in_open[link] = (header.seg_len != 1) && !header.seg_end;
          in_count[link] = 1;
          in_len[link] = int'(header.seg_len);
        end else if (first) begin
          if (accepted[link]) fail($sformatf("input %0d: first cell kept out of session", link));
        end else if (mc && in_open[link]) begin
          if (!accepted[link]) fail($sformatf("input %0d: segment cell not kept", link));
          in_count[link]++;
          if (header.seg_end || in_count[link] == in_len[link]) in_open[link] = 1'b0;
        end else if (mc) begin
          if (accepted[link]) fail($sformatf("input %0d: cell without a segment kept", link));
        end else if (in_open[link] && !session[link]) begin
          in_open[link] = 1'b0;
          markers_due[link]++;
          marker_since[link] = cycle;
          marker_timed[link] = (peer_state[link] != PEER_LIVE);
          marker_cut[link] = 1'b0;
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

  // Stimulus changes at the falling edge, away from the sampling edge
  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Move a peer to another frame offset and phase, as a peer reset does
  task automatic new_phase(int link);
    peer_offset[link] = int'(rng.range(0, PEER_FRAME - 1));
    peer_phase[link]  = int'(rng.range(0, 7));
  endtask

  // Pick a link and wait until its input holds a segment open with more to come
  task automatic open_segment(output int link);
    int waited;
    link = int'(rng.range(0, NUM_LINKS - 1));
    mcast_percent[link] = 60;
    waited = 0;
    while (!(in_open[link] && seg_left[link] > 1) && waited < 20000) begin
      run(1);
      waited++;
    end
    if (!in_open[link]) fail($sformatf("input %0d: no segment opened", link));
  endtask

  // Let every peer finish its cell and the inputs empty
  task automatic drain(string name);
    int waited;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (peer_state[link] == PEER_LIVE) peer_state[link] = PEER_QUIET;
    end
    waited = 0;
    while (waited < 2000) begin
      bit busy;
      busy = 1'b0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        busy = busy || line_beat[link] >= 0 || kept[link].size() > 0 || markers_due[link] > 0 ||
            reading[link] != null;
      end
      if (!busy) break;
      run(1);
      waited++;
    end
    run(20);
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (kept[link].size() != 0)
        fail($sformatf("%s: input %0d still holds %0d cells", name, link, kept[link].size()));
      if (markers_due[link] != 0)
        fail($sformatf("%s: input %0d owes %0d close markers", name, link, markers_due[link]));
    end
    $display("[%0d] %s: drained after %0d cycles", cycle, name, waited);
  endtask

  // Let the peers send again, the session back and segments complete
  task automatic resume();
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (peer_state[link] == PEER_QUIET) peer_state[link] = PEER_LIVE;
      session[link] = 1'b1;
    end
  endtask

  // Every peer at full rate with segments between the unicast cells
  task automatic scenario_full_rate();
    $display("[%0d] full rate: every peer sends a cell in each of its phase slots", cycle);
    for (int link = 0; link < NUM_LINKS; link++) begin
      load_percent[link]  = 100;
      mcast_percent[link] = 20;
    end
    resume();
    run(20000);
    drain("full rate");
  endtask

  // The session ends while the link stays UP and the peer keeps sending
  // unicast cells at full rate. The marker of the open segment waits for a
  // phase slot that no cell needs, so no cell is lost or held back.
  task automatic scenario_session_full_rate();
    $display("[%0d] session ends inside a segment, the peer keeps its full unicast rate", cycle);
    resume();
    for (int round = 0; round < 40; round++) begin
      int link;
      open_segment(link);
      session[link] = 1'b0;
      seg_left[link] = 0;
      run(int'(rng.range(20, 400)));
      load_percent[link] = (round % 4 == 0) ? 90 : 100;
      session[link] = 1'b1;
      run(int'(rng.range(50, 600)));
      load_percent[link] = 100;
    end
    drain("session at full rate");
  endtask

  // The peer stops at the end of its session, as an FI whose link leaves UP
  // does, and its last session beat comes a little later. The marker must
  // then come within MARKER_BOUND cycles.
  task automatic scenario_session_peer_stops();
    $display("[%0d] session ends inside a segment, the peer stops", cycle);
    resume();
    for (int round = 0; round < 40; round++) begin
      int link;
      open_segment(link);
      peer_state[link] = PEER_QUIET;
      seg_left[link] = 0;
      run(int'(rng.range(0, 60)));
      session[link] = 1'b0;
      run(int'(rng.range(60, 300)));
      if (rng.chance(50)) new_phase(link);
      peer_state[link] = PEER_LIVE;
      run(int'(rng.range(0, 200)));
      session[link] = 1'b1;
      run(int'(rng.range(100, 600)));
    end
    drain("peer stops");
  endtask

  // The link fails inside a segment and comes back: the cell on the line is
  // cut and filled, the session ends with it, and the peer may come back at
  // another phase. Cells arrive before the session is back.
  task automatic scenario_link_down();
    $display("[%0d] link down inside a segment and back, at full rate", cycle);
    resume();
    for (int round = 0; round < 40; round++) begin
      int link;
      open_segment(link);
      run(int'(rng.range(0, 8)));
      peer_state[link] = PEER_DOWN;
      if (line_beat[link] > 0) begin
        line_fill[link] = 1'b1;
        line_cell[link].good = 1'b0;
      end
      seg_left[link] = 0;
      session[link] = 1'b0;
      run(int'(rng.range(100, 3000)));
      if (rng.chance(50)) new_phase(link);
      peer_state[link] = PEER_LIVE;
      run(int'(rng.range(0, 300)));
      session[link] = 1'b1;
      run(int'(rng.range(100, 600)));
    end
    drain("link down");
  endtask

  // A first cell arrives while a segment is open: both are closed, the
  // open one by a marker that waits for the phase slot of the cut cell
  task automatic scenario_cut();
    $display("[%0d] first cells cut open segments, at full rate", cycle);
    resume();
    for (int round = 0; round < 40; round++) begin
      int link;
      open_segment(link);
      cut_next[link] = 1'b1;
      run(int'(rng.range(200, 800)));
    end
    drain("cut");
  endtask

  // Outputs down and unicast queues at their threshold: cells are dropped at
  // beat 0 or refused at their start, and the slots stay in step
  task automatic scenario_drops();
    $display("[%0d] outputs down and refusals, at full rate", cycle);
    resume();
    for (int round = 0; round < 60; round++) begin
      out_up = $bits(out_up)'(rng.next()) | $bits(out_up)'(1);
      uc_over = $bits(uc_over)'(rng.next() & rng.next() & rng.next());
      run(int'(rng.range(50, 400)));
    end
    out_up  = '1;
    uc_over = '0;
    drain("drops");
  endtask

  initial begin
    rng = new(plusarg_seed(21));
    errors = 0;
    cycle = 0;
    peer_cycle = 0;
    bad_percent = 2;
    longest_wait = 0;
    longest_marker_wait = 0;
    longest_marker_cut = 0;
    longest_marker_hold = 0;
    most_stored = 0;
    out_up = '1;
    uc_over = '0;
    session = '0;
    for (int fi = 0; fi < MAX_FI; fi++) begin
      route_table[fi] = '{valid: (fi < NUM_LINKS), out_link: LINK_ID_WIDTH'(fi)};
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      peer_state[link] = PEER_QUIET;
      new_phase(link);
      load_percent[link] = 100;
      mcast_percent[link] = 20;
      line_cell[link] = null;
      line_beat[link] = -1;
      line_fill[link] = 1'b0;
      serial[link] = 0;
      seg_left[link] = 0;
      seg_len[link] = 0;
      seg_group[link] = 0;
      seg_class[link] = 0;
      cut_next[link] = 1'b0;
      reading[link] = null;
      read_index[link] = -1;
      in_open[link] = 1'b0;
      in_count[link] = 0;
      in_len[link] = 0;
      out_open[link] = 1'b0;
      out_group[link] = 0;
      out_class[link] = 0;
      markers_due[link] = 0;
      marker_since[link] = 0;
      marker_timed[link] = 1'b0;
      marker_cut[link] = 1'b0;
      cells_kept[link] = 0;
      cells_started[link] = 0;
      cells_refused[link] = 0;
      markers[link] = 0;
      segments_closed[link] = 0;
      firsts_cut[link] = 0;
      firsts_held_back[link] = 0;
    end
    beat = '0;
    rst_n = 1'b0;
    $display("ats_pe_input_tb: %0d links", NUM_LINKS);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run(100);

    scenario_full_rate();
    scenario_session_full_rate();
    scenario_session_peer_stops();
    scenario_link_down();
    scenario_cut();
    scenario_drops();

    for (int link = 0; link < NUM_LINKS; link++) begin
      $display("  input %0d: %0d cells kept, %0d started, %0d refused, %0d segments closed, %0d markers, %0d first cells cut, %0d held back",
               link, cells_kept[link], cells_started[link], cells_refused[link],
               segments_closed[link], markers[link], firsts_cut[link], firsts_held_back[link]);
    end
    $display("longest wait of a cell %0d cycles (bound %0d), most cells stored %0d",
             longest_wait, WAIT_BOUND, most_stored);
    $display("longest marker wait %0d cycles after a session end with the peer stopped, %0d after a cut (bound %0d), %0d with the peer at full rate",
             longest_marker_wait, longest_marker_cut, MARKER_BOUND, longest_marker_hold);
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (markers[link] == 0) fail($sformatf("input %0d: no close marker sent", link));
      if (firsts_cut[link] == 0) fail($sformatf("input %0d: no first cell cut a segment", link));
    end
    if (most_stored > 2) fail($sformatf("%0d cells stored at once", most_stored));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on BLKSEQ */
