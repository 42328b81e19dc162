// Plane link testbench: two links back to back through a PCS model

module ats_link_tb;

  import ats_pkg::*;
  import ats_link_tb_pkg::*;
  import ats_common_tb_pkg::tb_random;

  localparam int MAX_CYCLES = 400000;
  localparam int SIDES = 2;
  localparam int SIDE_FI = 0;
  localparam int SIDE_PE = 1;
  localparam int FI_PHASE = 3;
  localparam int PE_LINK = 13;
  localparam int NODE = 13;
  localparam int PLANE = 3;
  localparam int BM_LATENCY = 3;

  // Reaction times given by the specification
  localparam int REACT_LOCK = 2;
  localparam int REACT_ENABLE = 1;
  localparam int REACT_SILENCE = 2;
  localparam int REACT_CRC = 4;
  localparam int REACT_CUT = 3;
  localparam int REACT_HELLO = 5;

  typedef enum int {
    PRODUCER_OFF = 0,
    PRODUCER_FI  = 1,
    PRODUCER_PE  = 2
  } producer_mode_e;

  logic clk;
  // Checkers sample the resets synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n[SIDES];
  /* verilator lint_on SYNCASYNCNET */
  frame_t frame[SIDES];
  link_cfg_t cfg[SIDES];
  pcs_beat_t wire_tx[SIDES];
  pcs_beat_t wire_rx[SIDES];
  logic lock[SIDES];
  logic tx_cell_ready[SIDES];
  logic tx_beat_valid[SIDES];
  cell_beat_t tx_beat[SIDES];
  logic tx_entry_valid[SIDES];
  ctrl_entry_t tx_entry[SIDES];
  logic tx_entry_ready[SIDES];
  link_local_t tx_local[SIDES];
  logic rx_beat_valid[SIDES];
  cell_beat_t rx_beat[SIDES];
  logic rx_entry_valid[SIDES];
  ctrl_entry_t rx_entry[SIDES];
  link_local_t rx_local[SIDES];
  peer_identity_t peer[SIDES];
  link_state_e state[SIDES];
  link_events_t events[SIDES];

  // PCS model controls, indexed by the receiving side
  int latency;
  logic force_unlock[SIDES];
  logic silence[SIDES];
  logic corrupt_cell_arm[SIDES];
  logic [2:0] corrupt_cell_beat[SIDES];
  logic corrupt_control_arm[SIDES];
  logic drop_cell_arm[SIDES];
  logic [2:0] drop_cell_beat[SIDES];
  logic inject_on[SIDES];
  pcs_beat_t inject_beat[SIDES];
  int faults_done[SIDES];
  logic fault_at_port[SIDES];

  int errors;
  int cycle;
  string test_name;
  tb_random rng;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle  = 0;
    errors = 0;
  end

  // Watchdog
  initial begin
    wait (cycle == MAX_CYCLES);
    $display("ERROR: cycle watchdog at %0d cycles in test %s", cycle, test_name);
    $fatal(1, "TEST FAILED");
  end

  task automatic fail(string text);
    errors++;
    $display("ERROR [%0d] %s", cycle, text);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endtask

  // ---------------------------------------------------------------------------
  // Chips: one frame timer and one link each
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < SIDES; s++) begin : g_chip
    ats_frame_timer u_timer (
        .clk            (clk),
        .rst_n          (rst_n[s]),
        .frame_cycle    (frame[s].frame_cycle),
        .control_slot   (frame[s].control_slot),
        .data_slot      (frame[s].data_slot),
        .data_slot_index(frame[s].data_slot_index)
    );

    ats_link u_link (
        .clk           (clk),
        .rst_n         (rst_n[s]),
        .frame         (frame[s]),
        .cfg           (cfg[s]),
        .link_pcs_tx   (wire_tx[s]),
        .pcs_link_rx   (wire_rx[s]),
        .pcs_link_lock (lock[s]),
        .tx_cell_ready (tx_cell_ready[s]),
        .tx_beat_valid (tx_beat_valid[s]),
        .tx_beat       (tx_beat[s]),
        .tx_entry_valid(tx_entry_valid[s]),
        .tx_entry      (tx_entry[s]),
        .tx_entry_ready(tx_entry_ready[s]),
        .tx_local      (tx_local[s]),
        .rx_beat_valid (rx_beat_valid[s]),
        .rx_beat       (rx_beat[s]),
        .rx_entry_valid(rx_entry_valid[s]),
        .rx_entry      (rx_entry[s]),
        .rx_local      (rx_local[s]),
        .peer          (peer[s]),
        .state         (state[s]),
        .events        (events[s])
    );

    // Beats toward side s come from the other side
    ats_link_pcs_model #(
        .MAX_LATENCY(64)
    ) u_pcs (
        .clk                (clk),
        .rst_n              (rst_n[0] && rst_n[1]),
        .latency            (latency),
        .in_beat            (wire_tx[1-s]),
        .out_beat           (wire_rx[s]),
        .out_lock           (lock[s]),
        .out_fault          (fault_at_port[s]),
        .force_unlock       (force_unlock[s]),
        .silence            (silence[s]),
        .corrupt_cell_arm   (corrupt_cell_arm[s]),
        .corrupt_cell_beat  (corrupt_cell_beat[s]),
        .corrupt_control_arm(corrupt_control_arm[s]),
        .drop_cell_arm      (drop_cell_arm[s]),
        .drop_cell_beat     (drop_cell_beat[s]),
        .inject_on          (inject_on[s]),
        .inject_beat        (inject_beat[s]),
        .faults_done        (faults_done[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Cell producers, scoreboards and monitors
  // ---------------------------------------------------------------------------
  producer_mode_e producer_mode[SIDES];
  int producer_gap[SIDES];
  int unsigned next_cell_id[SIDES];
  cell_bits_t sent_cells[SIDES][$];
  int cells_made[SIDES];
  int cells_checked[SIDES];
  int cells_lost[SIDES];
  bit allow_loss[SIDES];
  int straddles[SIDES];

  int entry_rate[SIDES];
  int unsigned next_entry_serial[SIDES];
  ctrl_entry_t sent_entries[SIDES][$];
  int entries_checked[SIDES];
  int entries_lost[SIDES];

  int count_crc_error[SIDES];
  int count_entry_dropped[SIDES];
  int count_went_up[SIDES];
  int count_went_down[SIDES];
  int count_cell_sent[SIDES];
  int count_cell_received[SIDES];
  int count_control_sent[SIDES];
  int count_control_received[SIDES];
  int last_beat_at_port[SIDES];
  int control_slot_beats[SIDES];

  function automatic cell_bits_t make_cell(int side, int unsigned id);
    cell_bits_t   cell_value;
    cell_header_t header;
    for (int b = 0; b < BEATS_PER_CELL; b++) cell_value[BEAT_WIDTH*b+:BEAT_WIDTH] = rng.bits256();
    header = cell_header_t'(cell_value[127:0]);
    header.crc = '0;
    header.cell_type = CELL_UNICAST;
    header.src_fi = FI_ID_WIDTH'(side);
    cell_value[127:0] = header;
    cell_value[128+:32] = id;
    return cell_value;
  endfunction

  task automatic record_cell(int side, cell_bits_t cell_value);
    cell_value[HEADER_CRC_LSB+:32] = cell_crc(cell_value);
    sent_cells[side].push_back(cell_value);
    cells_made[side]++;
  endtask

  // Match a received cell_value against the cells sent from the far side
  task automatic check_cell(int side, cell_bits_t cell_value);
    int from;
    int unsigned id;
    from = 1 - side;
    id   = cell_value[128+:32];
    while (sent_cells[from].size() > 0 && sent_cells[from][0][128+:32] != id && $signed(
        sent_cells[from][0][128+:32] - id
    ) < 0) begin
      if (!allow_loss[side]) begin
        fail($sformatf(
             "side %0d: cell %0d missing (got %0d)", side, sent_cells[from][0][128+:32], id));
      end
      cells_lost[side]++;
      void'(sent_cells[from].pop_front());
    end
    if (sent_cells[from].size() == 0 || sent_cells[from][0][128+:32] != id) begin
      fail($sformatf("side %0d: unexpected cell %0d", side, id));
    end else begin
      if (sent_cells[from][0] !== cell_value)
        fail($sformatf("side %0d: cell %0d data differs", side, id));
      void'(sent_cells[from].pop_front());
      cells_checked[side]++;
    end
  endtask

  for (genvar s = 0; s < SIDES; s++) begin : g_tb
    int beat;
    bit pending;
    int wait_slots;
    cell_bits_t cell_value;
    cell_bits_t rx_cell;
    int rx_index;
    bit entry_hold;
    ctrl_entry_t entry;
    int wire_beat;
    bit wire_in_cell;
    bit wire_seen_control;
    int state_up_age;
    link_state_e state_hist[2];
    int lock_age;
    int slots_since_hello;
    logic prev_control_slot;

    // Producer, driven at the falling edge for the current cycle
    always @(negedge clk) begin
      tx_beat_valid[s] = 1'b0;
      tx_beat[s] = '0;
      if (!rst_n[s] || producer_mode[s] == PRODUCER_OFF) begin
        beat = -1;
        pending = 1'b0;
      end else if (producer_mode[s] == PRODUCER_FI) begin
        // A read starts at the phase slot and beat b comes BM_LATENCY + b data slots later
        if (frame[s].data_slot) begin
          if (beat < 0 && pending && wait_slots == 0) begin
            beat = 0;
            pending = 1'b0;
            cell_value = make_cell(s, next_cell_id[s]++);
          end
          if (beat >= 0) begin
            tx_beat_valid[s] = 1'b1;
            tx_beat[s] = '{
                sop: beat == 0,
                eop: beat == 7,
                data: cell_value[BEAT_WIDTH*beat+:BEAT_WIDTH]
            };
            beat++;
            if (beat == BEATS_PER_CELL) begin
              record_cell(s, cell_value);
              beat = -1;
            end
          end
          if (pending && wait_slots > 0) wait_slots--;
          if (!pending && frame[s].data_slot_index[2:0] == 3'(cfg[s].link_id) &&
              tx_cell_ready[s] && (rng.range(
                  0, 99
              ) >= producer_gap[s])) begin
            pending = 1'b1;
            wait_slots = BM_LATENCY - 1;
          end
        end
      end else begin
        if (beat < 0 && tx_cell_ready[s] && (rng.range(0, 99) >= producer_gap[s])) begin
          beat = 0;
          cell_value = make_cell(s, next_cell_id[s]++);
        end
        if (beat >= 0 && (beat == 0 || rng.range(0, 99) >= producer_gap[s])) begin
          tx_beat_valid[s] = 1'b1;
          tx_beat[s] = '{
              sop: beat == 0,
              eop: beat == 7,
              data: cell_value[BEAT_WIDTH*beat+:BEAT_WIDTH]
          };
          beat++;
          if (beat == BEATS_PER_CELL) begin
            record_cell(s, cell_value);
            beat = -1;
          end
        end
      end
    end

    // Addressed entry source
    always @(negedge clk) begin
      if (!rst_n[s]) begin
        entry_hold = 1'b0;
      end else if (!entry_hold && entry_rate[s] > 0 && rng.range(0, 99) < entry_rate[s]) begin
        entry_hold = 1'b1;
        entry =
            make_addressed(entry_type_e'(8 + next_entry_serial[s] % 4), NODE, next_entry_serial[s]);
        next_entry_serial[s]++;
      end
      tx_entry_valid[s] = entry_hold;
      tx_entry[s] = entry_hold ? entry : '0;
      if (entry_hold && tx_entry_ready[s]) begin
        sent_entries[s].push_back(entry);
        entry_hold = 1'b0;
      end
    end

    // Cell receiver
    always @(negedge clk) begin
      if (!rst_n[s]) begin
        rx_index = 0;
      end else begin
        if (rx_index != 0 && !rx_beat_valid[s]) begin
          fail($sformatf("side %0d: gap inside a delivered cell", s));
          rx_index = 0;
        end
        if (rx_beat_valid[s]) begin
          if (rx_beat[s].sop != (rx_index == 0) || rx_beat[s].eop != (rx_index == 7)) begin
            fail($sformatf("side %0d: sop or eop wrong on delivered beat %0d", s, rx_index));
          end
          rx_cell[BEAT_WIDTH*rx_index+:BEAT_WIDTH] = rx_beat[s].data;
          rx_index++;
          if (rx_index == BEATS_PER_CELL) begin
            check_cell(s, rx_cell);
            rx_index = 0;
          end
        end
      end
    end

    // Entry receiver
    always @(negedge clk) begin
      if (rst_n[s] && rx_entry_valid[s]) begin
        while (sent_entries[1-s].size() > 0 && sent_entries[1-s][0] != rx_entry[s] &&
               allow_loss[s]) begin
          entries_lost[s]++;
          void'(sent_entries[1-s].pop_front());
        end
        if (sent_entries[1-s].size() == 0 || sent_entries[1-s][0] != rx_entry[s]) begin
          fail($sformatf("side %0d: unexpected entry %h", s, rx_entry[s]));
        end else begin
          void'(sent_entries[1-s].pop_front());
          entries_checked[s]++;
        end
      end
    end

    // Progress
    always @(negedge clk) begin
      if (rst_n[s] && events[s].went_down) $display("[%0d] side %0d went DOWN", cycle, s);
      if (rst_n[s] && events[s].went_up) $display("[%0d] side %0d went UP", cycle, s);
    end

    // Events
    always @(negedge clk) begin
      if (rst_n[s]) begin
        count_crc_error[s] += int'(events[s].crc_error);
        count_entry_dropped[s] += int'(events[s].entry_dropped);
        count_went_up[s] += int'(events[s].went_up);
        count_went_down[s] += int'(events[s].went_down);
        count_cell_sent[s] += int'(events[s].cell_sent);
        count_cell_received[s] += int'(events[s].cell_received);
        count_control_sent[s] += int'(events[s].control_sent);
        count_control_received[s] += int'(events[s].control_received);
        if (wire_rx[s].valid && lock[s]) last_beat_at_port[s] = cycle;
      end
    end

    // Transmit wire rules
    always @(negedge clk) begin
      if (!rst_n[s]) begin
        wire_in_cell = 1'b0;
        wire_beat = 0;
        state_up_age = 0;
        state_hist[0] = LINK_DOWN;
        state_hist[1] = LINK_DOWN;
        lock_age = 0;
        slots_since_hello = 0;
      end else begin
        // The wire shows the state of two cycles before
        state_up_age = (state_hist[1] == LINK_UP) ? state_up_age + 1 : 0;
        state_hist[1] = state_hist[0];
        state_hist[0] = state[s];
        lock_age = (lock[s] && cfg[s].enable) ? lock_age + 1 : 0;
        if (frame[s].control_slot && lock_age > 4) begin
          if (!(wire_tx[s].valid && wire_tx[s].control && wire_tx[s].sop)) begin
            fail($sformatf("side %0d: no control beat in the control slot", s));
          end else begin
            bit local_seen;
            bit hello_seen;
            local_seen = 1'b0;
            hello_seen = 1'b0;
            control_slot_beats[s]++;
            for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
              ctrl_entry_t e;
              e = wire_tx[s].data[j*ENTRY_WIDTH+:ENTRY_WIDTH];
              if (e.entry_type == ENTRY_HELLO) hello_seen = 1'b1;
              if (e.entry_type inside {ENTRY_HELLO, ENTRY_PAUSE, ENTRY_REACH, ENTRY_ALLOW}) begin
                local_seen = 1'b1;
              end
              if ((s == SIDE_FI && e.entry_type inside {ENTRY_REACH, ENTRY_ALLOW}) ||
                  (s == SIDE_PE && e.entry_type == ENTRY_PAUSE)) begin
                fail($sformatf("side %0d: link-local entry of the wrong build", s));
              end
            end
            if (!local_seen)
              fail($sformatf("side %0d: control slot without a link-local entry", s));
            slots_since_hello = hello_seen ? 0 : slots_since_hello + 1;
            if (slots_since_hello >= ((s == SIDE_PE) ? 4 : 2)) begin
              fail($sformatf("side %0d: no HELLO for %0d control slots", s, slots_since_hello));
            end
            if (wire_tx[s].data[CONTROL_CRC_LSB+:32] != control_crc(wire_tx[s].data)) begin
              fail($sformatf("side %0d: control beat CRC wrong on the wire", s));
            end
          end
        end
        if (wire_tx[s].valid && !wire_tx[s].control) begin
          if (wire_tx[s].sop) begin
            if (frame[s].data_slot_index[2:0] != 3'(cfg[s].link_id) || !frame[s].data_slot) begin
              fail($sformatf("side %0d: cell started outside its phase", s));
            end
            if (state_up_age < 1) fail($sformatf("side %0d: cell started while not UP", s));
            wire_in_cell = 1'b1;
            wire_beat = 1;
            wire_seen_control = 1'b0;
          end else if (wire_in_cell) begin
            wire_beat++;
            if (wire_beat == BEATS_PER_CELL) begin
              wire_in_cell = 1'b0;
              if (wire_seen_control) straddles[s]++;
            end
          end
        end else if (wire_tx[s].valid && wire_in_cell) begin
          wire_seen_control = 1'b1;
          if (!frame[s].control_slot)
            fail($sformatf("side %0d: extra control beat inside a cell", s));
        end else if (wire_in_cell && state_up_age > 0 && lock_age > 4) begin
          fail($sformatf("side %0d: idle cycle inside a cell", s));
          wire_in_cell = 1'b0;
        end else begin
          wire_in_cell = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic link_cfg_t default_cfg(int side);
    link_cfg_t c;
    c = '0;
    c.enable = 1'b1;
    c.is_pe = (side == SIDE_PE);
    c.node_id = FI_ID_WIDTH'(NODE);
    c.plane_id = PLANE_ID_WIDTH'(PLANE);
    c.link_id = LINK_ID_WIDTH'((side == SIDE_PE) ? PE_LINK : FI_PHASE);
    c.check_peer = 1'b0;
    c.expect_node_id = FI_ID_WIDTH'(NODE);
    c.expect_plane_id = PLANE_ID_WIDTH'(PLANE);
    c.crc_error_limit = 8'd4;
    c.crc_error_window = 16'd2000;
    c.refresh_interval = 16'd0;
    return c;
  endfunction

  task automatic clear_side(int s);
    producer_mode[s] = PRODUCER_OFF;
    producer_gap[s] = 0;
    entry_rate[s] = 0;
    allow_loss[s] = 1'b0;
    force_unlock[s] = 1'b0;
    silence[s] = 1'b0;
    corrupt_cell_arm[s] = 1'b0;
    corrupt_cell_beat[s] = '0;
    corrupt_control_arm[s] = 1'b0;
    drop_cell_arm[s] = 1'b0;
    drop_cell_beat[s] = '0;
    inject_on[s] = 1'b0;
    inject_beat[s] = '0;
    tx_local[s] = '0;
    sent_cells[s].delete();
    sent_entries[s].delete();
  endtask

  // Reset both chips, the second one a few cycles later so the frames differ
  task automatic reset_all(int offset);
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    for (int s = 0; s < SIDES; s++) clear_side(s);
    wait_cycles(4);
    rst_n[0] = 1'b1;
    wait_cycles(offset);
    rst_n[1] = 1'b1;
  endtask

  task automatic wait_up(int limit, string what);
    int start;
    start = cycle;
    while (!(state[0] == LINK_UP && state[1] == LINK_UP) && cycle - start < limit) wait_cycles(1);
    if (state[0] != LINK_UP || state[1] != LINK_UP) begin
      fail($sformatf(
           "%s: links not UP after %0d cycles (%s, %s)",
           what,
           limit,
           state[0].name(),
           state[1].name()
           ));
    end else begin
      $display("[%0d] %s: both links UP after %0d cycles", cycle, what, cycle - start);
    end
    wait_cycles(2);
  endtask

  task automatic drain(int limit);
    int start;
    start = cycle;
    producer_mode[0] = PRODUCER_OFF;
    producer_mode[1] = PRODUCER_OFF;
    entry_rate[0] = 0;
    entry_rate[1] = 0;
    while ((sent_cells[0].size() + sent_cells[1].size() + sent_entries[0].size() +
            sent_entries[1].size()) != 0 && cycle - start < limit) begin
      wait_cycles(1);
    end
    wait_cycles(8);
    for (int s = 0; s < SIDES; s++) begin
      if (sent_cells[s].size() != 0) begin
        if (allow_loss[1-s]) begin
          cells_lost[1-s] += sent_cells[s].size();
          sent_cells[s].delete();
        end else begin
          fail($sformatf("side %0d: %0d cells never delivered", s, sent_cells[s].size()));
        end
      end
      if (sent_entries[s].size() != 0) begin
        fail($sformatf("side %0d: %0d entries never delivered", s, sent_entries[s].size()));
      end
    end
  endtask

  task automatic start_traffic(int gap);
    producer_mode[SIDE_FI] = PRODUCER_FI;
    producer_mode[SIDE_PE] = PRODUCER_PE;
    producer_gap[0] = gap;
    producer_gap[1] = gap;
  endtask

  task automatic snapshot_counts(output int snap[SIDES][4]);
    for (int s = 0; s < SIDES; s++) begin
      snap[s][0] = count_crc_error[s];
      snap[s][1] = cells_checked[s];
      snap[s][2] = cells_lost[s];
      snap[s][3] = count_went_down[s];
    end
  endtask

  task automatic expect_equal(string what, int seen, int expected);
    if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
    else $display("[%0d] %s: %0d as expected", cycle, what, seen);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_train(bit check);
    int start;
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    cfg[0].check_peer = check;
    cfg[1].check_peer = check;
    reset_all(7);
    wait_up(20 * FRAME_CYCLES, check ? "training with peer check" : "training");
    expect_equal("FI went_up", count_went_up[0], 1);
    expect_equal("PE went_up", count_went_up[1], 1);
    if (!(peer[0].valid && peer[0].is_pe && peer[0].node_id == NODE && peer[0].plane_id == PLANE &&
          peer[0].link_id == PE_LINK)) begin
      fail($sformatf("FI side peer identity wrong: %p", peer[0]));
    end
    if (!(peer[1].valid && !peer[1].is_pe && peer[1].node_id == NODE &&
          peer[1].plane_id == PLANE && peer[1].link_id == FI_PHASE)) begin
      fail($sformatf("PE side peer identity wrong: %p", peer[1]));
    end
    start = count_went_down[0] + count_went_down[1];
    wait_cycles(30 * FRAME_CYCLES);
    if (state[0] != LINK_UP || state[1] != LINK_UP) fail("link left UP while idle");
    expect_equal("went_down while UP", count_went_down[0] + count_went_down[1] - start, 0);
    expect_equal("CRC errors", count_crc_error[0] + count_crc_error[1], 0);
    if (control_slot_beats[0] < 30 || control_slot_beats[1] < 30) fail("too few control beats");
    if (count_control_received[0] < 30 || count_control_received[1] < 30) begin
      fail("too few control beats received");
    end
  endtask

  task automatic test_wrong_peer();
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    cfg[1].check_peer = 1'b1;
    cfg[1].expect_node_id = FI_ID_WIDTH'(NODE + 1);
    reset_all(5);
    wait_cycles(10 * FRAME_CYCLES);
    for (int i = 0; i < 30 * FRAME_CYCLES; i++) begin
      if (state[1] != LINK_TRAINING) begin
        fail($sformatf("PE side left TRAINING with a wrong peer (%s)", state[1].name()));
        break;
      end
      wait_cycles(1);
    end
    if (state[0] != LINK_UP) fail("FI side without peer check should be UP");
    if (peer[1].node_id != NODE) fail("PE side should still report the peer it sees");
    $display("[%0d] wrong identity held the PE side in TRAINING for 30 frames", cycle);
    cfg[1].expect_node_id = FI_ID_WIDTH'(NODE);
    wait_up(6 * FRAME_CYCLES, "after fixing the expected identity");
  endtask

  task automatic test_cells(int gap);
    int start;
    int frames;
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    reset_all(11);
    wait_up(20 * FRAME_CYCLES, "cells");
    start_traffic(gap);
    frames = 300;
    start  = cycle;
    wait_cycles(frames * FRAME_CYCLES);
    $display("[%0d] %0d cells FI to PE and %0d PE to FI checked in %0d frames", cycle,
             cells_checked[1], cells_checked[0], frames);
    if (gap == 0) begin
      // Four cells per frame, less the pipeline fill at the start
      if (cells_checked[1] < 4 * frames - 8) fail("FI to PE below four cells per frame");
      if (cells_checked[0] < 4 * frames - 8) fail("PE to FI below four cells per frame");
    end
    drain(200);
    expect_equal("cells lost", cells_lost[0] + cells_lost[1], 0);
    expect_equal("FI cell_sent events", count_cell_sent[0], cells_made[0]);
    expect_equal("PE cell_received events", count_cell_received[1], cells_checked[1]);
    expect_equal("CRC errors", count_crc_error[0] + count_crc_error[1], 0);
    if (straddles[0] == 0 || straddles[1] == 0) fail("no cell straddled the control slot");
    else $display("[%0d] straddling cells: %0d and %0d", cycle, straddles[0], straddles[1]);
  endtask

  task automatic test_crc();
    int snap[SIDES][4];
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    reset_all(3);
    wait_up(20 * FRAME_CYCLES, "crc");
    start_traffic(0);
    entry_rate[0] = 20;
    entry_rate[1] = 20;
    allow_loss[0] = 1'b1;
    allow_loss[1] = 1'b1;
    wait_cycles(20 * FRAME_CYCLES);

    // One cell_value beat corrupted toward the PE
    snapshot_counts(snap);
    corrupt_cell_beat[1] = 3'd5;
    corrupt_cell_arm[1]  = 1'b1;
    wait_cycles(1);
    corrupt_cell_arm[1] = 1'b0;
    wait_cycles(10 * FRAME_CYCLES);
    expect_equal("PE CRC errors after a bad cell", count_crc_error[1] - snap[1][0], 1);
    expect_equal("PE cells lost after a bad cell", cells_lost[1] - snap[1][2], 1);

    // A header beat corrupted toward the FI
    snapshot_counts(snap);
    corrupt_cell_beat[0] = 3'd0;
    corrupt_cell_arm[0]  = 1'b1;
    wait_cycles(1);
    corrupt_cell_arm[0] = 1'b0;
    wait_cycles(10 * FRAME_CYCLES);
    expect_equal("FI CRC errors after a bad header", count_crc_error[0] - snap[0][0], 1);
    expect_equal("FI cells lost after a bad header", cells_lost[0] - snap[0][2], 1);

    // A control beat corrupted toward the PE: no cell_value lost
    snapshot_counts(snap);
    allow_loss[1] = 1'b0;
    entry_rate[0] = 0;
    wait_cycles(2 * FRAME_CYCLES);
    corrupt_control_arm[1] = 1'b1;
    wait_cycles(1);
    corrupt_control_arm[1] = 1'b0;
    wait_cycles(10 * FRAME_CYCLES);
    expect_equal("PE CRC errors after a bad control beat", count_crc_error[1] - snap[1][0], 1);
    expect_equal("PE cells lost after a bad control beat", cells_lost[1] - snap[1][2], 0);
    expect_equal("faults applied", faults_done[0] + faults_done[1], 3);
    if (state[0] != LINK_UP || state[1] != LINK_UP) fail("single errors took a link down");
    allow_loss[0] = 1'b0;
    drain(300);
  endtask

  task automatic test_entries();
    int start;
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    reset_all(9);
    wait_up(20 * FRAME_CYCLES, "entries");
    start_traffic(0);
    entry_rate[0] = 60;
    entry_rate[1] = 60;
    wait_cycles(20 * FRAME_CYCLES);
    begin
      int base[SIDES];
      base[0] = entries_checked[0];
      base[1] = entries_checked[1];
      wait_cycles(40 * FRAME_CYCLES);
      // Cells fill every data slot, so entries ride the control slot only
      for (int s = 0; s < SIDES; s++) begin
        if (entries_checked[s] - base[s] < 3 * 40 - 3) begin
          fail($sformatf(
               "side %0d: %0d entries in 40 full frames, expected three per frame",
               s,
               entries_checked[s] - base[s]
               ));
        end
      end
      $display("[%0d] entries in 40 frames of full cell load: %0d and %0d", cycle,
               entries_checked[0] - base[0], entries_checked[1] - base[1]);
    end

    // Link-local state while the control slots are busy with entries
    for (int round = 0; round < 6; round++) begin
      link_local_t fi_local;
      link_local_t pe_local;
      int limit_fi;
      int limit_pe;
      int seen_fi;
      int seen_pe;
      fi_local = '0;
      fi_local.paused = NUM_CLASSES'(rng.next());
      pe_local = '0;
      pe_local.reachable = {rng.next(), rng.next()};
      pe_local.allow_total = CREDIT_COUNT_WIDTH'(rng.next());
      tx_local[SIDE_FI] = fi_local;
      tx_local[SIDE_PE] = pe_local;
      start = cycle;
      limit_fi = 2 * FRAME_CYCLES + latency + 10;
      limit_pe = 4 * FRAME_CYCLES + latency + 10;
      seen_fi = -1;
      seen_pe = -1;
      while (cycle - start <= limit_pe + 5) begin
        if (seen_fi < 0 && rx_local[SIDE_PE].paused == fi_local.paused) seen_fi = cycle - start;
        if (seen_pe < 0 && rx_local[SIDE_FI].reachable == pe_local.reachable &&
            rx_local[SIDE_FI].allow_total == pe_local.allow_total) begin
          seen_pe = cycle - start;
        end
        wait_cycles(1);
      end
      if (seen_fi < 0 || seen_fi > limit_fi) fail($sformatf("PAUSE took %0d cycles", seen_fi));
      if (seen_pe < 0 || seen_pe > limit_pe) begin
        fail($sformatf("REACH and ALLOW took %0d cycles", seen_pe));
      end
      $display("[%0d] link-local round %0d: PAUSE after %0d, REACH and ALLOW after %0d cycles",
               cycle, round, seen_fi, seen_pe);
    end
    // Cells with gaps leave data slots for extra control beats
    producer_gap[0] = 50;
    producer_gap[1] = 50;
    entry_rate[0]   = 90;
    entry_rate[1]   = 90;
    wait_cycles(50 * FRAME_CYCLES);
    drain(400);
    $display("[%0d] entries checked: %0d at the FI, %0d at the PE", cycle, entries_checked[0],
             entries_checked[1]);
    if (entries_checked[0] < 800 || entries_checked[1] < 800) fail("too few entries exchanged");
    expect_equal("entries dropped", count_entry_dropped[0] + count_entry_dropped[1], 0);
    expect_equal("cells lost", cells_lost[0] + cells_lost[1], 0);
  endtask

  // Drive the injected stream toward side s for one cycle
  task automatic inject(int s, pcs_beat_t beat);
    inject_beat[s] = beat;
    wait_cycles(1);
  endtask

  task automatic inject_idle(int s, int n);
    repeat (n) inject(s, '0);
  endtask

  task automatic inject_cell(int s, cell_bits_t cell_value, bit expect_good, int control_after,
                             int cut_after, int cut_kind);
    cell_value[HEADER_CRC_LSB+:32] = cell_crc(cell_value);
    if (expect_good) sent_cells[1-s].push_back(cell_value);
    for (int b = 0; b < BEATS_PER_CELL; b++) begin
      pcs_beat_t beat;
      if (b == cut_after) begin
        unique case (cut_kind)
          0: inject(s, '0);
          1: begin
            inject(s, make_control('0, '0, '0, '0));
            inject(s, make_control('0, '0, '0, '0));
          end
          default: ;
        endcase
        if (cut_kind == 2) break;
      end
      beat = '0;
      beat.valid = 1'b1;
      beat.sop = (b == 0);
      beat.data = cell_value[BEAT_WIDTH*b+:BEAT_WIDTH];
      inject(s, beat);
      if (b == control_after) inject(s, make_control('0, '0, '0, '0));
    end
  endtask

  task automatic test_framing();
    int snap[SIDES][4];
    int s;
    pcs_beat_t orphan;
    s = SIDE_PE;
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    cfg[1].crc_error_limit = 8'd0;
    reset_all(4);
    wait_up(20 * FRAME_CYCLES, "framing");
    wait_cycles(3);
    inject_on[s] = 1'b1;
    inject_idle(s, 4);

    snapshot_counts(snap);
    inject_cell(s, make_cell(0, 1000), 1'b1, -1, -1, 0);
    inject_cell(s, make_cell(0, 1001), 1'b1, 3, -1, 0);
    inject_idle(s, 20);
    expect_equal("good injected cells", cells_checked[s] - snap[s][1], 2);
    expect_equal("errors for good cells", count_crc_error[s] - snap[s][0], 0);

    snapshot_counts(snap);
    inject_cell(s, make_cell(0, 1002), 1'b0, -1, 4, 1);
    inject_idle(s, 20);
    expect_equal("errors for a cell with two control beats", count_crc_error[s] - snap[s][0], 1);

    snapshot_counts(snap);
    inject_cell(s, make_cell(0, 1003), 1'b0, -1, 5, 2);
    inject_cell(s, make_cell(0, 1004), 1'b1, -1, -1, 0);
    inject_idle(s, 20);
    expect_equal("errors for a cell cut by a sop", count_crc_error[s] - snap[s][0], 1);

    snapshot_counts(snap);
    inject_cell(s, make_cell(0, 1005), 1'b0, -1, 2, 0);
    inject_idle(s, 20);
    expect_equal("errors for an idle inside a cell", count_crc_error[s] - snap[s][0], 1);

    snapshot_counts(snap);
    orphan = '0;
    orphan.valid = 1'b1;
    repeat (3) inject(s, orphan);
    inject_idle(s, 2);
    inject_cell(s, make_cell(0, 1006), 1'b1, -1, -1, 0);
    inject_idle(s, 20);
    expect_equal("errors for a run of orphan beats", count_crc_error[s] - snap[s][0], 1);
    expect_equal("cells delivered around the faults", cells_checked[s] - snap[s][1], 1);
    if (state[s] != LINK_UP) fail("framing faults took the link down with the limit off");

    // Loss of lock inside a cell_value
    snapshot_counts(snap);
    fork
      inject_cell(s, make_cell(0, 1007), 1'b0, -1, -1, 0);
      begin
        wait_cycles(4);
        force_unlock[s] = 1'b1;
        wait_cycles(1);
        force_unlock[s] = 1'b0;
      end
    join
    inject_idle(s, 20);
    expect_equal("errors for loss of lock inside a cell", count_crc_error[s] - snap[s][0], 1);
    inject_on[s] = 1'b0;
    expect_equal("cells lost", cells_lost[s], 0);
  endtask

  // Idle with a keepalive control beat every 30 cycles
  task automatic inject_keepalive(int s, int n);
    for (int i = 0; i < n; i++) inject(s, (i % 30 == 29) ? make_control('0, '0, '0, '0) : '0);
  endtask

  task automatic inject_hello(int s, link_state_e hello_state, int node);
    inject(s, make_control('0, make_hello(hello_state, 1'b0, node, PLANE, FI_PHASE), '0, '0));
  endtask

  task automatic expect_training(string what);
    if (state[SIDE_PE] != LINK_TRAINING) begin
      fail($sformatf("%s: PE side is %s, expected TRAINING", what, state[SIDE_PE].name()));
    end else begin
      $display("[%0d] %s: still TRAINING", cycle, what);
    end
  endtask

  task automatic test_hello();
    int s;
    int sent_at;
    s = SIDE_PE;
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    cfg[1].check_peer = 1'b1;
    reset_all(3);
    inject_on[s] = 1'b1;
    inject_keepalive(s, 10);
    expect_training("before any HELLO");
    inject_hello(s, LINK_TRAINING, NODE);
    inject_keepalive(s, 20);
    expect_training("after one passing HELLO");
    inject_hello(s, LINK_DOWN, NODE);
    inject_keepalive(s, 20);
    inject_hello(s, LINK_UP, NODE);
    inject_keepalive(s, 20);
    expect_training("after a HELLO showing DOWN and one passing HELLO");
    inject_hello(s, LINK_UP, NODE + 1);
    inject_keepalive(s, 20);
    inject_hello(s, LINK_UP, NODE);
    inject_keepalive(s, 20);
    expect_training("after a HELLO of the wrong node and one passing HELLO");
    sent_at = cycle;
    inject_hello(s, LINK_UP, NODE);
    while (state[s] != LINK_UP && cycle - sent_at < 20) inject(s, '0);
    expect_equal("cycles from the second passing HELLO to UP", cycle - sent_at, REACT_HELLO);
    if (state[SIDE_FI] != LINK_UP) fail("FI side should be UP from the PE side HELLOs");
    inject_on[s] = 1'b0;
    wait_cycles(5 * FRAME_CYCLES);
    if (state[s] != LINK_UP) fail("PE side left UP after the injection ended");
  endtask

  task automatic test_overflow();
    int s;
    int offered;
    ctrl_entry_t e[4];
    s = SIDE_PE;
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    reset_all(6);
    wait_up(20 * FRAME_CYCLES, "overflow");
    wait_cycles(3);
    inject_on[s] = 1'b1;
    allow_loss[s] = 1'b1;
    offered = 0;
    for (int n = 0; n < 6; n++) begin
      for (int j = 0; j < 4; j++) begin
        e[j] = make_addressed(ENTRY_GRANT, NODE, 5000 + offered);
        sent_entries[1-s].push_back(e[j]);
        offered++;
      end
      inject(s, make_control(e[0], e[1], e[2], e[3]));
    end
    inject_idle(s, 30);
    $display("[%0d] %0d entries offered, %0d delivered, %0d drops counted", cycle, offered,
             entries_checked[s], count_entry_dropped[s]);
    if (count_entry_dropped[s] == 0) fail("no overflow drops counted");
    expect_equal("delivered plus dropped",
                 entries_checked[s] + entries_lost[s] + sent_entries[1-s].size(), offered);
    expect_equal("dropped entries counted", count_entry_dropped[s],
                 entries_lost[s] + sent_entries[1-s].size());
    if (entries_checked[s] < 8) fail("the first eight entries must be kept");
    sent_entries[1-s].delete();
    inject_on[s] = 1'b0;
    if (state[s] != LINK_UP) fail("overflow took the link down");
  endtask

  // Measure the cycles from a cause to the first cycle the PE side is not UP
  task automatic measure_down(string what, int cause_cycle, int expected);
    int start;
    int down_at;
    int up_at;
    start = cycle;
    while (state[SIDE_PE] == LINK_UP && cycle - start < 200) wait_cycles(1);
    down_at = cycle;
    if (state[SIDE_PE] == LINK_UP) begin
      fail($sformatf("%s: link stayed UP", what));
      return;
    end
    if (down_at - cause_cycle != expected) begin
      fail($sformatf(
           "%s: state left UP %0d cycles after the cause, specified %0d",
           what,
           down_at - cause_cycle,
           expected
           ));
    end else begin
      $display("[%0d] %s: state left UP %0d cycles after the cause", cycle, what,
               down_at - cause_cycle);
    end
  endtask

  task automatic recover(string what, int down_at);
    int left_down;
    while (state[SIDE_PE] == LINK_DOWN && cycle - down_at < 400) wait_cycles(1);
    left_down = cycle;
    if (left_down - down_at < FRAME_CYCLES) begin
      fail($sformatf("%s: DOWN for only %0d cycles", what, left_down - down_at));
    end
    wait_up(20 * FRAME_CYCLES, what);
  endtask

  task automatic test_down(string cause);
    int cause_cycle;
    int down_at;
    int cells_before;
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    cfg[1].crc_error_limit = 8'd2;
    cfg[1].crc_error_window = 16'd400;
    reset_all(2);
    wait_up(20 * FRAME_CYCLES, cause);
    start_traffic(0);
    entry_rate[0] = 30;
    entry_rate[1] = 30;
    wait_cycles(20 * FRAME_CYCLES);
    allow_loss[0] = 1'b1;
    allow_loss[1] = 1'b1;
    if (cause == "lock") begin
      cause_cycle = cycle;
      force_unlock[SIDE_PE] = 1'b1;
      measure_down("loss of lock", cause_cycle, REACT_LOCK);
      down_at = cycle;
      force_unlock[SIDE_PE] = 1'b0;
    end else if (cause == "disable") begin
      cause_cycle = cycle;
      cfg[SIDE_PE].enable = 1'b0;
      measure_down("disable", cause_cycle, REACT_ENABLE);
      down_at = cycle;
      cfg[SIDE_PE].enable = 1'b1;
    end else if (cause == "silence") begin
      silence[SIDE_PE] = 1'b1;
      cause_cycle = last_beat_at_port[SIDE_PE] + LINK_SILENCE_LIMIT;
      measure_down("silence", cause_cycle, REACT_SILENCE);
      down_at = cycle;
      silence[SIDE_PE] = 1'b0;
    end else if (cause == "cut") begin
      // A beat lost inside a cell with a limit of one
      cfg[SIDE_PE].crc_error_limit = 8'd1;
      drop_cell_beat[SIDE_PE] = 3'd3;
      drop_cell_arm[SIDE_PE] = 1'b1;
      wait_cycles(1);
      drop_cell_arm[SIDE_PE] = 1'b0;
      while (!fault_at_port[SIDE_PE]) wait_cycles(1);
      cause_cycle = cycle;
      measure_down("cut cell", cause_cycle, REACT_CUT);
      down_at = cycle;
      wait_cycles(2);
      expect_equal("errors after the cut cell", count_crc_error[SIDE_PE], 1);
    end else begin
      // Two bad cells within the window
      corrupt_cell_beat[SIDE_PE] = 3'd7;
      corrupt_cell_arm[SIDE_PE]  = 1'b1;
      wait_cycles(1);
      corrupt_cell_arm[SIDE_PE] = 1'b0;
      wait (faults_done[SIDE_PE] == 1);
      while (!fault_at_port[SIDE_PE]) wait_cycles(1);
      wait_cycles(8);
      if (state[SIDE_PE] != LINK_UP) fail("one CRC error took the link down with a limit of two");
      expect_equal("CRC errors after the first bad cell", count_crc_error[SIDE_PE], 1);
      corrupt_cell_arm[SIDE_PE] = 1'b1;
      wait_cycles(1);
      corrupt_cell_arm[SIDE_PE] = 1'b0;
      wait (faults_done[SIDE_PE] == 2);
      while (!fault_at_port[SIDE_PE]) wait_cycles(1);
      cause_cycle = cycle;
      measure_down("CRC errors", cause_cycle, REACT_CRC);
      down_at = cycle;
      wait_cycles(2);
      expect_equal("CRC errors after the second bad cell", count_crc_error[SIDE_PE], 2);
    end
    recover(cause, down_at);
    expect_equal("PE went_down", count_went_down[SIDE_PE], 1);

    // Traffic flows again without loss once both ends are UP
    wait_cycles(4 * FRAME_CYCLES);
    cells_before  = cells_lost[0] + cells_lost[1];
    allow_loss[0] = 1'b0;
    allow_loss[1] = 1'b0;
    wait_cycles(30 * FRAME_CYCLES);
    drain(300);
    expect_equal("cells lost after recovery", cells_lost[0] + cells_lost[1], cells_before);
  endtask

  task automatic test_reset();
    int down_at;
    int lost_before;
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    reset_all(8);
    wait_up(20 * FRAME_CYCLES, "reset");
    start_traffic(10);
    entry_rate[0] = 30;
    entry_rate[1] = 30;
    wait_cycles(40 * FRAME_CYCLES + 17);
    allow_loss[0] = 1'b1;
    allow_loss[1] = 1'b1;
    lost_before   = count_went_down[SIDE_FI];
    $display("[%0d] resetting the PE side in mid-traffic", cycle);
    rst_n[SIDE_PE] = 1'b0;
    wait_cycles(25);
    rst_n[SIDE_PE] = 1'b1;
    down_at = cycle;
    wait_up(30 * FRAME_CYCLES, "after the PE reset");
    expect_equal("FI side went_down during the PE reset", count_went_down[SIDE_FI] - lost_before,
                 1);
    wait_cycles(4 * FRAME_CYCLES);
    lost_before   = cells_lost[0] + cells_lost[1];
    allow_loss[0] = 1'b0;
    allow_loss[1] = 1'b0;
    wait_cycles(60 * FRAME_CYCLES);
    drain(300);
    expect_equal("cells lost after recovery", cells_lost[0] + cells_lost[1], lost_before);
    if (cells_checked[0] < 250 || cells_checked[1] < 250) fail("too few cells after the reset");
    $display("[%0d] %0d cells lost around the reset, %0d cells checked", cycle, lost_before,
             cells_checked[0] + cells_checked[1]);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int gap;
    seed = ats_common_tb_pkg::plusarg_seed(1);
    rng  = new(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "train";
    if (!$value$plusargs("latency=%d", latency)) latency = 16;
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    for (int s = 0; s < SIDES; s++) begin
      rst_n[s] = 1'b0;
      cfg[s]   = '0;
      clear_side(s);
      next_cell_id[s] = 1;
      next_entry_serial[s] = 0;
      cells_made[s] = 0;
      cells_checked[s] = 0;
      cells_lost[s] = 0;
      straddles[s] = 0;
      entries_checked[s] = 0;
      entries_lost[s] = 0;
      count_crc_error[s] = 0;
      count_entry_dropped[s] = 0;
      count_went_up[s] = 0;
      count_went_down[s] = 0;
      count_cell_sent[s] = 0;
      count_cell_received[s] = 0;
      count_control_sent[s] = 0;
      count_control_received[s] = 0;
      control_slot_beats[s] = 0;
      last_beat_at_port[s] = 0;
    end
    $display("ats_link_tb: test %s, seed %0d, latency %0d", test_name, seed, latency);
    unique case (test_name)
      "train": test_train(1'b0);
      "train_check": test_train(1'b1);
      "wrong_peer": test_wrong_peer();
      "hello": test_hello();
      "cells": test_cells(gap);
      "crc": test_crc();
      "entries": test_entries();
      "framing": test_framing();
      "overflow": test_overflow();
      "down_lock": test_down("lock");
      "down_disable": test_down("disable");
      "down_silence": test_down("silence");
      "down_crc": test_down("crc");
      "down_cut": test_down("cut");
      "reset": test_reset();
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
