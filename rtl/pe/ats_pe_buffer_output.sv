// PE buffer output port and prefetch

module ats_pe_buffer_output
  import ats_pkg::*;
#(
    parameter int CELL_GROUPS = 4,
    parameter int GROUP_INDEX_WIDTH = (CELL_GROUPS > 1) ? $clog2(CELL_GROUPS) : 1,
    parameter int ROW_WIDTH = 6,
    parameter int PTR_WIDTH = GROUP_INDEX_WIDTH + ROW_WIDTH,
    parameter int QUEUES_PER_OUTPUT = 2 * NUM_CLASSES,
    parameter int QUEUE_INDEX_WIDTH = $clog2(QUEUES_PER_OUTPUT),
    parameter int COUNT_WIDTH = PTR_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,
    // pick from the scheduler
    input logic sched_output_pick_valid,
    input pe_pick_t sched_output_pick,
    output logic output_sched_pick_ready,
    input logic [QUEUES_PER_OUTPUT-1:0][PTR_WIDTH-1:0] queue_output_head,
    // unicast queues with a cell that no pick holds yet
    input logic [NUM_CLASSES-1:0][COUNT_WIDTH-1:0] queue_output_uc_count,
    // a cell linked into the queue in the cycle before
    input logic [NUM_CLASSES-1:0] queue_output_uc_linked,
    output logic [NUM_CLASSES-1:0] output_sched_uc_ready,
    // multicast segment entries at the head of each class
    input pe_mcast_entry_t [NUM_CLASSES-1:0] queue_output_mc_head,
    output logic [NUM_CLASSES-1:0] output_sched_mc_seg_end,
    // read request
    output logic output_arb_req,
    output logic output_arb_urgent,
    output logic [GROUP_INDEX_WIDTH-1:0] output_arb_group,
    output logic [GROUP_INDEX_WIDTH-1:0] output_arb_peer_group,
    output logic [ROW_WIDTH-1:0] output_arb_row,
    output logic [PE_COPIES_WIDTH-1:0] output_arb_copies,
    output logic output_arb_mcast,
    input logic arb_output_chosen,
    input logic arb_output_grant,
    // dequeue, one cycle after the grant
    output logic output_queue_deq_valid,
    output logic [QUEUE_INDEX_WIDTH-1:0] output_queue_deq_index,
    output logic [GROUP_INDEX_WIDTH-1:0] output_queue_deq_group,
    input logic [PTR_WIDTH-1:0] group_output_deq_next,
    // multicast cells taken and segment entries finished
    output logic output_mc_cell,
    output logic output_mc_pop,
    output logic [CLASS_WIDTH-1:0] output_mc_class,
    // slice read data of this output's read lane
    input logic [BEATS_PER_CELL-1:0][BEAT_WIDTH-1:0] lane_output_rdata,
    // output link
    input logic link_output_up,
    input logic link_output_cell_ready,
    output logic output_link_beat_valid,
    output cell_beat_t output_link_beat,
    output logic output_cell_sent,
    output logic output_cell_discarded
);

  localparam int HISTORY = BEATS_PER_CELL + 1;
  localparam int CELLS = 2;
  localparam logic [BEAT_INDEX_WIDTH-1:0] LAST_BEAT = BEAT_INDEX_WIDTH'(BEATS_PER_CELL - 1);

  // Pick taken from the scheduler. Its cell is found a cycle later, off the
  // scheduler's path: a unicast pick of a queue with a cell requested ahead
  // of it waits for that cell's dequeue and takes the next pointer it reads.
  logic pick_valid_q;
  logic [QUEUE_INDEX_WIDTH-1:0] pick_index_q;

  // Request offered to the read choice
  logic req_valid_q;
  logic [QUEUE_INDEX_WIDTH-1:0] req_index_q;
  logic [PTR_WIDTH-1:0] req_ptr_q;
  logic [PE_COPIES_WIDTH-1:0] req_copies_q;
  logic req_mcast_q;

  // Copies of the request's group for the read choice, which compares it
  // with some thirty others. Kept apart in synthesis, each drives about
  // half of those compares.
  (* keep *) logic [GROUP_INDEX_WIDTH-1:0] req_group_q;
  (* keep *) logic [GROUP_INDEX_WIDTH-1:0] req_peer_group_q;
  logic [GROUP_INDEX_WIDTH-1:0] req_group;

  // Requests chosen and not yet granted, oldest first. With a read choice of
  // several stages the output offers its next request meanwhile.
  logic [1:0] flight_count_q;
  logic [QUEUE_INDEX_WIDTH-1:0] flight_index_q[CELLS];
  logic [GROUP_INDEX_WIDTH-1:0] flight_group_q[CELLS];
  logic [PE_COPIES_WIDTH-1:0] flight_copies_q[CELLS];
  logic flight_mcast_q[CELLS];
  logic flight_push;
  logic flight_pop;

  // Request that the grant of this cycle belongs to
  logic [QUEUE_INDEX_WIDTH-1:0] grant_index;
  logic [GROUP_INDEX_WIDTH-1:0] grant_group;

  // Unicast picks of each class not yet dequeued
  logic [2:0] held_q[NUM_CLASSES];
  logic mcast_held_q;

  // Multicast segment being sent: its next cell, the cells left after it
  // and the copies it was enqueued with
  logic cur_open_q;
  logic [CLASS_WIDTH-1:0] cur_class_q;
  logic [PTR_WIDTH-1:0] cur_ptr_q;
  logic [SEG_LEN_WIDTH-1:0] cur_left_q;
  logic [PE_COPIES_WIDTH-1:0] cur_copies_q;
  // A move needs the head cell and copies of an entry, a dequeue its length and copies
  /* verilator lint_off UNUSEDSIGNAL */
  pe_mcast_entry_t move_entry;
  pe_mcast_entry_t deq_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic deq_mcast;
  logic [SEG_LEN_WIDTH-1:0] deq_left;

  // Dequeue stage
  logic deq_valid_q;
  logic [QUEUE_INDEX_WIDTH-1:0] deq_index_q;
  logic [GROUP_INDEX_WIDTH-1:0] deq_group_q;

  // Two prefetch cells. A cell is in use from its read grant until it
  // starts leaving, and reads fill them in turn.
  logic [CELLS-1:0] used_q;
  logic fill_cell_q;
  logic next_cell_q;

  // Reads in flight, entry d started slice 0 d cycles ago
  logic [HISTORY-1:0] hist_valid_q;
  logic hist_cell_q[HISTORY];

  logic [CELLS-1:0][BEATS_PER_CELL-1:0] slot_valid_q;
  logic [BEAT_WIDTH-1:0] slot_data[CELLS][BEATS_PER_CELL];

  // Unload toward the link
  logic unload_active_q;
  logic unload_send_q;
  logic unload_cell_q;
  logic [BEAT_INDEX_WIDTH-1:0] unload_beat_q;

  logic output_idle;
  logic pick_take;
  logic pick_mcast;
  logic [1:0] reserved;
  logic ahead;
  logic ahead_deq;
  logic req_free;
  logic move;
  logic [PTR_WIDTH-1:0] move_ptr;
  logic [PE_COPIES_WIDTH-1:0] move_copies;
  logic unload_start;
  logic unload_cell;
  logic [BEAT_INDEX_WIDTH-1:0] unload_beat;
  logic unload_now;
  logic [QUEUE_INDEX_WIDTH-1:0] pick_index;

  // Take a pick while none waits for its cell. A multicast pick moves the
  // segment cursor only at its dequeue, so no pick is taken while a
  // multicast cell is held. A multicast pick also waits until no unicast
  // cell is requested, in flight or being dequeued. Taken any earlier, the
  // multicast copies drained ahead of their share, the buffer kept more of
  // them, and unicast queues reached their dynamic thresholds.
  assign output_idle = !req_valid_q && flight_count_q == '0 && !deq_valid_q;
  assign output_sched_pick_ready = !pick_valid_q && !mcast_held_q &&
      (!sched_output_pick.mcast || output_idle);
  assign pick_take = sched_output_pick_valid && output_sched_pick_ready;
  assign pick_index = {sched_output_pick.mcast, sched_output_pick.traffic_class};
  assign pick_mcast = pick_index_q[QUEUE_INDEX_WIDTH-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_index_q <= '0;
    end else begin
      if (pick_take || move) pick_valid_q <= pick_take;
      if (pick_take) pick_index_q <= pick_index;
    end
  end

  // Count the unicast picks of each class until their dequeue. A class is
  // shown ready while its queue holds more cells than that.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) held_q[class_index] <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        logic add;
        logic sub;
        add = pick_take && pick_index == QUEUE_INDEX_WIDTH'(class_index);
        sub = deq_valid_q && deq_index_q == QUEUE_INDEX_WIDTH'(class_index);
        if (add != sub) held_q[class_index] <= add ? held_q[class_index] + 1'b1 :
                                                     held_q[class_index] - 1'b1;
      end
    end
  end

  // Keep the ready flags off the queue counts' path into the scheduler,
  // with no cycle of delay. The register holds the count compare as it will
  // stand in the next cycle: a dequeue takes a cell off the queue and its
  // pick off the held count together, so it drops out, and a pick now takes
  // a free cell, so the class stays ready only with a second one. A cell
  // linked meanwhile comes in from the queue's own flag.
  logic [NUM_CLASSES-1:0] uc_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uc_ready_q <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        logic [COUNT_WIDTH-1:0] held;
        logic picked;
        held = COUNT_WIDTH'(held_q[class_index]);
        picked = pick_take && pick_index == QUEUE_INDEX_WIDTH'(class_index);
        uc_ready_q[class_index] <= picked ? queue_output_uc_count[class_index] > held + 1'b1 :
                                            queue_output_uc_count[class_index] > held;
      end
    end
  end

  assign output_sched_uc_ready = uc_ready_q | queue_output_uc_linked;

  // A multicast pick is held from its pick to its dequeue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcast_held_q <= 1'b0;
    end else begin
      if (pick_take && sched_output_pick.mcast) mcast_held_q <= 1'b1;
      else if (deq_mcast) mcast_held_q <= 1'b0;
    end
  end

  // Start the next cell toward the link, or discard it while the link is down
  assign unload_start = !unload_active_q && slot_valid_q[next_cell_q][0] &&
      (!link_output_up || link_output_cell_ready);

  // A request is offered while a prefetch cell is left for it beside the
  // cells in use and the requests in flight. Cells fill and leave in turn,
  // so that cell is free. A cell that starts leaving frees a cycle later,
  // which keeps the link's ready off the read choice path.
  assign reserved = 2'(used_q[0]) + 2'(used_q[1]) + flight_count_q;
  assign output_arb_req = req_valid_q && (reserved < 2'(CELLS));
  assign output_arb_urgent = (reserved == '0);
  assign req_group = req_ptr_q[PTR_WIDTH-1:ROW_WIDTH];
  assign output_arb_group = req_group_q;
  assign output_arb_peer_group = req_peer_group_q;
  assign output_arb_row = req_ptr_q[ROW_WIDTH-1:0];

  // A request chosen for a read one cycle later is granted as it is chosen
  // and never waits in flight
  assign flight_push = arb_output_chosen && !(arb_output_grant && flight_count_q == '0);
  assign flight_pop = arb_output_grant && flight_count_q != '0;

  always_comb begin
    if (flight_count_q != '0) begin
      grant_index = flight_index_q[0];
      grant_group = flight_group_q[0];
      output_arb_copies = flight_copies_q[0];
      output_arb_mcast = flight_mcast_q[0];
    end else begin
      grant_index = req_index_q;
      grant_group = req_group;
      output_arb_copies = req_copies_q;
      output_arb_mcast = req_mcast_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_count_q <= '0;
      for (int entry = 0; entry < CELLS; entry++) begin
        flight_index_q[entry]  <= '0;
        flight_group_q[entry]  <= '0;
        flight_copies_q[entry] <= '0;
        flight_mcast_q[entry]  <= 1'b0;
      end
    end else begin
      if (flight_push != flight_pop) begin
        flight_count_q <= flight_push ? flight_count_q + 1'b1 : flight_count_q - 1'b1;
      end
      for (int entry = 0; entry < CELLS; entry++) begin
        logic shift;
        logic load;
        shift = flight_pop && entry + 1 < CELLS;
        load  = flight_push && (flight_count_q - 2'(flight_pop)) == 2'(entry);
        if (load) begin
          flight_index_q[entry]  <= req_index_q;
          flight_group_q[entry]  <= req_group;
          flight_copies_q[entry] <= req_copies_q;
          flight_mcast_q[entry]  <= req_mcast_q;
        end else if (shift) begin
          flight_index_q[entry]  <= flight_index_q[entry+1];
          flight_group_q[entry]  <= flight_group_q[entry+1];
          flight_copies_q[entry] <= flight_copies_q[entry+1];
          flight_mcast_q[entry]  <= flight_mcast_q[entry+1];
        end
      end
    end
  end

  // Find the cell of the pick. A unicast queue has at most one cell requested,
  // in flight or being dequeued. A pick of a queue with one requested or in
  // flight waits, and a pick of a queue being dequeued takes the next pointer
  // read now, because the queue's head moves only at the end of this cycle.
  // A multicast pick takes the open segment's next cell or the first cell of
  // its class's head entry.
  always_comb begin
    ahead = req_valid_q && req_index_q == pick_index_q;
    for (int entry = 0; entry < CELLS; entry++) begin
      if (flight_count_q > 2'(entry) && flight_index_q[entry] == pick_index_q) ahead = 1'b1;
    end
  end

  assign ahead_deq = deq_valid_q && deq_index_q == pick_index_q;
  assign move_entry = queue_output_mc_head[pick_index_q[CLASS_WIDTH-1:0]];

  always_comb begin
    if (!pick_mcast) begin
      move_copies = PE_COPIES_WIDTH'(1);
      move_ptr = ahead_deq ? group_output_deq_next : queue_output_head[pick_index_q];
    end else if (cur_open_q) begin
      move_ptr = cur_ptr_q;
      move_copies = cur_copies_q;
    end else begin
      move_ptr = move_entry.head[PTR_WIDTH-1:0];
      move_copies = move_entry.copies;
    end
  end

  assign req_free = !req_valid_q || arb_output_chosen;
  assign move = pick_valid_q && req_free && (pick_mcast || !ahead);

  // Request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q      <= 1'b0;
      req_index_q      <= '0;
      req_ptr_q        <= '0;
      req_group_q      <= '0;
      req_peer_group_q <= '0;
      req_copies_q     <= '0;
      req_mcast_q      <= 1'b0;
    end else begin
      if (move || arb_output_chosen) req_valid_q <= move;
      if (move) begin
        req_index_q      <= pick_index_q;
        req_ptr_q        <= move_ptr;
        req_group_q      <= move_ptr[PTR_WIDTH-1:ROW_WIDTH];
        req_peer_group_q <= move_ptr[PTR_WIDTH-1:ROW_WIDTH];
        req_copies_q     <= move_copies;
        req_mcast_q      <= pick_mcast;
      end
    end
  end

  // Segment cursor, moved by every multicast dequeue
  assign deq_mcast = deq_valid_q && deq_index_q[QUEUE_INDEX_WIDTH-1];
  assign deq_entry = queue_output_mc_head[deq_index_q[CLASS_WIDTH-1:0]];
  assign deq_left  = cur_open_q ? cur_left_q - 1'b1 : deq_entry.cells - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_open_q   <= 1'b0;
      cur_class_q  <= '0;
      cur_ptr_q    <= '0;
      cur_left_q   <= '0;
      cur_copies_q <= '0;
    end else begin
      if (deq_mcast) begin
        cur_open_q <= (deq_left != '0);
        cur_ptr_q  <= group_output_deq_next;
        cur_left_q <= deq_left;
        if (!cur_open_q) begin
          cur_class_q  <= deq_index_q[CLASS_WIDTH-1:0];
          cur_copies_q <= deq_entry.copies;
        end
      end
    end
  end

  assign output_mc_cell  = deq_mcast;
  assign output_mc_pop   = deq_mcast && (deq_left == '0);
  assign output_mc_class = deq_index_q[CLASS_WIDTH-1:0];

  // A pick closes its segment when it takes the segment's last cell
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (cur_open_q && int'(cur_class_q) == class_index) begin
        output_sched_mc_seg_end[class_index] = (cur_left_q == SEG_LEN_WIDTH'(1));
      end else begin
        output_sched_mc_seg_end[class_index] =
            (queue_output_mc_head[class_index].cells == SEG_LEN_WIDTH'(1));
      end
    end
  end

  // Dequeue stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_valid_q <= 1'b0;
      deq_index_q <= '0;
      deq_group_q <= '0;
    end else begin
      if (arb_output_grant || deq_valid_q) deq_valid_q <= arb_output_grant;
      if (arb_output_grant) begin
        deq_index_q <= grant_index;
        deq_group_q <= grant_group;
      end
    end
  end

  assign output_queue_deq_valid = deq_valid_q;
  assign output_queue_deq_index = deq_index_q;
  assign output_queue_deq_group = deq_group_q;

  // Prefetch cell use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      fill_cell_q <= 1'b0;
      next_cell_q <= 1'b0;
    end else begin
      for (int entry = 0; entry < CELLS; entry++) begin
        logic grab;
        logic leave;
        grab  = arb_output_grant && (int'(fill_cell_q) == entry);
        leave = unload_start && (int'(next_cell_q) == entry);
        if (grab || leave) used_q[entry] <= grab;
      end
      if (arb_output_grant) fill_cell_q <= !fill_cell_q;
      if (unload_start) next_cell_q <= !next_cell_q;
    end
  end

  // Read history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= '0;
      for (int age = 0; age < HISTORY; age++) hist_cell_q[age] <= 1'b0;
    end else begin
      if (arb_output_grant || hist_valid_q != '0) begin
        hist_valid_q <= {hist_valid_q[HISTORY-2:0], arb_output_grant};
      end
      if (arb_output_grant) hist_cell_q[0] <= fill_cell_q;
      for (int age = 1; age < HISTORY; age++) begin
        if (hist_valid_q[age-1]) hist_cell_q[age] <= hist_cell_q[age-1];
      end
    end
  end

  // Unload sequence
  assign unload_now  = unload_start || unload_active_q;
  assign unload_beat = unload_active_q ? unload_beat_q : '0;
  assign unload_cell = unload_active_q ? unload_cell_q : next_cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_active_q <= 1'b0;
      unload_send_q   <= 1'b0;
      unload_cell_q   <= 1'b0;
      unload_beat_q   <= '0;
    end else begin
      if (unload_now) begin
        unload_active_q <= (unload_beat != LAST_BEAT);
        unload_beat_q   <= unload_beat + 1'b1;
      end
      if (unload_start) begin
        unload_send_q <= link_output_up;
        unload_cell_q <= next_cell_q;
      end
    end
  end

  // Prefetch slots, slice b of the read that started b + 1 cycles ago
  for (genvar entry = 0; entry < CELLS; entry++) begin : gen_cell
    for (genvar beat = 0; beat < BEATS_PER_CELL; beat++) begin : gen_slot
      logic load;
      logic unload;
      assign load   = hist_valid_q[beat+1] && (int'(hist_cell_q[beat+1]) == entry);
      assign unload = unload_now && (int'(unload_cell) == entry) && (int'(unload_beat) == beat);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_valid_q[entry][beat] <= 1'b0;
        end else begin
          if (load || unload) slot_valid_q[entry][beat] <= load;
        end
      end

      // Keep each beat in a register of its own slot
      logic [BEAT_WIDTH-1:0] data_q;

      always_ff @(posedge clk) begin
        if (load) data_q <= lane_output_rdata[beat];
      end

      assign slot_data[entry][beat] = data_q;
    end
  end

  // Beats go to the link unchanged
  assign output_link_beat_valid = unload_start ? link_output_up : (unload_active_q && unload_send_q);
  assign output_link_beat.sop = (unload_beat == '0);
  assign output_link_beat.eop = (unload_beat == LAST_BEAT);
  assign output_link_beat.data = slot_data[unload_cell][unload_beat];

  assign output_cell_sent = unload_start && link_output_up;
  assign output_cell_discarded = unload_start && !link_output_up;

endmodule
