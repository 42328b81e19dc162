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
    input  logic        peer_up,
    input  logic        rx_lock_r1,
    output pcs_beat_t   link_pcs_tx,
    output logic        tx_cell_ready,
    input  logic        tx_beat_valid,
    // The eop flag is checked by assertions only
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

  localparam int unsigned ELASTIC_DEPTH = 4;
  localparam int unsigned ELASTIC_INDEX_WIDTH = 2;
  localparam int unsigned ELASTIC_COUNT_WIDTH = 3;
  localparam int unsigned QUEUE_DEPTH = ENTRIES_PER_BEAT;
  localparam int unsigned QUEUE_COUNT_WIDTH = 3;
  localparam int unsigned SLOT_ENTRY_LIMIT = ENTRIES_PER_BEAT - 1;
  localparam int unsigned READY_LEAD = 3;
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
  // Ready three data slots before each phase slot: beat 0 taken then leaves on
  // the phase slot, and later beats never wait more than a cycle
  logic [BEAT_INDEX_WIDTH-1:0] ready_index;

  assign ready_index = frame.data_slot_index[BEAT_INDEX_WIDTH-1:0] + BEAT_INDEX_WIDTH'(READY_LEAD);
  assign tx_cell_ready = up && frame.data_slot && (ready_index == cfg.link_id[BEAT_INDEX_WIDTH-1:0]);

  // Take a cell only from a sop offered while ready, then its next seven beats
  logic intake_open_q;
  logic [BEAT_INDEX_WIDTH-1:0] intake_beat_q;
  logic elastic_full;
  logic intake_sop;
  logic intake_more;
  logic intake_take;

  assign intake_sop  = tx_beat_valid && tx_beat.sop && tx_cell_ready;
  assign intake_more = tx_beat_valid && !tx_beat.sop && intake_open_q;
  assign intake_take = (intake_sop || intake_more) && !elastic_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_open_q <= 1'b0;
      intake_beat_q <= '0;
    end else begin
      if (!up || (tx_beat_valid && !intake_take)) begin
        intake_open_q <= 1'b0;
      end else if (intake_sop) begin
        intake_open_q <= 1'b1;
        intake_beat_q <= BEAT_INDEX_WIDTH'(1);
      end else if (intake_more) begin
        intake_open_q <= (intake_beat_q != LAST_BEAT);
        intake_beat_q <= intake_beat_q + 1'b1;
      end
    end
  end

  // Elastic buffer: beats wait here for at most two cycles
  logic [BEAT_WIDTH-1:0] elastic_data_q[ELASTIC_DEPTH];
  logic [ELASTIC_DEPTH-1:0] elastic_sop_q;
  logic [ELASTIC_INDEX_WIDTH-1:0] elastic_write_q;
  logic [ELASTIC_INDEX_WIDTH-1:0] elastic_read_q;
  logic [ELASTIC_COUNT_WIDTH-1:0] elastic_count_q;
  logic elastic_pop;
  logic head_valid;
  logic head_sop;

  assign elastic_full = (elastic_count_q == ELASTIC_COUNT_WIDTH'(ELASTIC_DEPTH));
  assign head_valid = (elastic_count_q != '0);
  assign head_sop = elastic_sop_q[elastic_read_q];

  // A popped entry is read one cycle later by the builder. It cannot be
  // overwritten in between, because a write needs a free entry and the
  // write pointer only reaches the popped one through a full buffer.
  always_ff @(posedge clk) begin
    if (intake_take) elastic_data_q[elastic_write_q] <= tx_beat.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elastic_sop_q   <= '0;
      elastic_write_q <= '0;
      elastic_read_q  <= '0;
      elastic_count_q <= '0;
    end else begin
      if (intake_take) elastic_sop_q[elastic_write_q] <= tx_beat.sop;
      if (!up) begin
        elastic_count_q <= '0;
        elastic_read_q  <= elastic_write_q;
      end else begin
        if (intake_take) elastic_write_q <= elastic_write_q + 1'b1;
        if (elastic_pop) elastic_read_q <= elastic_read_q + 1'b1;
        if (intake_take != elastic_pop) begin
          elastic_count_q <= intake_take ? elastic_count_q + 1'b1 : elastic_count_q - 1'b1;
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

  ctrl_entry_t local_entry[ENTRIES_PER_BEAT];
  logic [ENTRIES_PER_BEAT-1:0] local_valid;
  logic [1:0] local_index[ENTRIES_PER_BEAT];
  logic [ENTRIES_PER_BEAT-1:0] local_sent;

  // Takes the plan can choose: a control slot's share, or all. A control slot
  // keeps one position for link-local entries only while one of them is due.
  logic [QUEUE_COUNT_WIDTH-1:0] slot_limit;

  assign slot_limit = local_valid[0] ? QUEUE_COUNT_WIDTH'(SLOT_ENTRY_LIMIT) :
      QUEUE_COUNT_WIDTH'(ENTRIES_PER_BEAT);
  assign slot_take = (queue_count_q > slot_limit) ? slot_limit : queue_count_q;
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
  ats_link_tx_local u_local (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .state        (state),
      .peer_up      (peer_up),
      .tx_local     (tx_local),
      .local_sent   (local_sent),
      .ordered_entry(local_entry),
      .ordered_valid(local_valid),
      .ordered_index(local_index)
  );

  // ---------------------------------------------------------------------------
  // Plan the beat two cycles ahead of the wire
  // ---------------------------------------------------------------------------
  logic [BEAT_INDEX_WIDTH-1:0] plan_cycle;
  logic plan_control_slot;
  logic plan_phase_slot;
  plan_kind_e plan_kind;
  ctrl_entry_t plan_entry[ENTRIES_PER_BEAT];
  logic send_active_q;
  logic [BEAT_INDEX_WIDTH-1:0] send_beat_q;
  logic send_next;
  logic send_start;
  logic send_abort;
  logic head_drop;

  plan_kind_e plan_kind_p1;
  logic plan_sop_p1;
  logic plan_last_p1;
  logic [ELASTIC_INDEX_WIDTH-1:0] plan_read_p1;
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

  // Cell beats first: the next beat of a cell being sent, or a sop on its
  // phase slot. A cell whose next beat is missing is ended, and stray beats
  // at the head are dropped.
  assign send_next  = up && send_active_q && head_valid && !head_sop;
  assign send_abort = up && send_active_q && !(head_valid && !head_sop);
  assign send_start = up && !send_active_q && head_valid && head_sop && plan_phase_slot;
  assign head_drop  = up && !send_active_q && head_valid && !head_sop;

  always_comb begin
    plan_kind = PLAN_IDLE;
    if (!transmit_on) begin
      plan_kind = PLAN_IDLE;
    end else if (plan_control_slot) begin
      plan_kind = PLAN_CONTROL;
    end else if (send_next || send_start) begin
      plan_kind = PLAN_CELL;
    end else if (up && !send_active_q && !head_valid && queue_count_q != '0) begin
      plan_kind = PLAN_CONTROL;
    end
  end

  assign elastic_pop = transmit_on && !plan_control_slot && (send_next || send_start || head_drop);

  // Take of the queue, the same choice written with the frame decode last
  logic all_waiting;

  assign all_waiting = transmit_on && up && !send_active_q && !head_valid && queue_count_q != '0;
  assign take_slot = transmit_on && plan_control_slot;
  assign take_all = all_waiting && !plan_control_slot;

  // Addressed entries first, then link-local entries in their order, filled
  // for both takes of a control beat and picked late
  ctrl_entry_t slot_entry[ENTRIES_PER_BEAT];
  ctrl_entry_t all_entry [ENTRIES_PER_BEAT];
  logic [ENTRIES_PER_BEAT-1:0] slot_local_sent;
  logic [ENTRIES_PER_BEAT-1:0] all_local_sent;

  always_comb begin
    slot_local_sent = '0;
    all_local_sent  = '0;
    for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
      logic [1:0] slot_offset;
      logic [1:0] all_offset;
      slot_offset = 2'(j) - 2'(control_take);
      all_offset  = 2'(j) - 2'(queue_count_q);
      if (QUEUE_COUNT_WIDTH'(j) < control_take) begin
        slot_entry[j] = queue_entry[j];
      end else begin
        slot_entry[j] = local_entry[slot_offset];
        if (local_valid[slot_offset]) slot_local_sent[local_index[slot_offset]] = 1'b1;
      end
      if (QUEUE_COUNT_WIDTH'(j) < queue_count_q) begin
        all_entry[j] = queue_entry[j];
      end else begin
        all_entry[j] = local_entry[all_offset];
        if (local_valid[all_offset]) all_local_sent[local_index[all_offset]] = 1'b1;
      end
      plan_entry[j] = take_slot ? slot_entry[j] : all_entry[j];
    end
  end

  assign local_sent = take_slot ? slot_local_sent : (take_all ? all_local_sent : '0);

  // Sender state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_active_q <= 1'b0;
      send_beat_q   <= '0;
    end else begin
      if (!up || !transmit_on) begin
        send_active_q <= 1'b0;
        send_beat_q   <= '0;
      end else if (!plan_control_slot) begin
        if (send_start) begin
          send_active_q <= 1'b1;
          send_beat_q   <= BEAT_INDEX_WIDTH'(1);
        end else if (send_next) begin
          send_active_q <= (send_beat_q != LAST_BEAT);
          send_beat_q   <= send_beat_q + 1'b1;
        end else if (send_abort) begin
          send_active_q <= 1'b0;
          send_beat_q   <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_kind_p1 <= PLAN_IDLE;
      plan_sop_p1  <= 1'b0;
      plan_last_p1 <= 1'b0;
      plan_read_p1 <= '0;
    end else begin
      plan_kind_p1 <= plan_kind;
      if (plan_kind == PLAN_CELL) begin
        plan_sop_p1  <= send_start;
        plan_last_p1 <= send_next && (send_beat_q == LAST_BEAT);
        plan_read_p1 <= elastic_read_q;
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

  always_comb begin
    wire_next = '0;
    unique case (plan_kind_p1)
      PLAN_CELL: begin
        wire_next.valid = 1'b1;
        wire_next.sop   = plan_sop_p1;
        wire_next.data  = elastic_data_q[plan_read_p1];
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
      cell_sent_q <= (plan_kind_p1 == PLAN_CELL) && plan_last_p1;
      control_sent_q <= (plan_kind_p1 == PLAN_CONTROL);
    end
  end

  assign link_pcs_tx = wire_q;
  assign cell_sent = cell_sent_q;
  assign control_sent = control_sent_q;

endmodule
