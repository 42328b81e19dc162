// Plane link testbench: two links back to back through a PCS model

module ats_link_tb;

  import ats_pkg::*;
  import ats_link_tb_pkg::*;
  import ats_common_tb_pkg::tb_random;

  localparam int MAX_CYCLES = 400000;
  localparam int SIDES = 2;
  localparam int SIDE_FI = 0;
  localparam int SIDE_PE = 1;
  localparam int NODE = 13;
  localparam int PLANE = 3;
  localparam int READY_LEAD = 3;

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
    PRODUCER_PE  = 2,
    PRODUCER_MANUAL = 3
  } producer_mode_e;

  logic manual_valid[SIDES];
  cell_beat_t manual_beat[SIDES];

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
  logic rx_cell_good[SIDES];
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

  // Link phases, set by plusargs so that a test can put the ready cycle
  // before the control slot and the phase slot after it
  int fi_phase;
  int pe_link;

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
        .rx_cell_good  (rx_cell_good[s]),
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

  logic [BEAT_WIDTH-1:0] wire_expect[SIDES][$];
  int wire_due[SIDES][$];
  int wire_given[SIDES][$];
  int local_last[SIDES][4];
  int local_gap_max[SIDES][4];
  bit local_count_on;
  int local_seen_at[SIDES][4];
  int local_sends[SIDES][4];
  int local_repeats[SIDES][4];
  int local_extra[SIDES][4];
  int local_gap_min[SIDES][4];
  int control_beats_seen[SIDES];
  int cells_bad[SIDES];
  int rx_at[SIDES][$];
  bit rx_good_seen[SIDES][$];
  cell_bits_t rx_cells[SIDES][$];

  // Receive model: every delivered beat with its cycle, flags and good bit
  typedef struct {
    int at;
    logic [BEAT_WIDTH-1:0] data;
    bit known;
    bit sop;
    bit eop;
    bit good;
  } rx_expect_t;

  rx_expect_t exp_rx[SIDES][$];
  bit exp_rx_on[SIDES];
  int exp_errors[SIDES];
  int exp_good[SIDES];
  int exp_bad[SIDES];
  int fill_pending[SIDES];

  int count_crc_error[SIDES];
  int count_entry_dropped[SIDES];
  int count_went_up[SIDES];
  int count_went_down[SIDES];
  int count_crc_limit[SIDES];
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
    cell_value[HEADER_CRC_LSB+:32] = cell_crc(cell_value);
    return cell_value;
  endfunction

  // Link-local entry kind by its wire position in the lists: HELLO, then
  // PAUSE or REACH low, REACH high, ALLOW
  function automatic int local_kind(ctrl_entry_t e);
    reach_body_t reach;
    reach = reach_body_t'(e.body);
    unique case (e.entry_type)
      ENTRY_HELLO: return 0;
      ENTRY_PAUSE: return 1;
      ENTRY_REACH: return reach.half ? 2 : 1;
      ENTRY_ALLOW: return 3;
      default: return -1;
    endcase
  endfunction

  task automatic record_cell(int side, cell_bits_t cell_value);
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
    cell_bits_t cell_value;
    cell_bits_t rx_cell;
    int rx_index;
    int rx_gaps;
    bit entry_hold;
    ctrl_entry_t entry;
    int wire_beat;
    bit wire_in_cell;
    bit wire_seen_control;
    int state_up_age;
    link_state_e state_hist[2];
    int lock_age;
    int model_hold;
    bit model_check;

    // Producer, driven at the falling edge for the current cycle. Beat 0 goes
    // with tx_cell_ready and the rest follow; the FI producer skips the control
    // slot as the FI datapath does, the PE producer skips it at random.
    always @(negedge clk) begin
      tx_beat_valid[s] = 1'b0;
      tx_beat[s] = '0;
      if (producer_mode[s] == PRODUCER_MANUAL) begin
        beat = -1;
        tx_beat_valid[s] = manual_valid[s];
        tx_beat[s] = manual_beat[s];
      end else if (!rst_n[s] || producer_mode[s] == PRODUCER_OFF) begin
        beat = -1;
      end else begin
        bit skip;
        skip = frame[s].control_slot &&
            (producer_mode[s] == PRODUCER_FI || rng.range(0, 1) == 0);
        if (beat < 0 && tx_cell_ready[s] && rng.range(0, 99) >= producer_gap[s]) begin
          beat = 0;
          cell_value = make_cell(s, next_cell_id[s]++);
          wire_due[s].push_back(cycle + READY_LEAD + ((frame[s].frame_cycle >= 29) ? 1 : 0));
          wire_given[s].push_back(cycle);
        end
        if (beat >= 0 && !(beat > 0 && skip)) begin
          tx_beat_valid[s] = 1'b1;
          tx_beat[s] = '{
              sop: beat == 0,
              eop: beat == 7,
              data: cell_value[BEAT_WIDTH*beat+:BEAT_WIDTH]
          };
          wire_expect[s].push_back(tx_beat[s].data);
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

    // Cell receiver: eight beats from sop to eop with at most one gap, good
    // cells matched against the far side's cells
    always @(negedge clk) begin
      if (!rst_n[s]) begin
        rx_index = 0;
        rx_gaps = 0;
      end else begin
        if (rx_index != 0 && !rx_beat_valid[s]) begin
          rx_gaps++;
          if (rx_gaps > 1) begin
            fail($sformatf("side %0d: second gap inside a delivered cell", s));
            rx_index = 0;
          end
        end
        if (rx_beat_valid[s]) begin
          if (rx_beat[s].sop != (rx_index == 0) || rx_beat[s].eop != (rx_index == 7)) begin
            fail($sformatf("side %0d: sop or eop wrong on delivered beat %0d", s, rx_index));
          end
          if (exp_rx_on[s]) begin
            if (exp_rx[s].size() == 0) begin
              fail($sformatf("side %0d: beat delivered that the model does not expect", s));
            end else begin
              rx_expect_t e;
              e = exp_rx[s].pop_front();
              if (e.at != cycle || e.sop != rx_beat[s].sop || e.eop != rx_beat[s].eop ||
                  (e.known && e.data !== rx_beat[s].data) || (e.eop && e.good != rx_cell_good[s])) begin
                fail($sformatf(
                     "side %0d: delivered beat differs: cycle %0d (expected %0d), sop %0b/%0b, eop %0b/%0b, good %0b/%0b, data %s",
                     s, cycle, e.at, rx_beat[s].sop, e.sop, rx_beat[s].eop, e.eop, rx_cell_good[s],
                     e.good, (!e.known || e.data === rx_beat[s].data) ? "same" : "differs"));
              end
            end
          end
          rx_cell[BEAT_WIDTH*rx_index+:BEAT_WIDTH] = rx_beat[s].data;
          rx_at[s].push_back(cycle);
          rx_index++;
          if (rx_index == BEATS_PER_CELL) begin
            rx_good_seen[s].push_back(rx_cell_good[s]);
            rx_cells[s].push_back(rx_cell);
            if (rx_cell_good[s]) begin
              check_cell(s, rx_cell);
            end else begin
              cells_bad[s]++;
              $display("[%0d] side %0d: cell delivered with rx_cell_good low", cycle, s);
            end
            rx_index = 0;
            rx_gaps = 0;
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
        count_crc_limit[s] += int'(events[s].crc_limit);
        count_cell_sent[s] += int'(events[s].cell_sent);
        count_cell_received[s] += int'(events[s].cell_received);
        count_control_sent[s] += int'(events[s].control_sent);
        count_control_received[s] += int'(events[s].control_received);
        if (wire_rx[s].valid && lock[s]) last_beat_at_port[s] = cycle;
      end
    end

    // Transmit wire rules and the pass-through model: every cell beat leaves
    // unchanged and in order, beat 0 three data slots after it was given
    always @(negedge clk) begin
      if (!rst_n[s]) begin
        wire_in_cell = 1'b0;
        wire_beat = 0;
        state_up_age = 0;
        state_hist[0] = LINK_DOWN;
        state_hist[1] = LINK_DOWN;
        lock_age = 0;
        model_hold = READY_LEAD;
        for (int k = 0; k < 4; k++) local_last[s][k] = -1;
        wire_expect[s].delete();
        wire_due[s].delete();
        wire_given[s].delete();
      end else begin
        // The wire shows the state of two cycles before
        state_up_age = (state_hist[1] == LINK_UP) ? state_up_age + 1 : 0;
        state_hist[1] = state_hist[0];
        state_hist[0] = state[s];
        lock_age = (lock[s] && cfg[s].enable) ? lock_age + 1 : 0;
        if (state[s] != LINK_UP) begin
          wire_expect[s].delete();
          wire_due[s].delete();
          wire_given[s].delete();
          model_hold = READY_LEAD;
        end else if (model_hold > 0) begin
          model_hold--;
        end
        if (state_up_age == 0) begin
          for (int k = 0; k < 4; k++) local_last[s][k] = -1;
        end
        model_check = (model_hold == 0) && (producer_mode[s] != PRODUCER_MANUAL);
        if (frame[s].control_slot && lock_age > 4 &&
            !(wire_tx[s].valid && wire_tx[s].control && wire_tx[s].sop)) begin
          fail($sformatf("side %0d: no control beat in the control slot", s));
        end
        if (wire_tx[s].valid && wire_tx[s].control) begin
          control_beats_seen[s]++;
          if (frame[s].control_slot) control_slot_beats[s]++;
          if (wire_tx[s].data[CONTROL_CRC_LSB+:32] != control_crc(wire_tx[s].data)) begin
            fail($sformatf("side %0d: control beat CRC wrong on the wire", s));
          end
          for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
            ctrl_entry_t e;
            int kind;
            e = wire_tx[s].data[j*ENTRY_WIDTH+:ENTRY_WIDTH];
            kind = local_kind(e);
            if ((s == SIDE_FI && e.entry_type inside {ENTRY_REACH, ENTRY_ALLOW}) ||
                (s == SIDE_PE && e.entry_type == ENTRY_PAUSE)) begin
              fail($sformatf("side %0d: link-local entry of the wrong build", s));
            end
            if (kind >= 0 && state_up_age > 0) begin
              if (local_last[s][kind] >= 0 && cycle - local_last[s][kind] > local_gap_max[s][kind]) begin
                local_gap_max[s][kind] = cycle - local_last[s][kind];
              end
              local_last[s][kind] = cycle;
            end
            // Count the sends, taking a beat right after one that held the
            // entry as a repeat
            if (kind >= 0 && local_count_on) begin
              if (local_seen_at[s][kind] >= 0 && cycle - local_seen_at[s][kind] == 1) begin
                local_repeats[s][kind]++;
              end else begin
                local_sends[s][kind]++;
                if (local_seen_at[s][kind] >= 0 && cycle - local_seen_at[s][kind] < local_gap_min[s][kind])
                  local_gap_min[s][kind] = cycle - local_seen_at[s][kind];
              end
              if (!frame[s].control_slot) local_extra[s][kind]++;
              local_seen_at[s][kind] = cycle;
            end
          end
        end
        if (wire_tx[s].valid && !wire_tx[s].control) begin
          if (wire_tx[s].sop) begin
            if (frame[s].data_slot_index[2:0] != 3'(cfg[s].link_id) || !frame[s].data_slot) begin
              fail($sformatf("side %0d: cell started outside its phase", s));
            end
            if (state_up_age < 1) fail($sformatf("side %0d: cell started while not UP", s));
            if (!model_check) begin
              // Beats on their way when the link left UP, or a broken producer
            end else if (wire_due[s].size() == 0) begin
              fail($sformatf("side %0d: cell on the wire that was never given", s));
            end else begin
              int due;
              due = wire_due[s].pop_front();
              void'(wire_given[s].pop_front());
              if (due != cycle) begin
                fail($sformatf("side %0d: cell started in cycle %0d, due in %0d", s, cycle, due));
              end
            end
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
          if (!model_check) begin
            // As above
          end else if (wire_expect[s].size() == 0) begin
            fail($sformatf("side %0d: cell beat on the wire that was never given", s));
          end else if (wire_expect[s].pop_front() !== wire_tx[s].data) begin
            fail($sformatf("side %0d: cell beat changed on its way to the wire", s));
          end
        end else if (wire_tx[s].valid && wire_in_cell) begin
          wire_seen_control = 1'b1;
          if (!frame[s].control_slot)
            fail($sformatf("side %0d: extra control beat inside a cell", s));
        end else if (wire_in_cell && state_up_age > 0 && lock_age > 4 && model_check) begin
          fail($sformatf("side %0d: idle cycle inside a cell", s));
          wire_in_cell = 1'b0;
        end else begin
          wire_in_cell = 1'b0;
        end
        if (wire_tx[s].valid && wire_tx[s].control && !frame[s].control_slot &&
            wire_given[s].size() != 0 && wire_given[s][0] + READY_LEAD <= cycle) begin
          fail($sformatf("side %0d: extra control beat while a cell beat waits", s));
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
    c.link_id = LINK_ID_WIDTH'((side == SIDE_PE) ? pe_link : fi_phase);
    c.check_peer = 1'b0;
    c.expect_node_id = FI_ID_WIDTH'(NODE);
    c.expect_plane_id = PLANE_ID_WIDTH'(PLANE);
    c.crc_error_limit = 8'd4;
    c.crc_error_window = 16'd2000;
    c.refresh_interval = 16'd256;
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
    // Let the cells being given finish before the producers stop
    producer_gap[0] = 100;
    producer_gap[1] = 100;
    wait_cycles(12);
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

  task automatic snapshot_counts(output int snap[SIDES][5]);
    for (int s = 0; s < SIDES; s++) begin
      snap[s][0] = count_crc_error[s];
      snap[s][1] = cells_checked[s];
      snap[s][2] = cells_lost[s];
      snap[s][3] = count_went_down[s];
      snap[s][4] = cells_bad[s];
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
          peer[0].link_id == pe_link)) begin
      fail($sformatf("FI side peer identity wrong: %p", peer[0]));
    end
    if (!(peer[1].valid && !peer[1].is_pe && peer[1].node_id == NODE &&
          peer[1].plane_id == PLANE && peer[1].link_id == fi_phase)) begin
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
    entry_rate[0] = 20;
    entry_rate[1] = 20;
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
    for (int s = 0; s < SIDES; s++) begin
      $display("[%0d] side %0d: %0d extra control beats", cycle, s,
               control_beats_seen[s] - control_slot_beats[s]);
      if (gap > 0 && control_beats_seen[s] == control_slot_beats[s]) begin
        fail($sformatf("side %0d: no extra control beat", s));
      end
    end
    if (straddles[0] == 0 || straddles[1] == 0) fail("no cell straddled the control slot");
    else $display("[%0d] straddling cells: %0d and %0d", cycle, straddles[0], straddles[1]);
  endtask

  task automatic test_crc();
    int snap[SIDES][5];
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
    expect_equal("PE cells delivered with rx_cell_good low", cells_bad[1] - snap[1][4], 1);

    // A header beat corrupted toward the FI
    snapshot_counts(snap);
    corrupt_cell_beat[0] = 3'd0;
    corrupt_cell_arm[0]  = 1'b1;
    wait_cycles(1);
    corrupt_cell_arm[0] = 1'b0;
    wait_cycles(10 * FRAME_CYCLES);
    expect_equal("FI CRC errors after a bad header", count_crc_error[0] - snap[0][0], 1);
    expect_equal("FI cells lost after a bad header", cells_lost[0] - snap[0][2], 1);
    expect_equal("FI cells delivered with rx_cell_good low", cells_bad[0] - snap[0][4], 1);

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
      limit_fi = change_bound(SIDE_FI, cfg[SIDE_FI].refresh_interval) + latency + 10;
      limit_pe = change_bound(SIDE_PE, cfg[SIDE_PE].refresh_interval) + latency + 10;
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

  function automatic void expect_beat(int s, int at, logic [BEAT_WIDTH-1:0] data, bit known,
                                      bit sop, bit eop, bit good);
    rx_expect_t e;
    e.at = at;
    e.data = data;
    e.known = known;
    e.sop = sop;
    e.eop = eop;
    e.good = good;
    exp_rx[s].push_back(e);
  endfunction

  // Filler beats of a cut cell from beat first on, starting three cycles
  // after the cause arrives
  function automatic void expect_fill(int s, int first, int cause_at);
    for (int k = first; k < BEATS_PER_CELL; k++) begin
      expect_beat(s, cause_at + 3 + k - first, '0, 1'b0, 1'b0, k == BEATS_PER_CELL - 1, 1'b0);
    end
    exp_bad[s]++;
  endfunction

  // Inject one cell toward side s and record what the model expects. A cut
  // comes before beat cut_after: 0 an idle cycle, 1 two control beats, 2 the
  // next injected cell's sop (that cell is then lost), 3 loss of lock.
  task automatic inject_cell(int s, cell_bits_t cell_value, int control_after, int cut_after,
                             int cut_kind, int corrupt_beat = -1);
    bit lost;
    bit bad;
    bit cut_done;
    cut_done = 1'b0;
    lost = (fill_pending[s] >= 0);
    bad  = (corrupt_beat >= 0);
    cell_value[HEADER_CRC_LSB+:32] = cell_crc(cell_value);
    if (!lost && !bad && cut_after < 0) begin
      sent_cells[1-s].push_back(cell_value);
      exp_good[s]++;
    end else if (!lost && cut_after < 0) begin
      exp_bad[s]++;
    end
    for (int b = 0; b < BEATS_PER_CELL; b++) begin
      pcs_beat_t beat;
      beat = '0;
      beat.valid = 1'b1;
      beat.sop = (b == 0);
      beat.data = cell_value[BEAT_WIDTH*b+:BEAT_WIDTH];
      if (b == corrupt_beat) beat.data[200] = !beat.data[200];
      if (b == cut_after) begin
        exp_errors[s]++;
        unique case (cut_kind)
          0: begin
            expect_fill(s, b, cycle);
            inject(s, '0);
            cut_done = 1'b1;
          end
          1: begin
            inject(s, make_control('0, '0, '0, '0));
            expect_fill(s, b, cycle);
            inject(s, make_control('0, '0, '0, '0));
            cut_done = 1'b1;
          end
          2: begin
            fill_pending[s] = b;
            return;
          end
          default: begin
            expect_fill(s, b, cycle);
            force_unlock[s] = 1'b1;
            inject(s, beat);
            force_unlock[s] = 1'b0;
            inject_idle(s, 1);
            return;
          end
        endcase
      end
      if (lost && b == 0) begin
        expect_fill(s, fill_pending[s], cycle);
        fill_pending[s] = -1;
      end
      if (!lost && !cut_done) expect_beat(s, cycle + 3, beat.data, 1'b1, b == 0, b == 7, !bad);
      inject(s, beat);
      if (b == control_after) inject(s, make_control('0, '0, '0, '0));
    end
    if (lost || bad) exp_errors[s]++;
  endtask

  // Compare the receive model with what was seen since the last snapshot
  task automatic check_rx_model(string what, int s, int snap[SIDES][5], int good_before,
                                int bad_before, int errors_before);
    wait_cycles(12);
    if (exp_rx[s].size() != 0) begin
      fail($sformatf("%s: %0d expected beats never delivered", what, exp_rx[s].size()));
      exp_rx[s].delete();
    end
    expect_equal({what, ": good cells"}, cells_checked[s] - snap[s][1], exp_good[s] - good_before);
    expect_equal({what, ": cells with rx_cell_good low"}, cells_bad[s] - snap[s][4],
                 exp_bad[s] - bad_before);
    expect_equal({what, ": errors counted"}, count_crc_error[s] - snap[s][0],
                 exp_errors[s] - errors_before);
  endtask

  // Start an injected stream toward side s and take a snapshot for the model
  task automatic model_mark(int s, output int snap[SIDES][5], output int marks[3]);
    snapshot_counts(snap);
    marks[0] = exp_good[s];
    marks[1] = exp_bad[s];
    marks[2] = exp_errors[s];
  endtask

  task automatic test_framing();
    int snap[SIDES][5];
    int marks[3];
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
    exp_rx_on[s] = 1'b1;
    inject_idle(s, 4);

    model_mark(s, snap, marks);
    inject_cell(s, make_cell(0, 1000), -1, -1, 0);
    inject_cell(s, make_cell(0, 1001), 3, -1, 0);
    inject_idle(s, 4);
    check_rx_model("good cells, one around a control beat", s, snap, marks[0], marks[1], marks[2]);

    model_mark(s, snap, marks);
    inject_cell(s, make_cell(0, 1002), -1, 4, 1);
    inject_idle(s, 4);
    check_rx_model("cell cut by a second control beat", s, snap, marks[0], marks[1], marks[2]);

    // The sop of 1004 cuts 1003, and 1004 is lost because the fill of 1003
    // holds the output
    model_mark(s, snap, marks);
    inject_cell(s, make_cell(0, 1003), -1, 5, 2);
    inject_cell(s, make_cell(0, 1004), -1, -1, 0);
    inject_cell(s, make_cell(0, 1005), -1, -1, 0);
    inject_idle(s, 4);
    check_rx_model("cell cut by a sop", s, snap, marks[0], marks[1], marks[2]);

    model_mark(s, snap, marks);
    inject_cell(s, make_cell(0, 1006), -1, 2, 0);
    inject_idle(s, 4);
    check_rx_model("cell cut by an idle cycle", s, snap, marks[0], marks[1], marks[2]);

    model_mark(s, snap, marks);
    orphan = '0;
    orphan.valid = 1'b1;
    repeat (3) inject(s, orphan);
    exp_errors[s]++;
    inject_idle(s, 2);
    inject_cell(s, make_cell(0, 1007), -1, -1, 0);
    inject_idle(s, 4);
    check_rx_model("run of orphan beats", s, snap, marks[0], marks[1], marks[2]);
    if (state[s] != LINK_UP) fail("framing faults took the link down with the limit off");

    // The link stops accepting in mid-cell: the cell ends with its own
    // beats and rx_cell_good low, and no error is counted
    model_mark(s, snap, marks);
    fork
      inject_cell(s, make_cell(0, 1008), -1, -1, 0);
      begin
        wait_cycles(4);
        cfg[s].enable = 1'b0;
      end
    join
    exp_rx[s][exp_rx[s].size()-1].good = 1'b0;
    void'(sent_cells[1-s].pop_back());
    exp_good[s]--;
    exp_bad[s]++;
    inject_idle(s, 4);
    check_rx_model("link disabled in mid-cell", s, snap, marks[0], marks[1], marks[2]);
    inject_on[s] = 1'b0;
    exp_rx_on[s] = 1'b0;
    wait_cycles(2 * FRAME_CYCLES);
    cfg[s].enable = 1'b1;
    wait_up(30 * FRAME_CYCLES, "after the disable");
    wait_cycles(3);

    // Loss of lock in mid-cell
    inject_on[s] = 1'b1;
    exp_rx_on[s] = 1'b1;
    inject_idle(s, 4);
    model_mark(s, snap, marks);
    inject_cell(s, make_cell(0, 1009), -1, 4, 3);
    inject_idle(s, 4);
    check_rx_model("loss of lock in mid-cell", s, snap, marks[0], marks[1], marks[2]);
    inject_on[s] = 1'b0;
    exp_rx_on[s] = 1'b0;
    expect_equal("cells lost", cells_lost[s], 0);
  endtask

  // Streaming receive: a bad beat in every position, cells back to back and
  // around a control beat
  task automatic test_stream();
    int snap[SIDES][5];
    int marks[3];
    int s;
    s = SIDE_PE;
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    cfg[1].crc_error_limit = 8'd0;
    reset_all(5);
    wait_up(20 * FRAME_CYCLES, "stream");
    wait_cycles(3);
    inject_on[s] = 1'b1;
    exp_rx_on[s] = 1'b1;
    inject_idle(s, 2);
    model_mark(s, snap, marks);
    for (int k = 0; k < BEATS_PER_CELL; k++) begin
      inject_cell(s, make_cell(0, 2000 + 4 * k), -1, -1, 0);
      inject_cell(s, make_cell(0, 2001 + 4 * k), -1, -1, 0, k);
      inject_cell(s, make_cell(0, 2002 + 4 * k), k, -1, 0, (k + 3) % BEATS_PER_CELL);
      inject_cell(s, make_cell(0, 2003 + 4 * k), (k + 5) % 7, -1, 0);
      if (k % 3 == 2) inject(s, make_control('0, '0, '0, '0));
    end
    inject_idle(s, 4);
    check_rx_model("streamed cells", s, snap, marks[0], marks[1], marks[2]);
    if (cells_checked[s] - snap[s][1] != 16 || cells_bad[s] - snap[s][4] != 16) begin
      fail("stream: expected 16 good and 16 bad cells");
    end
    expect_equal("cell_received events", count_cell_received[s], cells_checked[s]);
    inject_on[s] = 1'b0;
    exp_rx_on[s] = 1'b0;
  endtask

  // Idle with a keepalive control beat every 30 cycles
  task automatic inject_keepalive(int s, int n);
    for (int i = 0; i < n; i++) inject(s, (i % 30 == 29) ? make_control('0, '0, '0, '0) : '0);
  endtask

  task automatic inject_hello(int s, link_state_e hello_state, int node);
    inject(s, make_control('0, make_hello(hello_state, 1'b0, node, PLANE, fi_phase), '0, '0));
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
    expect_equal("PE went down on the CRC limit", count_crc_limit[SIDE_PE],
                 (cause == "crc" || cause == "cut") ? 1 : 0);
    expect_equal("FI went down on the CRC limit", count_crc_limit[SIDE_FI], 0);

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

  // Longest time from a change of tx_local to its send, by the specification:
  // 33 * (3n - 1) cycles, or the resend bound when that is shorter
  function automatic int change_bound(int s, int interval);
    int n;
    int resend;
    n = (s == SIDE_PE) ? 4 : 2;
    if (interval == 0) interval = 65536;
    resend = (interval > FRAME_CYCLES * n) ? interval : FRAME_CYCLES * n;
    return (resend < FRAME_CYCLES * (3 * n - 1)) ? resend : FRAME_CYCLES * (3 * n - 1);
  endfunction

  // Drive one beat of a hand-made producer sequence
  task automatic manual_drive(int s, bit valid, bit sop, bit eop, logic [BEAT_WIDTH-1:0] data);
    manual_valid[s] = valid;
    manual_beat[s] = '{sop: sop, eop: eop, data: data};
    wait_cycles(1);
    manual_valid[s] = 1'b0;
    manual_beat[s] = '0;
  endtask

  task automatic wait_ready(int s);
    while (!tx_cell_ready[s]) wait_cycles(1);
  endtask

  // Producer rule broken on purpose. The checker counts each broken cycle
  // instead of failing, and the link must recover for the next good cell.
  task automatic test_producer();
    int faults_expected;
    int bad_before;
    cell_bits_t cell_value;
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    reset_all(6);
    wait_up(20 * FRAME_CYCLES, "producer");
    producer_mode[SIDE_FI] = PRODUCER_MANUAL;
    manual_valid[SIDE_FI] = 1'b0;
    manual_beat[SIDE_FI] = '0;
    wait_cycles(2);
    faults_expected = 0;
    bad_before = cells_bad[SIDE_PE];

    // A whole cell started while tx_cell_ready is low: never sent
    while (tx_cell_ready[SIDE_FI] || frame[SIDE_FI].control_slot) wait_cycles(1);
    cell_value = make_cell(SIDE_FI, 9000);
    for (int b = 0; b < BEATS_PER_CELL; b++) begin
      while (b > 0 && frame[SIDE_FI].control_slot) wait_cycles(1);
      manual_drive(SIDE_FI, 1'b1, b == 0, b == 7, cell_value[BEAT_WIDTH*b+:BEAT_WIDTH]);
    end
    faults_expected++;
    $display("[%0d] producer: cell started while not ready", cycle);
    wait_cycles(2 * FRAME_CYCLES);

    // A cell that stops after four beats: sent cut, so the far side fills it
    wait_ready(SIDE_FI);
    cell_value = make_cell(SIDE_FI, 9001);
    for (int b = 0; b < 4; b++) begin
      while (b > 0 && frame[SIDE_FI].control_slot) wait_cycles(1);
      manual_drive(SIDE_FI, 1'b1, b == 0, 1'b0, cell_value[BEAT_WIDTH*b+:BEAT_WIDTH]);
    end
    while (frame[SIDE_FI].control_slot) wait_cycles(1);
    manual_drive(SIDE_FI, 1'b0, 1'b0, 1'b0, '0);
    faults_expected++;
    $display("[%0d] producer: cell stopped after four beats", cycle);
    wait_cycles(2 * FRAME_CYCLES);

    // A cell with eop on its seventh beat: seven beats are sent
    wait_ready(SIDE_FI);
    cell_value = make_cell(SIDE_FI, 9002);
    for (int b = 0; b < 7; b++) begin
      while (b > 0 && frame[SIDE_FI].control_slot) wait_cycles(1);
      manual_drive(SIDE_FI, 1'b1, b == 0, b == 6, cell_value[BEAT_WIDTH*b+:BEAT_WIDTH]);
    end
    faults_expected++;
    $display("[%0d] producer: eop on the seventh beat", cycle);
    wait_cycles(2 * FRAME_CYCLES);

    expect_equal("producer rule breaks found by the checker",
                 int'(g_chip[SIDE_FI].u_link.u_link_chk.producer_faults), faults_expected);
    expect_equal("producer rule breaks on the PE side",
                 int'(g_chip[SIDE_PE].u_link.u_link_chk.producer_faults), 0);
    expect_equal("cut cells the PE side received", cells_bad[SIDE_PE] - bad_before, 2);
    expect_equal("cells the PE side received whole", cells_checked[SIDE_PE], 0);
    if (state[SIDE_FI] != LINK_UP || state[SIDE_PE] != LINK_UP) fail("the link left UP");

    // Good traffic afterwards
    producer_mode[SIDE_FI] = PRODUCER_FI;
    producer_mode[SIDE_PE] = PRODUCER_PE;
    wait_cycles(40 * FRAME_CYCLES);
    drain(300);
    expect_equal("cells lost after the broken cells", cells_lost[0] + cells_lost[1], 0);
    if (cells_checked[SIDE_PE] < 100) fail("too few cells after the broken cells");
  endtask

  // Bring both links UP with one refresh interval
  task automatic start_refresh(int interval, string what);
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    cfg[0].refresh_interval = 16'(interval);
    cfg[1].refresh_interval = 16'(interval);
    reset_all(9);
    wait_up(20 * FRAME_CYCLES, what);
  endtask

  // Link-local refresh: the longest gap between two sends of one entry, and
  // the time a change takes, under full cell and entry load
  task automatic test_refresh(int interval, bit loaded);
    int bound[SIDES];
    int change_limit;
    start_refresh(interval, "refresh");
    if (loaded) begin
      start_traffic(0);
      entry_rate[0] = 90;
      entry_rate[1] = 90;
    end
    for (int s = 0; s < SIDES; s++) begin
      for (int k = 0; k < 4; k++) local_gap_max[s][k] = 0;
    end
    bound[SIDE_FI] = (interval > 2 * FRAME_CYCLES) ? interval : 2 * FRAME_CYCLES;
    bound[SIDE_PE] = (interval > 4 * FRAME_CYCLES) ? interval : 4 * FRAME_CYCLES;
    change_limit = change_bound(SIDE_PE, interval) + latency + 10;

    // Change the offered state now and then, and time its arrival
    for (int round = 0; round < 8; round++) begin
      link_local_t fi_local;
      link_local_t pe_local;
      int start;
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
      seen_fi = -1;
      seen_pe = -1;
      while (cycle - start <= change_limit) begin
        if (seen_fi < 0 && rx_local[SIDE_PE].paused == fi_local.paused) seen_fi = cycle - start;
        if (seen_pe < 0 && rx_local[SIDE_FI].reachable == pe_local.reachable &&
            rx_local[SIDE_FI].allow_total == pe_local.allow_total) begin
          seen_pe = cycle - start;
        end
        wait_cycles(1);
      end
      if (seen_fi < 0 || seen_fi > change_bound(SIDE_FI, interval) + latency + 10) begin
        fail($sformatf("PAUSE change took %0d cycles", seen_fi));
      end
      if (seen_pe < 0 || seen_pe > change_bound(SIDE_PE, interval) + latency + 10) begin
        fail($sformatf("REACH and ALLOW change took %0d cycles", seen_pe));
      end
      $display("[%0d] change %0d: PAUSE after %0d, REACH and ALLOW after %0d cycles", cycle, round,
               seen_fi, seen_pe);
      wait_cycles(rng.range(0, interval));
    end
    wait_cycles(4 * interval);
    for (int s = 0; s < SIDES; s++) begin
      int kinds;
      kinds = (s == SIDE_PE) ? 4 : 2;
      for (int k = 0; k < kinds; k++) begin
        if (local_gap_max[s][k] == 0) fail($sformatf("side %0d: entry %0d never resent", s, k));
        if (local_gap_max[s][k] > bound[s]) begin
          fail($sformatf("side %0d: entry %0d resent after %0d cycles, bound %0d", s, k,
                         local_gap_max[s][k], bound[s]));
        end
        $display("[%0d] side %0d: longest gap between sends of link-local entry %0d: %0d cycles (bound %0d)",
                 cycle, s, k, local_gap_max[s][k], bound[s]);
      end
    end
    if (loaded) begin
      drain(400);
      expect_equal("cells lost", cells_lost[0] + cells_lost[1], 0);
    end
  endtask

  // Link-local sends between refreshes while extra control beats fill idle
  // data slots: with tx_local held, an entry goes out again only once it is
  // urgent, apart from a repeat in the beat right after
  task automatic test_local_count(int interval);
    localparam int INTERVALS = 20;
    start_refresh(interval, "local count");
    start_traffic(50);
    entry_rate[0] = 30;
    entry_rate[1] = 30;
    wait_cycles(2 * interval);

    // Count over whole intervals
    for (int s = 0; s < SIDES; s++) begin
      for (int k = 0; k < 4; k++) begin
        local_seen_at[s][k] = -1;
        local_sends[s][k] = 0;
        local_repeats[s][k] = 0;
        local_extra[s][k] = 0;
        local_gap_min[s][k] = interval * INTERVALS;
      end
    end
    local_count_on = 1'b1;
    wait_cycles(interval * INTERVALS);
    local_count_on = 1'b0;

    // Check each entry against its urgency age
    for (int s = 0; s < SIDES; s++) begin
      int kinds;
      int urgent_age;
      int extra_total;
      kinds = (s == SIDE_PE) ? 4 : 2;
      urgent_age = interval - FRAME_CYCLES * kinds;
      extra_total = 0;
      for (int k = 0; k < kinds; k++) begin
        $display("[%0d] side %0d: link-local entry %0d sent %0d times in %0d intervals, %0d repeats, %0d in extra beats, shortest gap %0d (urgent after %0d)",
                 cycle, s, k, local_sends[s][k], INTERVALS, local_repeats[s][k], local_extra[s][k],
                 local_gap_min[s][k], urgent_age);
        if (local_gap_min[s][k] < urgent_age) begin
          fail($sformatf("side %0d: link-local entry %0d sent again %0d cycles after its last send, before it was urgent",
                         s, k, local_gap_min[s][k]));
        end
        if (local_sends[s][k] < INTERVALS - 1 || local_sends[s][k] > interval * INTERVALS / urgent_age + 1) begin
          fail($sformatf("side %0d: link-local entry %0d sent %0d times in %0d intervals", s, k,
                         local_sends[s][k], INTERVALS));
        end
        extra_total += local_extra[s][k];
      end
      if (extra_total == 0) fail($sformatf("side %0d: no link-local entry went in an extra control beat", s));
    end
    drain(400);
    expect_equal("cells lost", cells_lost[0] + cells_lost[1], 0);
  endtask

  // A pause change reaches the PE within one frame of the first control beat
  // that could carry it, with that beat lost, because the FI sends PAUSE in
  // every control beat while a class is paused and in three after a change.
  // The multicast counts on the same entry are forgotten while the link is
  // DOWN, and the peer's state follows its HELLO.
  task automatic test_pause_beat();
    localparam int PAUSE_BOUND = 2 * FRAME_CYCLES;
    int longest;
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    cfg[0].refresh_interval = 16'd4096;
    cfg[1].refresh_interval = 16'd4096;
    // The lost beats are CRC errors, which must not take the link down here
    cfg[0].crc_error_limit = 8'd0;
    cfg[1].crc_error_limit = 8'd0;
    reset_all(5);
    wait_up(20 * FRAME_CYCLES, "pause");
    start_traffic(0);
    longest = 0;
    for (int round = 0; round < 12; round++) begin
      link_local_t fi_local;
      int start;
      int arrived;
      int slots;
      int carried;
      // Let the PAUSE entry fall out of the beats, then change it in the
      // cycle after a control slot of the FI and lose the next control beat
      tx_local[SIDE_FI].paused = '0;
      wait_cycles(8 * FRAME_CYCLES);
      while (!frame[SIDE_FI].control_slot) wait_cycles(1);
      wait_cycles(1);
      fi_local = tx_local[SIDE_FI];
      fi_local.paused = NUM_CLASSES'(rng.range(1, 255));
      corrupt_control_arm[SIDE_PE] = 1'b1;
      tx_local[SIDE_FI] = fi_local;
      start = cycle;
      wait_cycles(1);
      corrupt_control_arm[SIDE_PE] = 1'b0;
      arrived = -1;
      while (cycle - start <= 4 * FRAME_CYCLES + latency) begin
        if (arrived < 0 && rx_local[SIDE_PE].paused == fi_local.paused) arrived = cycle - start;
        wait_cycles(1);
      end
      // Counted from the lost beat's slot, one frame plus the link's delays
      if (arrived < 0 || arrived > PAUSE_BOUND + latency + 12) begin
        fail($sformatf("pause with a lost beat arrived after %0d cycles, bound %0d", arrived,
                       PAUSE_BOUND + latency + 12));
      end
      if (arrived > longest) longest = arrived;

      // While paused, every control-slot beat of the FI carries PAUSE
      slots = 0;
      carried = 0;
      repeat (8 * FRAME_CYCLES) begin
        if (wire_tx[SIDE_FI].valid && wire_tx[SIDE_FI].control && frame[SIDE_FI].control_slot) begin
          slots++;
          for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
            ctrl_entry_t e;
            e = wire_tx[SIDE_FI].data[j*ENTRY_WIDTH+:ENTRY_WIDTH];
            if (e.entry_type == ENTRY_PAUSE) begin
              carried++;
              break;
            end
          end
        end
        wait_cycles(1);
      end
      if (slots < 7 || carried != slots) begin
        fail($sformatf("PAUSE in %0d of %0d control beats while paused", carried, slots));
      end
    end
    $display("[%0d] pause: longest arrival with one beat lost %0d cycles (bound %0d)", cycle,
             longest, PAUSE_BOUND + latency + 12);

    // Multicast counts arrive with PAUSE, and go to zero while DOWN
    begin
      link_local_t fi_local;
      int start;
      fi_local = tx_local[SIDE_FI];
      fi_local.mcast_wanted = CREDIT_COUNT_WIDTH'(rng.next());
      fi_local.mcast_sent = CREDIT_COUNT_WIDTH'(rng.next());
      tx_local[SIDE_FI] = fi_local;
      start = cycle;
      while (cycle - start < 8 * FRAME_CYCLES &&
             !(rx_local[SIDE_PE].mcast_wanted == fi_local.mcast_wanted &&
               rx_local[SIDE_PE].mcast_sent == fi_local.mcast_sent)) begin
        wait_cycles(1);
      end
      if (rx_local[SIDE_PE].mcast_wanted != fi_local.mcast_wanted ||
          rx_local[SIDE_PE].mcast_sent != fi_local.mcast_sent) begin
        fail("multicast counts never reached the PE");
      end
      if (!rx_local[SIDE_PE].peer_up || !rx_local[SIDE_FI].peer_up)
        fail("peer not UP while both links are UP");
      // Cells on the way are lost with the PE link
      allow_loss[SIDE_FI] = 1'b1;
      allow_loss[SIDE_PE] = 1'b1;
      force_unlock[SIDE_PE] = 1'b1;
      wait_cycles(6);
      if (state[SIDE_PE] != LINK_DOWN) fail("PE link not DOWN after loss of lock");
      if (rx_local[SIDE_PE].mcast_wanted != '0 || rx_local[SIDE_PE].mcast_sent != '0)
        fail("multicast counts kept while the link is DOWN");
      force_unlock[SIDE_PE] = 1'b0;
      start = cycle;
      while (cycle - start < 8 * FRAME_CYCLES && rx_local[SIDE_FI].peer_up) wait_cycles(1);
      if (rx_local[SIDE_FI].peer_up) fail("FI still sees its peer UP after the PE link went DOWN");
      wait_up(40 * FRAME_CYCLES, "pause, after the PE link came back");
      wait_cycles(4 * FRAME_CYCLES);
      if (rx_local[SIDE_PE].mcast_wanted != fi_local.mcast_wanted)
        fail("multicast counts not sent again after the link came back");
    end
    drain(400);
  endtask

  int last_error_at;

  // Bad control beats toward the PE side at chosen times, with keepalives
  task automatic inject_errors_at(int s, int offsets[$]);
    int start;
    int next;
    start = cycle;
    next  = 0;
    while (next < offsets.size()) begin
      pcs_beat_t beat;
      if (cycle - start == offsets[next]) begin
        beat = make_control('0, '0, '0, '0);
        beat.data[3] = !beat.data[3];
        inject(s, beat);
        last_error_at = cycle - 1;
        next++;
      end else begin
        inject(s, ((cycle - start) % 30 == 29) ? make_control('0, '0, '0, '0) : '0);
      end
      if (state[s] != LINK_UP && next < offsets.size()) begin
        fail($sformatf("window: link went DOWN after %0d of %0d errors", next, offsets.size()));
        return;
      end
    end
  endtask

  task automatic window_case(string what, int limit, int window, int offsets[$], bit expect_down);
    int s;
    int down_at;
    s = SIDE_PE;
    wait_cycles(500);
    cfg[s].crc_error_limit = 8'(limit);
    cfg[s].crc_error_window = 16'(window);
    wait_cycles(2);
    inject_on[s] = 1'b1;
    inject_errors_at(s, offsets);
    down_at = -1;
    for (int i = 0; i < 10; i++) begin
      if (down_at < 0 && state[s] != LINK_UP) down_at = cycle;
      inject(s, (i == 5) ? make_control('0, '0, '0, '0) : '0);
    end
    if (expect_down) begin
      if (down_at < 0) fail($sformatf("%s: link stayed UP", what));
      else expect_equal({what, ": cycles from the last error to DOWN"}, down_at - last_error_at, REACT_CRC);
    end else begin
      if (down_at >= 0) fail($sformatf("%s: link went DOWN", what));
      else $display("[%0d] %s: link stayed UP as expected", cycle, what);
    end
    inject_on[s] = 1'b0;
    if (state[s] != LINK_UP) recover(what, down_at);
    wait_cycles(2 * FRAME_CYCLES);
  endtask

  // Sliding CRC error window
  task automatic test_window();
    cfg[0] = default_cfg(0);
    cfg[1] = default_cfg(1);
    reset_all(4);
    wait_up(20 * FRAME_CYCLES, "window");
    wait_cycles(3);
    // Three errors in 151 cycles, after a fourth 350 cycles before them: a
    // window opened by the first error would miss it
    window_case("three errors in 151 cycles", 3, 400, '{0, 350, 450, 500}, 1'b1);
    // Two errors 399 cycles apart lie in one window of 400 cycles
    window_case("two errors 399 cycles apart", 2, 400, '{0, 399}, 1'b1);
    // Errors 451 cycles apart are more than nine buckets of 50 apart
    window_case("errors 451 cycles apart", 2, 400, '{0, 451, 902, 1353, 1804}, 1'b0);
    // Window of 8 cycles, bucket length 1
    window_case("two errors 8 cycles apart, window 8", 2, 8, '{0, 7}, 1'b1);
    window_case("errors 10 cycles apart, window 8", 2, 8, '{0, 10, 20, 30}, 1'b0);
    // Limit 0 turns the check off
    window_case("limit 0", 0, 400, '{0, 3, 6, 9, 12}, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int gap;
    int refresh;
    seed = ats_common_tb_pkg::plusarg_seed(1);
    rng  = new(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "train";
    if (!$value$plusargs("latency=%d", latency)) latency = 16;
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    if (!$value$plusargs("refresh=%d", refresh)) refresh = 300;
    if (!$value$plusargs("fi_phase=%d", fi_phase)) fi_phase = 3;
    if (!$value$plusargs("pe_link=%d", pe_link)) pe_link = 13;
    local_count_on = 1'b0;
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
      count_crc_limit[s] = 0;
      count_cell_sent[s] = 0;
      count_cell_received[s] = 0;
      count_control_sent[s] = 0;
      count_control_received[s] = 0;
      control_slot_beats[s] = 0;
      control_beats_seen[s] = 0;
      cells_bad[s] = 0;
      exp_rx_on[s] = 1'b0;
      exp_errors[s] = 0;
      exp_good[s] = 0;
      exp_bad[s] = 0;
      fill_pending[s] = -1;
      manual_valid[s] = 1'b0;
      manual_beat[s] = '0;
      for (int k = 0; k < 4; k++) local_gap_max[s][k] = 0;
      last_beat_at_port[s] = 0;
    end
    $display("ats_link_tb: test %s, seed %0d, latency %0d, FI phase %0d, PE link %0d", test_name,
             seed, latency, fi_phase, pe_link);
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
      "stream": test_stream();
      "producer": test_producer();
      "refresh": test_refresh(refresh, 1'b1);
      "refresh_idle": test_refresh(refresh, 1'b0);
      "local_count": test_local_count(refresh);
      "window": test_window();
      "pause_beat": test_pause_beat();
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
