// Plane link transmitter

module ats_link_tx
  import ats_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // Only the frame cycle and some configuration fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t      frame,
    input  link_cfg_t   cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  link_state_e state,
    input  logic        rx_lock_r1,
    output pcs_beat_t   link_pcs_tx,
    output logic        tx_cell_ready,
    input  logic        tx_beat_valid,
    // Beats are counted, and sop and eop are checked by assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  cell_beat_t  tx_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        tx_entry_valid,
    input  ctrl_entry_t tx_entry,
    output logic        tx_entry_ready,
    input  link_local_t tx_local,
    output logic        cell_sent,
    output logic        control_sent
);

  import ats_crc32_pkg::crc32_update256;

  localparam int unsigned SLOTS = 2;
  localparam int unsigned QUEUE_DEPTH = ENTRIES_PER_BEAT;
  localparam int unsigned QUEUE_COUNT_WIDTH = 3;
  localparam int unsigned SLOT_ENTRY_LIMIT = ENTRIES_PER_BEAT - 1;
  localparam logic [5:0] PLAN_CONTROL_CYCLE = 6'(CONTROL_SLOT_CYCLE - 2);
  localparam logic [BEAT_INDEX_WIDTH-1:0] LAST_BEAT = BEAT_INDEX_WIDTH'(BEATS_PER_CELL - 1);
  localparam int unsigned QUEUE_INDEX_WIDTH = $clog2(QUEUE_DEPTH);

  typedef enum logic [1:0] {
    PLAN_IDLE    = 2'd0,
    PLAN_CELL    = 2'd1,
    PLAN_CONTROL = 2'd2
  } plan_kind_e;

  // Link status
  logic up;
  logic transmit_on;

  assign up = (state == LINK_UP);
  assign transmit_on = cfg.enable && rx_lock_r1;

  // ---------------------------------------------------------------------------
  // Cell intake
  // ---------------------------------------------------------------------------
  logic [BEAT_INDEX_WIDTH-1:0] fill_beat_q;
  logic fill_slot_q;
  logic fill_drop_q;
  logic fill_last;
  logic fill_keep;
  logic [SLOTS-1:0] full_q;
  logic filling;

  logic in_valid_i1;
  logic [BEAT_WIDTH-1:0] in_data_i1;
  logic in_slot_i1;
  logic [BEAT_INDEX_WIDTH-1:0] in_beat_i1;

  logic [BEAT_WIDTH-1:0] cell_mem_q[SLOTS][BEATS_PER_CELL];
  logic [31:0] cell_crc_q[SLOTS];
  logic [31:0] run_crc_q;
  logic [31:0] run_crc_next;
  logic [BEAT_WIDTH-1:0] in_data_masked;

  logic send_active_q;
  logic send_slot_q;
  logic [BEAT_INDEX_WIDTH-1:0] send_beat_q;
  logic send_start;

  // Producer side: the beat counter runs at the port, the data lands a cycle later
  assign filling   = (fill_beat_q != '0);
  assign fill_last = tx_beat_valid && (fill_beat_q == LAST_BEAT);
  assign fill_keep = fill_last && up && !fill_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_beat_q <= '0;
      fill_slot_q <= 1'b0;
      fill_drop_q <= 1'b0;
    end else begin
      if (tx_beat_valid) fill_beat_q <= fill_beat_q + 1'b1;
      if (fill_keep) fill_slot_q <= !fill_slot_q;
      if (fill_last) begin
        fill_drop_q <= 1'b0;
      end else if (!up && (filling || tx_beat_valid)) begin
        fill_drop_q <= 1'b1;
      end
    end
  end

  // Ready for one more whole cell: at most one slot full or filling. A new cell
  // may go into the slot being sent, because its full flag clears when the
  // send is planned and each beat lands a cycle after the port, so every write
  // trails the read of the same beat.
  assign tx_cell_ready = up && !((full_q[0] && full_q[1]) || (filling && (full_q[0] || full_q[1])));

  // Capture the beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_i1 <= 1'b0;
      in_slot_i1  <= 1'b0;
      in_beat_i1  <= '0;
    end else begin
      in_valid_i1 <= tx_beat_valid;
      if (tx_beat_valid) begin
        in_slot_i1 <= fill_slot_q;
        in_beat_i1 <= fill_beat_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tx_beat_valid) in_data_i1 <= tx_beat.data;
  end

  // Clear the header CRC field
  always_comb begin
    in_data_masked = in_data_i1;
    if (in_beat_i1 == '0) in_data_masked[HEADER_CRC_LSB+:32] = '0;
  end

  // Running CRC, one beat per cycle
  assign run_crc_next = crc32_update256((in_beat_i1 == '0) ? 32'h0 : run_crc_q, in_data_masked);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_crc_q <= '0;
    end else begin
      if (in_valid_i1) run_crc_q <= run_crc_next;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_i1) cell_mem_q[in_slot_i1][in_beat_i1] <= in_data_masked;
    if (in_valid_i1 && in_beat_i1 == LAST_BEAT) cell_crc_q[in_slot_i1] <= run_crc_next;
  end

  // Slot flags: set when the last beat arrives at the port, cleared when the
  // send starts, and all cleared while the link is not UP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!up) begin
          full_q[s] <= 1'b0;
        end else if (fill_keep && fill_slot_q == 1'(s)) begin
          full_q[s] <= 1'b1;
        end else if (send_start && send_slot_q == 1'(s)) begin
          full_q[s] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Addressed entry queue, up to four taken per control beat
  // ---------------------------------------------------------------------------
  ctrl_entry_t queue_q[QUEUE_DEPTH];
  ctrl_entry_t queue_entry[QUEUE_DEPTH];
  logic [QUEUE_INDEX_WIDTH-1:0] queue_head_q;
  logic [QUEUE_INDEX_WIDTH-1:0] queue_tail;
  logic [QUEUE_COUNT_WIDTH-1:0] queue_count_q;
  logic [QUEUE_COUNT_WIDTH-1:0] queue_take;
  logic queue_push;
  logic take_slot;
  logic take_all;
  logic [QUEUE_COUNT_WIDTH-1:0] slot_take;
  logic [QUEUE_COUNT_WIDTH-1:0] control_take;

  assign tx_entry_ready = (queue_count_q != QUEUE_COUNT_WIDTH'(QUEUE_DEPTH));
  assign queue_push = tx_entry_valid && tx_entry_ready && up;

  // Takes the plan can choose: a control slot's share, or all
  assign slot_take = (queue_count_q > QUEUE_COUNT_WIDTH'(SLOT_ENTRY_LIMIT)) ?
      QUEUE_COUNT_WIDTH'(SLOT_ENTRY_LIMIT) : queue_count_q;
  assign control_take = up ? slot_take : '0;
  assign queue_take = take_slot ? control_take : (take_all ? queue_count_q : '0);

  // Keep the entries in a ring, so the take only moves the head. The take
  // arrives late from the frame decode and must not steer the entries.
  assign queue_tail = queue_head_q + QUEUE_INDEX_WIDTH'(queue_count_q);

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      queue_entry[j] = queue_q[queue_head_q+QUEUE_INDEX_WIDTH'(j)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_head_q  <= '0;
    end else begin
      if (!up) begin
        queue_count_q <= '0;
      end else if (queue_push || queue_take != '0) begin
        queue_count_q <= queue_count_q - queue_take + QUEUE_COUNT_WIDTH'(queue_push);
        queue_head_q  <= queue_head_q + QUEUE_INDEX_WIDTH'(queue_take);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) queue_q[queue_tail] <= tx_entry;
  end

  // ---------------------------------------------------------------------------
  // Link-local entries
  // ---------------------------------------------------------------------------
  link_local_t tx_local_q;
  ctrl_entry_t local_entry[ENTRIES_PER_BEAT];
  hello_body_t hello;
  pause_body_t pause;
  reach_body_t reach_low;
  reach_body_t reach_high;
  allow_body_t allow;
  logic [1:0] rotation_q;
  logic [1:0] local_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_local_q <= '0;
    end else begin
      if (tx_local != tx_local_q) tx_local_q <= tx_local;
    end
  end

  // Build the entries
  always_comb begin
    hello = '0;
    hello.state = state;
    hello.is_pe = cfg.is_pe;
    hello.node_id = cfg.node_id;
    hello.plane_id = cfg.plane_id;
    hello.link_id = cfg.link_id;
    pause = '0;
    pause.paused = tx_local_q.paused;
    reach_low = '0;
    reach_low.half = 1'b0;
    reach_low.reachable = tx_local_q.reachable[31:0];
    reach_high = '0;
    reach_high.half = 1'b1;
    reach_high.reachable = tx_local_q.reachable[63:32];
    allow = '0;
    allow.allow_total = tx_local_q.allow_total;
    local_entry[0] = '{entry_type: ENTRY_HELLO, body: ENTRY_BODY_WIDTH'(hello)};
    if (cfg.is_pe) begin
      local_entry[1] = '{entry_type: ENTRY_REACH, body: reach_low};
      local_entry[2] = '{entry_type: ENTRY_REACH, body: reach_high};
      local_entry[3] = '{entry_type: ENTRY_ALLOW, body: allow};
    end else begin
      local_entry[1] = '{entry_type: ENTRY_PAUSE, body: pause};
      local_entry[2] = '0;
      local_entry[3] = '0;
    end
  end

  assign local_mask = cfg.is_pe ? 2'd3 : 2'd1;

  // ---------------------------------------------------------------------------
  // Plan the beat two cycles ahead of the wire
  // ---------------------------------------------------------------------------
  logic [BEAT_INDEX_WIDTH-1:0] plan_cycle;
  logic plan_control_slot;
  logic plan_phase_slot;
  plan_kind_e plan_kind;
  ctrl_entry_t plan_entry[ENTRIES_PER_BEAT];

  plan_kind_e plan_kind_p1;
  logic plan_slot_p1;
  logic [BEAT_INDEX_WIDTH-1:0] plan_beat_p1;
  ctrl_entry_t plan_entry_p1[ENTRIES_PER_BEAT];

  // Slot index of the wire two cycles on
  always_comb begin
    if (frame.frame_cycle == 6'(CONTROL_SLOT_CYCLE)) begin
      plan_cycle = 3'd1;
    end else if (frame.frame_cycle == 6'(CONTROL_SLOT_CYCLE - 1)) begin
      plan_cycle = 3'd0;
    end else begin
      plan_cycle = frame.frame_cycle[BEAT_INDEX_WIDTH-1:0] + 3'd2;
    end
  end

  assign plan_control_slot = (frame.frame_cycle == PLAN_CONTROL_CYCLE);
  assign plan_phase_slot = !plan_control_slot && (plan_cycle == cfg.link_id[BEAT_INDEX_WIDTH-1:0]);

  // Choose the beat
  always_comb begin
    plan_kind  = PLAN_IDLE;
    send_start = 1'b0;
    if (!transmit_on) begin
      plan_kind = PLAN_IDLE;
    end else if (plan_control_slot) begin
      plan_kind = PLAN_CONTROL;
    end else if (up && send_active_q) begin
      plan_kind = PLAN_CELL;
    end else if (up && plan_phase_slot && full_q[send_slot_q]) begin
      plan_kind  = PLAN_CELL;
      send_start = 1'b1;
    end else if (up && queue_count_q != '0) begin
      plan_kind = PLAN_CONTROL;
    end
  end

  // Take of the queue, the same choice written with the frame decode last
  logic all_waiting;
  logic cell_waiting;

  assign all_waiting = transmit_on && up && !send_active_q && queue_count_q != '0;
  assign cell_waiting = up && !send_active_q && full_q[send_slot_q];
  assign take_slot = transmit_on && plan_control_slot;
  assign take_all = all_waiting && !plan_control_slot && !(plan_phase_slot && cell_waiting);

  // Addressed entries first, then link-local entries in rotation, filled for
  // both takes of a control beat and picked late
  ctrl_entry_t slot_entry[ENTRIES_PER_BEAT];
  ctrl_entry_t all_entry [ENTRIES_PER_BEAT];

  always_comb begin
    for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
      logic [1:0] slot_offset;
      logic [1:0] all_offset;
      slot_offset = 2'(j) - 2'(control_take);
      all_offset  = 2'(j) - 2'(queue_count_q);
      if (QUEUE_COUNT_WIDTH'(j) < control_take) begin
        slot_entry[j] = queue_entry[j];
      end else if ((slot_offset & ~local_mask) == '0) begin
        slot_entry[j] = local_entry[(rotation_q+slot_offset)&local_mask];
      end else begin
        slot_entry[j] = '0;
      end
      if (QUEUE_COUNT_WIDTH'(j) < queue_count_q) begin
        all_entry[j] = queue_entry[j];
      end else if ((all_offset & ~local_mask) == '0) begin
        all_entry[j] = local_entry[(rotation_q+all_offset)&local_mask];
      end else begin
        all_entry[j] = '0;
      end
      plan_entry[j] = take_slot ? slot_entry[j] : all_entry[j];
    end
  end

  // Sender state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_active_q <= 1'b0;
      send_slot_q   <= 1'b0;
      send_beat_q   <= '0;
    end else begin
      if (!up || !transmit_on) begin
        send_active_q <= 1'b0;
        send_slot_q   <= fill_slot_q;
        send_beat_q   <= '0;
      end else if (plan_kind == PLAN_CELL) begin
        send_active_q <= (send_beat_q != LAST_BEAT);
        send_beat_q   <= send_beat_q + 1'b1;
        if (send_beat_q == LAST_BEAT) send_slot_q <= !send_slot_q;
      end
    end
  end

  // Rotation moves once per control slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotation_q <= '0;
    end else begin
      if (transmit_on && plan_control_slot) rotation_q <= (rotation_q + 2'd1) & local_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_kind_p1 <= PLAN_IDLE;
      plan_slot_p1 <= 1'b0;
      plan_beat_p1 <= '0;
    end else begin
      plan_kind_p1 <= plan_kind;
      if (plan_kind == PLAN_CELL) begin
        plan_slot_p1 <= send_slot_q;
        plan_beat_p1 <= send_beat_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (plan_kind == PLAN_CONTROL) plan_entry_p1 <= plan_entry;
  end

  // ---------------------------------------------------------------------------
  // Build the beat
  // ---------------------------------------------------------------------------
  logic [CONTROL_CRC_LSB-1:0] control_body;
  logic [BEAT_WIDTH-1:0] control_data;
  logic [BEAT_WIDTH-1:0] cell_data;
  pcs_beat_t wire_next;
  pcs_beat_t wire_q;
  logic cell_sent_q;
  logic control_sent_q;

  always_comb begin
    for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
      control_body[j*ENTRY_WIDTH+:ENTRY_WIDTH] = plan_entry_p1[j];
    end
    control_data = {32'h0, control_body};
    control_data[CONTROL_CRC_LSB+:32] = crc32_update256(32'h0, {32'h0, control_body});
  end

  // Insert the cell CRC into beat 0
  always_comb begin
    cell_data = cell_mem_q[plan_slot_p1][plan_beat_p1];
    if (plan_beat_p1 == '0) cell_data[HEADER_CRC_LSB+:32] = cell_crc_q[plan_slot_p1];
  end

  always_comb begin
    wire_next = '0;
    unique case (plan_kind_p1)
      PLAN_CELL: begin
        wire_next.valid = 1'b1;
        wire_next.sop   = (plan_beat_p1 == '0);
        wire_next.data  = cell_data;
      end
      PLAN_CONTROL: begin
        wire_next.valid   = 1'b1;
        wire_next.control = 1'b1;
        wire_next.sop     = 1'b1;
        wire_next.data    = control_data;
      end
      default: wire_next = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_q <= '0;
      cell_sent_q <= 1'b0;
      control_sent_q <= 1'b0;
    end else begin
      wire_q <= wire_next;
      cell_sent_q <= (plan_kind_p1 == PLAN_CELL) && (plan_beat_p1 == LAST_BEAT);
      control_sent_q <= (plan_kind_p1 == PLAN_CONTROL);
    end
  end

  assign link_pcs_tx = wire_q;
  assign cell_sent = cell_sent_q;
  assign control_sent = control_sent_q;

endmodule
