// PE shared buffer testbench

// The model updates its queues in order inside one clocked process
/* verilator lint_off BLKSEQ */
module ats_pe_buffer_tb;
  import ats_pkg::*;
  import ats_common_tb_pkg::*;

`ifdef ATS_PE_TB_LINKS
  localparam int NUM_LINKS = `ATS_PE_TB_LINKS;
`else
  localparam int NUM_LINKS = 4;
`endif
  localparam int PE_CELLS = 64 * NUM_LINKS;
  localparam int PHASES = 8;
  localparam int MAX_CYCLES = 400000;
  localparam int CELL_BITS = BEATS_PER_CELL * BEAT_WIDTH;
  localparam int LATENCY_LIMIT = 80;
  localparam int IDLE_AGE = 40;
  // Idle rule of the PE chapter of the specification (Cells), counted from
  // the arrival of beat 0 at the PE
  localparam int HOLD_LIMIT = 50;
  localparam int READY_LEAD = 3;

  localparam int MODE_UNIFORM = 0;
  localparam int MODE_PERMUTE = 1;
  localparam int MODE_HOT = 2;
  localparam int MODE_TABLE = 3;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  frame_t frame;

  logic [NUM_LINKS-1:0] start_valid;
  pe_cell_desc_t [NUM_LINKS-1:0] start;
  logic [NUM_LINKS-1:0][BEAT_WIDTH-1:0] beat;
  logic [NUM_LINKS-1:0] good;
  logic [NUM_LINKS-1:0] full_drop;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] uc_ready;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_ready;
  logic [NUM_LINKS-1:0] pick_valid;
  pe_pick_t [NUM_LINKS-1:0] pick;
  logic [NUM_LINKS-1:0] pick_ready;
  logic [NUM_LINKS-1:0] link_up;
  logic [NUM_LINKS-1:0] cell_ready;
  logic [NUM_LINKS-1:0] out_valid;
  cell_beat_t [NUM_LINKS-1:0] out_beat;
  logic [NUM_LINKS-1:0] cell_sent;
  logic [NUM_LINKS-1:0] cell_discarded;
  logic [NUM_CLASSES-1:0][2:0] alpha_shift;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] uc_over;
  logic [NUM_LINKS-1:0] mcast_room;
  logic [NUM_LINKS-1:0] mcast_open;
  logic lookup_valid;
  logic [GROUP_WIDTH-1:0] lookup_group;
  logic lookup_ready;
  logic lookup_rsp_valid;
  logic [MAX_FI-1:0] lookup_mask;
  pe_route_t [MAX_FI-1:0] route_table;
  logic [$clog2(PE_CELLS+1)-1:0] allow_freed;
  logic [$clog2(PE_CELLS+1)-1:0] free_cells;
  logic [NUM_LINKS-1:0] refused_valid;
  logic [CLASS_WIDTH-1:0] refused_class;
  logic [SEG_LEN_WIDTH-1:0] refused_cells;
  logic [(NUM_LINKS+7)/8-1:0] lane_full_drop;
  pe_cell_desc_t [(NUM_LINKS+7)/8-1:0] lane_full_desc;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_seg_end;

  // Scenario knobs
  bit traffic_on;
  bit picks_on;
  int mode;
  int load_percent;
  int ready_percent;
  int permute_shift;
  int hot_output;
  int fixed_class;
  int bad_percent;
  bit idle_check;
  // Links with frames of their own: beat 0 arrives at a random offset, and
  // each output sends only in its own phase slot
  bit framed;
  int frame_offset[NUM_LINKS];
  int out_table[NUM_LINKS];
  int arrivals[NUM_LINKS][$];
  bit slot_taken[NUM_LINKS];
  int longest_hold;
  int longest_hold_output;

  // Model
  tb_random rng;
  int errors;
  longint cycle;
  int next_id;
  logic [CELL_BITS-1:0] cell_data[int];
  int cell_start[int];
  int expect_q[NUM_LINKS][NUM_CLASSES][$];
  int unpicked[NUM_LINKS][NUM_CLASSES];
  int picked_q[NUM_LINKS][$];
  int accepted;
  int bad_cells;
  int idle_slots;
  int dropped;
  int delivered;
  int discarded;
  int delivered_per_output[NUM_LINKS];
  int max_latency;
  int first_drop_accepted;
  int conflicts;
  logic [NUM_LINKS-1:0] request_seen;

  // Multicast model: the group table, segments by id, and the copy each
  // output is sending
  logic [MAX_FI-1:0] group_members[int];
  int mc_groups[$];
  int mc_percent;
  int mc_max_len;
  int mc_min_len;
  int mc_only_input;
  bit unicast_on;
  int flip_group;
  logic [MAX_FI-1:0] flip_mask;
  longint flip_at;
  int flips;
  int abort_percent;
  int lookup_ready_percent;
  int out_ready_percent[NUM_LINKS];
  int next_seg;
  int seg_left[NUM_LINKS];
  int seg_of_input[NUM_LINKS];
  int seg_group[NUM_LINKS];
  int seg_class[NUM_LINKS];
  int seg_cells[int][$];
  int seg_class_of[int];
  int seg_group_of[int];
  logic [NUM_LINKS-1:0] seg_members_of[int];
  logic [NUM_LINKS-1:0] seg_outputs[int];
  int seg_copies_left[int];
  int seg_of_cell[int];
  int copy_seg[NUM_LINKS];
  int copy_index[NUM_LINKS];
  bit sched_open[NUM_LINKS];
  logic [2:0] sched_class[NUM_LINKS];
  logic [NUM_LINKS-1:0] prefer_mc_q;
  int mc_segments;
  int mc_expected_cells;
  int mc_delivered_cells;
  int mc_refused_cells;
  int mc_zero_copy;

  // Drivers and link models
  logic [CELL_BITS-1:0] drive_data[NUM_LINKS];
  int pending_id[NUM_LINKS];
  int drive_beat[NUM_LINKS];
  int collect_beat[NUM_LINKS];
  logic [CELL_BITS-1:0] collect_data[NUM_LINKS];
  int link_beats[NUM_LINKS];
  bit drive_good[NUM_LINKS];
  logic [2:0] pick_rotate_q[NUM_LINKS];

  // Clock and frame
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

  ats_pe_buffer #(
      .NUM_LINKS(NUM_LINKS),
      .PE_CELLS (PE_CELLS)
  ) dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .frame                        (frame),
      .ingress_buffer_start_valid   (start_valid),
      .ingress_buffer_start         (start),
      .ingress_buffer_beat          (beat),
      .ingress_buffer_good          (good),
      .buffer_ingress_full_drop     (full_drop),
      .cfg_alpha_shift              (alpha_shift),
      .buffer_ingress_uc_over       (uc_over),
      .buffer_ingress_mcast_room    (mcast_room),
      .ingress_buffer_mcast_open    (mcast_open),
      .buffer_table_lookup_valid    (lookup_valid),
      .buffer_table_lookup_group    (lookup_group),
      .table_buffer_lookup_ready    (lookup_ready),
      .table_buffer_lookup_rsp_valid(lookup_rsp_valid),
      .table_buffer_lookup_mask     (lookup_mask),
      .route_buffer_table           (route_table),
      .buffer_allow_freed           (allow_freed),
      .buffer_allow_free_cells      (free_cells),
      .buffer_refused_valid         (refused_valid),
      .buffer_refused_class         (refused_class),
      .buffer_refused_cells         (refused_cells),
      .buffer_full_drop_valid       (lane_full_drop),
      .buffer_full_drop_desc        (lane_full_desc),
      .buffer_sched_uc_ready        (uc_ready),
      .buffer_sched_mc_ready        (mc_ready),
      .buffer_sched_mc_seg_end      (mc_seg_end),
      .sched_buffer_pick_valid      (pick_valid),
      .sched_buffer_pick            (pick),
      .buffer_sched_pick_ready      (pick_ready),
      .link_buffer_up               (link_up),
      .link_buffer_cell_ready       (cell_ready),
      .buffer_link_beat_valid       (out_valid),
      .buffer_link_beat             (out_beat),
      .buffer_cell_sent             (cell_sent),
      .buffer_cell_discarded        (cell_discarded)
  );

  // Scheduler model: any ready queue, starting from a random class. While
  // a multicast segment is open only its class may pick multicast.
  always_comb begin
    for (int out = 0; out < NUM_LINKS; out++) begin
      pick_valid[out] = 1'b0;
      pick[out] = '{mcast: 1'b0, traffic_class: '0};
      for (int step = NUM_CLASSES - 1; step >= 0; step--) begin
        logic [2:0] class_index;
        logic mc_ok;
        class_index = pick_rotate_q[out] + 3'(step);
        mc_ok = mc_ready[out][class_index] && (!sched_open[out] || sched_class[out] == class_index);
        if (picks_on && rst_n && (uc_ready[out][class_index] || mc_ok)) begin
          pick_valid[out] = 1'b1;
          pick[out].traffic_class = class_index;
          pick[out].mcast = mc_ok && (!uc_ready[out][class_index] || prefer_mc_q[out]);
        end
      end
    end
  end

  // Group table model: answers one cycle after it takes a lookup
  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_ready <= 1'b0;
      lookup_rsp_valid <= 1'b0;
      lookup_mask <= '0;
    end else begin
      lookup_rsp_valid <= lookup_valid && lookup_ready;
      if (lookup_valid && lookup_ready) begin
        lookup_mask <= group_members.exists(int'(lookup_group)) ?
            group_members[int'(lookup_group)] : '0;
      end
      lookup_ready <= rng.chance(lookup_ready_percent);
    end
  end

  // The members of a segment are the outputs of its group that are up at
  // its first cell
  function automatic void open_segment(int seg);
    logic [MAX_FI-1:0] members;
    members = group_members.exists(seg_group_of[seg]) ? group_members[seg_group_of[seg]] : '0;
    seg_members_of[seg] = members[NUM_LINKS-1:0] & link_up;
  endfunction

  // A segment is closed with the good cells it has, and its copies go to
  // its members that are still up. A segment cut by a close marker never
  // completed and goes nowhere.
  function automatic void close_segment(int seg, bit whole);
    logic [NUM_LINKS-1:0] outputs;
    outputs = seg_members_of[seg] & link_up;
    seg_members_of.delete(seg);
    if (seg_cells[seg].size() == 0 || !whole) outputs = '0;
    seg_outputs[seg] = outputs;
    seg_copies_left[seg] = $countones(outputs);
    mc_segments++;
    mc_expected_cells += seg_cells[seg].size() * $countones(outputs);
    if (outputs == '0) begin
      mc_zero_copy++;
      forget_segment(seg);
    end
  endfunction

  function automatic void forget_segment(int seg);
    foreach (seg_cells[seg][index]) begin
      cell_data.delete(seg_cells[seg][index]);
      cell_start.delete(seg_cells[seg][index]);
      seg_of_cell.delete(seg_cells[seg][index]);
    end
    seg_cells.delete(seg);
  endfunction

  // Check a multicast cell against the copy its output is sending
  function automatic void take_mc_cell(int out, int class_index, logic [CELL_BITS-1:0] data);
    int id;
    int seg;
    id = int'(data[63:32]);
    if (!seg_of_cell.exists(id)) begin
      fail($sformatf("output %0d: multicast cell %0d of no open copy", out, id));
      return;
    end
    seg = seg_of_cell[id];
    if (copy_seg[out] < 0) begin
      if (!seg_outputs[seg][out])
        fail($sformatf("output %0d: copy of segment %0d, not a member", out, seg));
      copy_seg[out]   = seg;
      copy_index[out] = 0;
    end else if (copy_seg[out] != seg) begin
      fail($sformatf("output %0d: segment %0d inside segment %0d", out, seg, copy_seg[out]));
      return;
    end
    if (seg_class_of[seg] != class_index)
      fail($sformatf("output %0d: segment %0d on class %0d", out, seg, class_index));
    if (seg_cells[seg][copy_index[out]] != id) begin
      fail($sformatf(
           "output %0d: segment %0d cell %0d is %0d, expected %0d",
           out,
           seg,
           copy_index[out],
           id,
           seg_cells[seg][copy_index[out]]
           ));
    end else if (data !== cell_data[id]) begin
      fail($sformatf("output %0d: multicast cell %0d data mismatch", out, id));
    end
    mc_delivered_cells++;
    delivered_per_output[out]++;
    copy_index[out]++;
    if (copy_index[out] == seg_cells[seg].size()) begin
      copy_seg[out] = -1;
      seg_copies_left[seg]--;
      if (seg_copies_left[seg] == 0) forget_segment(seg);
    end
  endfunction

  // Cells of multicast copies still to leave; a refused copy counts its cells
  function automatic int mc_outstanding();
    return mc_expected_cells - mc_delivered_cells - mc_refused_cells;
  endfunction

  function automatic bit phase_next(int link);
    if (frame.control_slot) return (link % PHASES) == 0;
    if (frame.data_slot_index == 5'd31) return 1'b0;
    return ((int'(frame.data_slot_index) + 1) % PHASES) == (link % PHASES);
  endfunction

  // The framed link is ready in the data slot READY_LEAD data slots ahead of
  // its phase slot, seen from the cycle before
  function automatic bit ready_next(int link);
    int index;
    if (frame.data_slot_index == 5'd31) return 1'b0;
    index = frame.control_slot ? 0 : int'(frame.data_slot_index) + 1;
    return ((index + READY_LEAD) % PHASES) == (link % PHASES);
  endfunction

  // Beat 0 of a framed input arrives in the input's phase slot of its peer's
  // frame, which runs frame_offset cycles behind the PE's
  function automatic bit arrives_now(int link);
    int peer_cycle;
    peer_cycle = (int'(frame.frame_cycle) + int'(FRAME_CYCLES) - frame_offset[link]) %
        int'(FRAME_CYCLES);
    return peer_cycle < int'(CONTROL_SLOT_CYCLE) && peer_cycle % PHASES == link % PHASES;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic void clear_model();
    for (int out = 0; out < NUM_LINKS; out++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        expect_q[out][class_index].delete();
        unpicked[out][class_index] = 0;
      end
      picked_q[out].delete();
      copy_seg[out] = -1;
      sched_open[out] = 1'b0;
      seg_left[out] = 0;
      drive_beat[out] = -1;
      collect_beat[out] = 0;
      link_beats[out] = 0;
      arrivals[out].delete();
      slot_taken[out] = 1'b0;
    end
  endfunction

  function automatic void clear_mcast();
    seg_cells.delete();
    seg_outputs.delete();
    seg_copies_left.delete();
    seg_of_cell.delete();
    mc_expected_cells = 0;
    mc_delivered_cells = 0;
    mc_refused_cells = 0;
    mc_segments = 0;
    mc_zero_copy = 0;
    mc_min_len = 1;
    mc_only_input = -1;
    unicast_on = 1'b1;
    flip_group = -1;
    flip_at = -1;
    flips = 0;
  endfunction

  function automatic int outstanding();
    int total;
    total = 0;
    for (int out = 0; out < NUM_LINKS; out++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        total += expect_q[out][class_index].size();
      end
    end
    return total;
  endfunction

  // Age of the oldest cell an output holds
  function automatic int oldest_age(int out);
    int age;
    age = 0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (expect_q[out][class_index].size() != 0) begin
        int id;
        id = expect_q[out][class_index][0];
        if (int'(cycle) - cell_start[id] > age) age = int'(cycle) - cell_start[id];
      end
    end
    return age;
  endfunction

  // Cell under test: random beats, with its id in beat 0 below the CRC field
  function automatic int new_cell(int in_link);
    logic [CELL_BITS-1:0] data;
    for (int index = 0; index < BEATS_PER_CELL; index++)
    data[index*BEAT_WIDTH+:BEAT_WIDTH] = rng.bits256();
    data[63:32] = 32'(next_id);
    data[31:0] = 32'(in_link);
    cell_data[next_id] = data;
    cell_start[next_id] = int'(cycle) + 1;
    next_id++;
    return next_id - 1;
  endfunction

  // Check a delivered or discarded cell against the head of its queue
  function automatic void take_cell(int out, bit sent, logic [CELL_BITS-1:0] data);
    int class_index;
    int id;
    logic [CELL_BITS-1:0] expected;
    if (picked_q[out].size() == 0) begin
      fail($sformatf("output %0d: cell without a pick", out));
      return;
    end
    class_index = picked_q[out].pop_front();
    if (class_index >= NUM_CLASSES) begin
      if (!sent) fail($sformatf("output %0d: multicast cell discarded", out));
      else take_mc_cell(out, class_index - NUM_CLASSES, data);
      return;
    end
    if (expect_q[out][class_index].size() == 0) begin
      fail($sformatf("output %0d: cell of empty class %0d", out, class_index));
      return;
    end
    id = expect_q[out][class_index].pop_front();
    if (sent) begin
      expected = cell_data[id];
      if (data !== expected) begin
        fail($sformatf(
             "output %0d class %0d: cell %0d data mismatch (got id %0d)",
             out,
             class_index,
             id,
             data[63:32]
             ));
      end
      if (int'(cycle) - cell_start[id] > max_latency) max_latency = int'(cycle) - cell_start[id];
      delivered++;
      delivered_per_output[out]++;
    end else begin
      discarded++;
    end
    cell_data.delete(id);
    cell_start.delete(id);
  endfunction

  // Everything happens on the clock edge, in a fixed order
  always @(posedge clk) begin
    if (!rst_n) begin
      start_valid <= '0;
      mcast_open  <= '0;
      cell_ready  <= '0;
      for (int link = 0; link < NUM_LINKS; link++) pick_rotate_q[link] <= '0;
    end else begin
      cycle++;

      // Starts seen in this cycle, queued in ascending input order. A cell
      // whose CRC check fails is never queued.
      for (int in_link = 0; in_link < NUM_LINKS; in_link++) begin
        if (start_valid[in_link] && start[in_link].mcast) begin
          int id;
          int seg;
          id  = pending_id[in_link];
          seg = seg_of_input[in_link];
          if (start[in_link].close_only) begin
            if (full_drop[in_link]) fail($sformatf("input %0d: drop of a close marker", in_link));
          end else if (full_drop[in_link]) begin
            dropped++;
            cell_data.delete(id);
            cell_start.delete(id);
          end else if (!drive_good[in_link]) begin
            bad_cells++;
            cell_data.delete(id);
            cell_start.delete(id);
          end else begin
            seg_cells[seg].push_back(id);
            seg_of_cell[id] = seg;
            accepted++;
          end
          if (start[in_link].seg_first) open_segment(seg);
          if (start[in_link].seg_last) close_segment(seg, !start[in_link].close_only);
        end else if (start_valid[in_link]) begin
          int id;
          id = pending_id[in_link];
          if (full_drop[in_link]) begin
            if (dropped == 0) first_drop_accepted = accepted;
            dropped++;
            cell_data.delete(id);
            cell_start.delete(id);
          end else if (!drive_good[in_link]) begin
            bad_cells++;
            cell_data.delete(id);
            cell_start.delete(id);
          end else begin
            expect_q[int'(start[in_link].out_link)][start[in_link].traffic_class].push_back(id);
            unpicked[int'(start[in_link].out_link)][start[in_link].traffic_class]++;
            accepted++;
          end
        end else if (full_drop[in_link]) begin
          fail($sformatf("input %0d: drop without a start", in_link));
        end
      end

      // Picks taken in this cycle
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (pick_valid[out] && pick_ready[out]) begin
          if (pick[out].mcast) begin
            picked_q[out].push_back(NUM_CLASSES + int'(pick[out].traffic_class));
            sched_open[out]  = !mc_seg_end[out][pick[out].traffic_class];
            sched_class[out] = pick[out].traffic_class;
          end else if (unpicked[out][pick[out].traffic_class] == 0) begin
            fail($sformatf(
                 "output %0d: class %0d shown ready with nothing queued",
                 out,
                 pick[out].traffic_class
                 ));
          end else begin
            unpicked[out][pick[out].traffic_class]--;
            picked_q[out].push_back(int'(pick[out].traffic_class));
          end
        end
        // A request the lane did not take is told of no choice a cycle later
        if (request_seen[out] && !dut.arb_chosen[out]) conflicts++;
        request_seen[out] <= dut.u_read_arb.request[out];
      end

      // Cells leaving toward the links
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (out_valid[out]) begin
          if (out_beat[out].sop != (collect_beat[out] == 0))
            fail($sformatf("output %0d: bad sop", out));
          if (out_beat[out].eop != (collect_beat[out] == BEATS_PER_CELL - 1)) begin
            fail($sformatf("output %0d: bad eop", out));
          end
          if (out_beat[out].sop && !cell_ready[out])
            fail($sformatf("output %0d: start while not ready", out));
          collect_data[out][collect_beat[out]*BEAT_WIDTH+:BEAT_WIDTH] = out_beat[out].data;
          collect_beat[out]++;
          if (collect_beat[out] == BEATS_PER_CELL) begin
            collect_beat[out] = 0;
            take_cell(out, 1'b1, collect_data[out]);
          end
          link_beats[out]++;
        end else if (collect_beat[out] != 0) begin
          fail($sformatf("output %0d: gap inside a cell", out));
          collect_beat[out] = 0;
        end
        if (cell_sent[out] != (out_valid[out] && out_beat[out].sop)) begin
          fail($sformatf("output %0d: sent event without a cell start", out));
        end
        if (cell_discarded[out]) begin
          if (link_up[out]) fail($sformatf("output %0d: discard while up", out));
          take_cell(out, 1'b0, '0);
        end
      end

      // Framed links: a cell is taken only in the cycle of cell_ready, and
      // leaves in the output's phase slot three data slots later. A phase
      // slot that takes no cell while the output holds a cell whose beat 0
      // arrived HOLD_LIMIT or more cycles before breaks the idle rule.
      if (framed) begin
        for (int out = 0; out < NUM_LINKS; out++) begin
          int age;
          if (cell_ready[out]) slot_taken[out] = out_valid[out] && out_beat[out].sop;
          if (frame.data_slot && int'(frame.data_slot_index) % PHASES == out % PHASES) begin
            age = oldest_age(out);
            if (!slot_taken[out] && link_up[out] && age > longest_hold) begin
              longest_hold = age;
              longest_hold_output = out;
            end
            if (!slot_taken[out] && link_up[out] && age >= HOLD_LIMIT) begin
              idle_slots++;
              fail($sformatf(
                   "output %0d: phase slot %0d idle while it holds a cell whose beat 0 arrived %0d cycles before",
                   out,
                   frame.data_slot_index,
                   age
                   ));
            end
            slot_taken[out] = 1'b0;
          end
          cell_ready[out] <= link_up[out] && ready_next(out);
        end
      end

      // Link models: a few beats of room, one beat leaves per data slot. A
      // data slot with no beat while the output holds an old cell is idle.
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (!link_up[out]) link_beats[out] = 0;
        if (!framed && frame.data_slot) begin
          if (link_beats[out] > 0) begin
            link_beats[out]--;
          end else if (idle_check && link_up[out] && oldest_age(out) >= IDLE_AGE) begin
            idle_slots++;
            fail($sformatf(
                 "output %0d: idle slot with a cell waiting %0d cycles", out, oldest_age(out)));
          end
        end
        if (!framed) begin
          cell_ready[out] <= link_up[out] && link_beats[out] <= 1 && collect_beat[out] == 0 &&
              rng.chance(
              ready_percent
          ) && rng.chance(
              out_ready_percent[out]
          );
        end
        pick_rotate_q[out] <= 3'(rng.next());
        prefer_mc_q[out] <= rng.chance(50);
        if (refused_valid[out]) mc_refused_cells += int'(refused_cells);
      end

      // Group table writes while a segment is open
      if (longint'(cycle) == flip_at) begin
        group_members[flip_group] = group_members[flip_group] ^ flip_mask;
        flips++;
      end

      // Input drivers: beats of started cells, then new starts
      for (int in_link = 0; in_link < NUM_LINKS; in_link++) begin
        if (drive_beat[in_link] >= 0) begin
          beat[in_link] <= drive_data[in_link][drive_beat[in_link]*BEAT_WIDTH+:BEAT_WIDTH];
          if (drive_beat[in_link] == BEATS_PER_CELL - 1) good[in_link] <= drive_good[in_link];
          else good[in_link] <= rng.chance(50);
          drive_beat[in_link]++;
          if (drive_beat[in_link] == BEATS_PER_CELL) drive_beat[in_link] = -1;
        end else begin
          beat[in_link] <= rng.bits256();
          good[in_link] <= rng.chance(50);
        end
        start_valid[in_link] <= 1'b0;
        mcast_open[in_link]  <= 1'b0;
        if (traffic_on && phase_next(
                in_link
            ) && seg_left[in_link] > 0 && rng.chance(
                abort_percent
            )) begin
          // The input closes a segment whose link went down with a marker
          start_valid[in_link] <= 1'b1;
          start[in_link] <= '{
              mcast: 1'b1,
              traffic_class: 3'(seg_class[in_link]),
              out_link: LINK_ID_WIDTH'(in_link),
              seg_first: 1'b0,
              seg_last: 1'b1,
              close_only: 1'b1,
              group: GROUP_WIDTH'(seg_group[in_link])
          };
          seg_left[in_link]   = 0;
          pending_id[in_link] = -1;
        end else if (phase_next(
                in_link
            ) && rng.chance(
                load_percent
            ) && (seg_left[in_link] > 0 || (traffic_on && rng.chance(
                mc_percent
            ) && mcast_room[in_link] && (mc_only_input < 0 || in_link == mc_only_input)))) begin
          int id;
          bit first;
          first = (seg_left[in_link] == 0);
          if (first) begin
            seg_left[in_link] = int'(rng.range(mc_min_len, mc_max_len));
            seg_of_input[in_link] = next_seg;
            seg_group[in_link] = mc_groups[rng.range(0, mc_groups.size()-1)];
            seg_class[in_link] = (fixed_class >= 0) ? fixed_class : int'(rng.range(0, 7));
            seg_class_of[next_seg] = seg_class[in_link];
            seg_group_of[next_seg] = seg_group[in_link];
            if (seg_group[in_link] == flip_group) flip_at = longint'(cycle) + 30;
            seg_cells[next_seg] = {};
            next_seg++;
          end
          id = new_cell(in_link);
          // The input admits a segment at its first cell while the lane has room
          mcast_open[in_link] <= first;
          start_valid[in_link] <= 1'b1;
          start[in_link] <= '{
              mcast: 1'b1,
              traffic_class: 3'(seg_class[in_link]),
              out_link: LINK_ID_WIDTH'(in_link),
              seg_first: first,
              seg_last: (seg_left[in_link] == 1),
              close_only: 1'b0,
              group: GROUP_WIDTH'(seg_group[in_link])
          };
          seg_left[in_link]--;
          drive_data[in_link] = cell_data[id];
          drive_good[in_link] = !rng.chance(bad_percent);
          drive_beat[in_link] = 0;
          pending_id[in_link] = id;
        end else if (framed) begin
          // A framed input starts its oldest cell in its first phase slot at
          // least two cycles after beat 0
          if (traffic_on && arrives_now(in_link)) arrivals[in_link].push_back(int'(cycle));
          if (phase_next(in_link) && arrivals[in_link].size() != 0 &&
              arrivals[in_link][0] <= int'(cycle) - 1) begin
            int id;
            id = new_cell(in_link);
            cell_start[id] = arrivals[in_link].pop_front();
            start_valid[in_link] <= 1'b1;
            start[in_link] <= '{
                mcast: 1'b0,
                traffic_class: (fixed_class >= 0) ? 3'(fixed_class) : 3'(rng.next()),
                out_link: LINK_ID_WIDTH'(out_table[in_link]),
                default: '0
            };
            drive_data[in_link] = cell_data[id];
            drive_good[in_link] = 1'b1;
            drive_beat[in_link] = 0;
            pending_id[in_link] = id;
          end
        end else if (traffic_on && unicast_on && phase_next(
                in_link
            ) && rng.chance(
                load_percent
            )) begin
          int out;
          int id;
          case (mode)
            MODE_PERMUTE: out = (in_link + permute_shift) % NUM_LINKS;
            MODE_HOT: out = hot_output;
            MODE_TABLE: out = out_table[in_link];
            default: out = int'(rng.range(0, NUM_LINKS - 1));
          endcase
          id = new_cell(in_link);
          start_valid[in_link] <= 1'b1;
          start[in_link] <= '{
              mcast: 1'b0,
              traffic_class: (fixed_class >= 0) ? 3'(fixed_class) : 3'(rng.next()),
              out_link: LINK_ID_WIDTH'(out),
              default: '0
          };
          drive_data[in_link] = cell_data[id];
          drive_good[in_link] = !rng.chance(bad_percent);
          drive_beat[in_link] = 0;
          pending_id[in_link] = id;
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

  // Reset edges fall between clock edges, away from the sampling points
  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    // Cells inside the buffer are lost with the reset
    accepted -= outstanding();
    clear_model();
    clear_mcast();
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Stop traffic and wait until every accepted cell has left. The wait
  // allows for every cell held leaving through one output at the link rate.
  task automatic drain(string name);
    int waited;
    int limit;
    traffic_on = 1'b0;
    picks_on = 1'b1;
    link_up = '1;
    waited = 0;
    limit = 20000 + 9 * (outstanding() + mc_outstanding());
    while ((outstanding() != 0 || mc_outstanding() != 0 || drive_beat_busy() || segments_open() ||
            free_rows() != PE_CELLS) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    run(20);
    if (outstanding() != 0) fail($sformatf("%s: %0d cells never left", name, outstanding()));
    if (mc_outstanding() != 0)
      fail($sformatf("%s: %0d multicast copies never left", name, mc_outstanding()));
    if (free_rows() != PE_CELLS) begin
      fail($sformatf("%s: %0d rows free after the drain, expected %0d", name, free_rows(), PE_CELLS
           ));
    end
    $display(
        "[%0d] %s: accepted %0d bad %0d dropped %0d delivered %0d discarded %0d max latency %0d conflicts %0d",
        cycle, name, accepted, bad_cells, dropped, delivered, discarded, max_latency, conflicts);
  endtask

  function automatic int free_rows();
    int total;
    total = 0;
    for (int group = 0; group < PE_CELLS / 64; group++) total += int'(dut.free_count[group]);
    return total;
  endfunction

  // An FI never stops inside a segment, so the drivers finish open segments
  function automatic bit segments_open();
    for (int link = 0; link < NUM_LINKS; link++) if (seg_left[link] > 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit arrivals_left();
    for (int link = 0; link < NUM_LINKS; link++) if (arrivals[link].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit drive_beat_busy();
    for (int link = 0; link < NUM_LINKS; link++) if (drive_beat[link] >= 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void reset_counts();
    accepted = 0;
    bad_cells = 0;
    idle_slots = 0;
    longest_hold = 0;
    longest_hold_output = -1;
    dropped = 0;
    delivered = 0;
    discarded = 0;
    max_latency = 0;
    first_drop_accepted = -1;
    for (int out = 0; out < NUM_LINKS; out++) delivered_per_output[out] = 0;
  endfunction

  // Scenarios
  task automatic scenario_random();
    reset_counts();
    mode = MODE_UNIFORM;
    load_percent = 80;
    ready_percent = 85;
    fixed_class = -1;
    bad_percent = 10;
    traffic_on = 1'b1;
    picks_on = 1'b1;
    run(3000);
    $display("[%0d] random: reset in mid-traffic", cycle);
    reset_dut(3);
    traffic_on = 1'b1;
    run(3000);
    drain("random");
    bad_percent = 0;
    if (accepted < 200 || delivered != accepted) fail("random: too little traffic or cells lost");
    if (bad_cells == 0) fail("random: no cell failed its CRC");
    if (conflicts == 0) fail("random: no read conflict happened");
  endtask

  // Every input at full rate to its own output, shifted so that outputs
  // of different read lanes take cells written in different cycles
  task automatic scenario_permute();
    int shifts[2];
    shifts = '{1, (NUM_LINKS > PHASES) ? PHASES + 1 : NUM_LINKS - 1};
    foreach (shifts[index]) begin
      reset_counts();
      mode = MODE_PERMUTE;
      permute_shift = shifts[index];
      load_percent = 100;
      ready_percent = 100;
      fixed_class = -1;
      idle_check = 1'b1;
      traffic_on = 1'b1;
      picks_on = 1'b1;
      run(6000);
      drain($sformatf("permute by %0d", permute_shift));
      idle_check = 1'b0;
      // Each output drains at the link rate, so the latency stays bounded
      if (max_latency > LATENCY_LIMIT) begin
        fail($sformatf("permute: latency %0d above %0d", max_latency, LATENCY_LIMIT));
      end
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (delivered_per_output[out] < 700) begin
          fail($sformatf("permute: output %0d sent only %0d cells", out, delivered_per_output[out]
               ));
        end
      end
    end
  endtask

  // Every input sends a unicast cell in every phase slot of its own frame,
  // the frames offset at random, to its output of a random permutation, and
  // every output is held to the idle rule in each of its phase slots
  task automatic scenario_framed_permute(int rounds, int cycles);
    int waited;
    for (int round = 0; round < rounds; round++) begin
      reset_counts();
      for (int link = 0; link < NUM_LINKS; link++) begin
        out_table[link] = link;
        frame_offset[link] = int'(rng.range(0, FRAME_CYCLES - 1));
      end
      for (int link = NUM_LINKS - 1; link > 0; link--) begin
        int other;
        int swap;
        other = int'(rng.range(0, link));
        swap = out_table[link];
        out_table[link] = out_table[other];
        out_table[other] = swap;
      end
      $display("[%0d] framed permutation %0d: input 0 to output %0d, offset %0d", cycle, round,
               out_table[0], frame_offset[0]);
      mode = MODE_TABLE;
      // +class=N sends every cell in class N
      if (!$value$plusargs("class=%d", fixed_class)) fixed_class = -1;
      framed = 1'b1;
      traffic_on = 1'b1;
      picks_on = 1'b1;
      run(cycles);
      // Stop the peers and let the outputs empty at their link rate
      traffic_on = 1'b0;
      waited = 0;
      while ((outstanding() != 0 || arrivals_left()) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      $display("[%0d] framed permutation %0d: longest hold at an idle phase slot %0d cycles (output %0d), %0d idle slots against the rule",
               cycle, round, longest_hold, longest_hold_output, idle_slots);
      framed = 1'b0;
      drain($sformatf("framed permutation %0d", round));
      if (dropped != 0 || delivered != accepted) fail("framed permutation: cells dropped or lost");
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (delivered_per_output[out] < cycles / 9) begin
          fail($sformatf("framed permutation: output %0d sent only %0d cells", out,
                         delivered_per_output[out]));
        end
      end
      mode = MODE_UNIFORM;
      fixed_class = -1;
    end
  endtask

  task automatic scenario_hot();
    reset_counts();
    mode = MODE_HOT;
    hot_output = NUM_LINKS - 1;
    load_percent = 100;
    ready_percent = 100;
    fixed_class = 2;
    idle_check = 1'b1;
    traffic_on = 1'b1;
    picks_on = 1'b1;
    // Short enough that the backlog stays below the buffer size
    run(480);
    drain("hot");
    idle_check = 1'b0;
    if (dropped != 0) fail("hot: drops before the buffer was full");
    if (delivered != accepted) fail("hot: cells lost");
  endtask

  task automatic scenario_full();
    // Below full load, so the last free row can go in any slot
    int loads[3] = '{90, 60, 35};
    foreach (loads[index]) begin
      reset_counts();
      mode = MODE_UNIFORM;
      load_percent = loads[index];
      ready_percent = 100;
      fixed_class = -1;
      traffic_on = 1'b1;
      picks_on = 1'b0;
      run(PE_CELLS * 6 + 500);
      traffic_on = 1'b0;
      run(20);
      $display("[%0d] full at %0d%%: accepted %0d, first drop after %0d, dropped %0d", cycle,
               load_percent, accepted, first_drop_accepted, dropped);
      if (accepted != PE_CELLS)
        fail($sformatf("full: %0d cells taken, expected %0d", accepted, PE_CELLS));
      if (dropped == 0) fail("full: no drop");
      // With one lane every group is offered to every write
      if (NUM_LINKS <= PHASES && first_drop_accepted != PE_CELLS) begin
        fail($sformatf("full: first drop with %0d cells held", first_drop_accepted));
      end
      drain("full");
    end
  endtask

  task automatic scenario_down();
    reset_counts();
    mode = MODE_UNIFORM;
    load_percent = 70;
    ready_percent = 100;
    fixed_class = -1;
    traffic_on = 1'b1;
    picks_on = 1'b1;
    run(1500);
    link_up[0] = 1'b0;
    run(1500);
    link_up[0] = 1'b1;
    run(1000);
    drain("down");
    if (discarded == 0) fail("down: nothing discarded on the down link");
    if (delivered + discarded != accepted) fail("down: cells lost");
  endtask

  // Multicast to one, two and every output, to no output and to an FI
  // beyond the links, with bad cells and outputs draining at different
  // rates, so the last copy of a row is read by every output in turn
  task automatic scenario_mcast(string name, int aborts);
    reset_counts();
    clear_mcast();
    group_members[10] = MAX_FI'(1);
    group_members[11] = MAX_FI'(6);
    group_members[12] = MAX_FI'((64'd1 << NUM_LINKS) - 1);
    group_members[13] = '0;
    group_members[14] = {1'b1, {(MAX_FI - 1) {1'b0}}};
    group_members[4095] = MAX_FI'(1) | (MAX_FI'(1) << (NUM_LINKS - 1));
    mc_groups = '{10, 11, 12, 13, 14, 4095};
    mode = MODE_UNIFORM;
    mc_percent = 60;
    mc_max_len = 6;
    abort_percent = aborts;
    // Output 0 takes copies from every input, so the load shrinks with the
    // link count to keep every output below its link rate
    load_percent = 160 / NUM_LINKS;
    ready_percent = 100;
    lookup_ready_percent = 70;
    fixed_class = -1;
    bad_percent = 5;
    for (int out = 0; out < NUM_LINKS; out++) out_ready_percent[out] = 60 + (out * 23) % 41;
    traffic_on = 1'b1;
    picks_on   = 1'b1;
    run(4000);
    drain(name);
    bad_percent = 0;
    mc_percent = 0;
    abort_percent = 0;
    for (int out = 0; out < NUM_LINKS; out++) out_ready_percent[out] = 100;
    $display("[%0d] %s: %0d segments, %0d with no copy, %0d copy cells delivered, %0d refused",
             cycle, name, mc_segments, mc_zero_copy, mc_delivered_cells, mc_refused_cells);
    // Only a queue that holds eight entries refuses at this load, which the
    // slowest output reaches now and then
    if (mc_refused_cells * 50 > mc_expected_cells) begin
      fail($sformatf("%s: %0d of %0d copy cells refused", name, mc_refused_cells, mc_expected_cells
           ));
    end
    if (mc_delivered_cells < 300 || mc_zero_copy == 0)
      fail($sformatf("%s: too little multicast", name));
  endtask

  // The members of a segment are looked up at its first cell: the group
  // entry is rewritten 30 cycles after every first cell, while its segment
  // of six cells is still arriving, and the copies must follow the old entry
  task automatic scenario_mcast_lookup();
    reset_counts();
    clear_mcast();
    group_members[20] = MAX_FI'(2);
    mc_groups = '{20};
    mc_only_input = 0;
    mc_min_len = 6;
    mc_max_len = 6;
    flip_group = 20;
    flip_mask = MAX_FI'(2) | (MAX_FI'(1) << (NUM_LINKS - 1));
    mode = MODE_UNIFORM;
    mc_percent = 100;
    load_percent = 100;
    ready_percent = 100;
    lookup_ready_percent = 100;
    fixed_class = 2;
    bad_percent = 0;
    for (int out = 0; out < NUM_LINKS; out++) out_ready_percent[out] = 100;
    unicast_on = 1'b0;
    picks_on   = 1'b1;
    traffic_on = 1'b1;
    run(2000);
    traffic_on = 1'b0;
    drain("mcast lookup");
    $display("[%0d] mcast lookup: %0d segments, %0d group writes inside them, %0d cells sent",
             cycle, mc_segments, flips, mc_delivered_cells);
    if (mc_segments < 10 || flips < 10) fail("mcast lookup: too few segments or group writes");
    mc_only_input = -1;
    unicast_on = 1'b1;
    mc_min_len = 1;
    flip_group = -1;
    fixed_class = -1;
  endtask

  // Thresholds: with no picks, a class with alpha 3 refuses multicast copies
  // once its queue holds an eighth of the free rows, and the unicast
  // threshold flags follow the queue counts and the free rows of the model
  task automatic scenario_threshold();
    int free_model;
    reset_counts();
    clear_mcast();
    group_members[12] = MAX_FI'((64'd1 << NUM_LINKS) - 1);
    mc_groups = '{12};
    alpha_shift = '0;
    alpha_shift[3] = 3'd3;
    alpha_shift[1] = 3'd2;
    mode = MODE_UNIFORM;
    fixed_class = 3;
    mc_percent = 100;
    mc_max_len = 4;
    load_percent = 50;
    lookup_ready_percent = 100;
    traffic_on = 1'b1;
    picks_on = 1'b0;
    run(1500);
    traffic_on = 1'b0;
    run(50);
    $display("[%0d] threshold: %0d multicast cells refused with no picks", cycle, mc_refused_cells);
    if (mc_refused_cells == 0) fail("threshold: no multicast copy refused");
    drain("threshold multicast");

    // Unicast only to one queue with alpha 2, no picks
    mc_percent = 0;
    mode = MODE_HOT;
    hot_output = 0;
    fixed_class = 1;
    load_percent = 40;
    traffic_on = 1'b1;
    picks_on = 1'b0;
    run(400);
    traffic_on = 1'b0;
    run(30);
    free_model = PE_CELLS - outstanding();
    for (int out = 0; out < NUM_LINKS; out++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        bit expected;
        expected = expect_q[out][class_index].size() >= (free_model >> alpha_shift[class_index]);
        if (uc_over[out][class_index] != expected) begin
          fail($sformatf(
               "threshold: output %0d class %0d over %0b, expected %0b (%0d held, %0d free)",
               out,
               class_index,
               uc_over[out][class_index],
               expected,
               expect_q[out][class_index].size(),
               free_model
               ));
        end
      end
    end
    if (uc_over == '0) fail("threshold: no unicast queue reached its threshold");
    drain("threshold unicast");
    mode = MODE_UNIFORM;
    fixed_class = -1;
    alpha_shift = '0;
  endtask

  initial begin
    string test;
    rng = new(plusarg_seed(7));
    errors = 0;
    cycle = 0;
    next_id = 0;
    traffic_on = 1'b0;
    picks_on = 1'b0;
    link_up = '1;
    mode = MODE_UNIFORM;
    load_percent = 0;
    ready_percent = 100;
    fixed_class = -1;
    bad_percent = 0;
    idle_check = 1'b0;
    framed = 1'b0;
    start = '0;
    alpha_shift = '0;
    mc_percent = 0;
    mc_max_len = 4;
    abort_percent = 0;
    lookup_ready_percent = 100;
    next_seg = 0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      out_ready_percent[link] = 100;
      seg_left[link] = 0;
      seg_of_input[link] = 0;
      copy_seg[link] = -1;
      sched_open[link] = 1'b0;
      sched_class[link] = '0;
    end
    for (int fi = 0; fi < MAX_FI; fi++) begin
      route_table[fi] = '{valid: (fi < NUM_LINKS), out_link: LINK_ID_WIDTH'(fi)};
    end
    beat  = '0;
    good  = '0;
    rst_n = 1'b0;
    clear_model();
    reset_counts();
    conflicts = 0;
    request_seen = '0;
    if (!$value$plusargs("test=%s", test)) test = "all";
    $display("ats_pe_buffer_tb: %0d links, %0d cells, test %s", NUM_LINKS, PE_CELLS, test);
    reset_dut(4);

    if (test == "all" || test == "random") scenario_random();
    if (test == "all" || test == "permute") scenario_permute();
    if (test == "all" || test == "framed_permute") scenario_framed_permute(1, 9000);
    if (test == "framed_permute_long") scenario_framed_permute(3, 9000);
    if (test == "all" || test == "hot") scenario_hot();
    if (test == "all" || test == "full") scenario_full();
    if (test == "all" || test == "down") scenario_down();
    if (test == "all" || test == "mcast") scenario_mcast("mcast", 0);
    if (test == "all" || test == "mcast_abort") scenario_mcast("mcast abort", 4);
    if (test == "all" || test == "mcast_lookup") scenario_mcast_lookup();
    if (test == "all" || test == "threshold") scenario_threshold();

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on BLKSEQ */
