// PE multicast replication testbench

// The model updates its counts in order inside one clocked process
/* verilator lint_off BLKSEQ */
module ats_pe_replicate_tb;
  import ats_pkg::*;
  import ats_common_tb_pkg::*;

`ifdef ATS_REPL_TB_LINKS
  localparam int NUM_LINKS = `ATS_REPL_TB_LINKS;
`else
  localparam int NUM_LINKS = 4;
`endif
  localparam int PE_CELLS = 64 * NUM_LINKS;
  localparam int PHASES = 8;
  localparam int LANES = (NUM_LINKS + PHASES - 1) / PHASES;
  localparam int PER_LANE = (NUM_LINKS < PHASES) ? NUM_LINKS : PHASES;
  localparam int LANE_SEGMENTS = PE_CELLS / 2 + 2 * PER_LANE;
  localparam int QUEUE_DEPTH = 8;
  localparam int ENTRY_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int COUNT_WIDTH = $clog2(PE_CELLS + 1);
  localparam int PTR_WIDTH = 12;
  localparam int OPENS_WIDTH = $clog2(PHASES + 1);
  localparam int OUTPUT_INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int CAP = PE_CELLS / 2;
  localparam int ADMIT_DELAY = 12;
  localparam int MAX_CYCLES = 400000;
  localparam int ROWS = 4096;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  logic [LANES-1:0][OPENS_WIDTH-1:0] opens;
  logic [LANES-1:0] commit_open;
  logic [LANES-1:0][OUTPUT_INDEX_WIDTH-1:0] commit_input;
  logic [LANES-1:0][GROUP_WIDTH-1:0] commit_group;
  logic [LANES-1:0] commit_close;
  pe_mcast_seg_t [LANES-1:0] commit_seg;
  logic [LANES-1:0] commit_whole;
  logic [LANES-1:0] lane_room;
  logic lookup_valid;
  logic [GROUP_WIDTH-1:0] lookup_group;
  logic lookup_ready;
  logic lookup_rsp_valid;
  logic [MAX_FI-1:0] lookup_mask;
  pe_route_t [MAX_FI-1:0] route_table;
  logic [NUM_LINKS-1:0] link_up;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_over;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][ENTRY_COUNT_WIDTH-1:0] mc_entries;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][COUNT_WIDTH-1:0] mc_cells;
  logic [NUM_LINKS-1:0] queue_members;
  logic [CLASS_WIDTH-1:0] queue_class;
  pe_mcast_entry_t queue_entry;
  logic [NUM_LINKS-1:0] refused_valid;
  logic [CLASS_WIDTH-1:0] refused_class;
  logic [SEG_LEN_WIDTH-1:0] refused_cells;
  logic walk_valid;
  logic [PTR_WIDTH-1:0] walk_ptr;
  logic [PTR_WIDTH-1:0] walk_next;
  logic walk_ready;
  logic [NUM_LINKS-1:0] out_cell;
  logic [NUM_LINKS-1:0] out_pop;
  logic [NUM_LINKS-1:0][CLASS_WIDTH-1:0] out_class;
  pe_mcast_entry_t [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_head;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_nonempty;

  // Scenario knobs
  bit traffic_on;
  int fanout;
  int min_len;
  int max_len;
  int fixed_class;
  int lookup_ready_percent;
  int walk_ready_percent;
  logic [NUM_LINKS-1:0] paused;
  logic [NUM_CLASSES-1:0][2:0] alpha_shift;

  // Model: segments by head row, the open segment and admissions of every
  // input, and the group table
  typedef struct {
    int input_index;
    int order;
    int cells;
    int traffic_class;
    logic [NUM_LINKS-1:0] expect_members;
    bit closed;
  } seg_t;

  tb_random rng;
  int errors;
  longint cycle;
  seg_t segs[int];
  int next_head;
  bit row_used[ROWS];
  int next_group;
  int input_order[NUM_LINKS];
  int input_done[NUM_LINKS];
  int admit_wait[NUM_LINKS][$];
  int admit_len[NUM_LINKS][$];
  int open_head[NUM_LINKS];
  int open_left[NUM_LINKS];
  logic [MAX_FI-1:0] group_members[int];
  int held_cells;
  int outstanding;
  int admitted;
  int replicated;
  int walked_segments;
  int walk_rows_left;
  int walk_row_next;
  int walk_queue[$];
  int walk_len[$];
  int copies_of[int];
  int copy_cells[int];
  int out_q[NUM_LINKS][NUM_CLASSES][$];
  int out_left[NUM_LINKS];
  int out_current[NUM_LINKS];
  int delivered[NUM_LINKS];
  int refused_copies[NUM_LINKS];
  int refused_cell_count[NUM_LINKS];
  int expected_copies[NUM_LINKS];
  int enqueue_cycles;
  bit measuring;
  int room_short;
  int free_cells;
  int slow_output;
  int slow_segments;
  int unjustified;
  // Whether each queue was at its threshold, in each of the last cycles
  localparam int HISTORY = 4;
  bit at_threshold[HISTORY][NUM_LINKS][NUM_CLASSES];
  bit over_threshold[HISTORY][NUM_LINKS][NUM_CLASSES];

  ats_pe_buffer_replicate #(
      .NUM_LINKS    (NUM_LINKS),
      .LANES        (LANES),
      .PTR_WIDTH    (PTR_WIDTH),
      .QUEUE_DEPTH  (QUEUE_DEPTH),
      .LANE_SEGMENTS(LANE_SEGMENTS),
      .OPENS_WIDTH  (OPENS_WIDTH)
  ) dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ingress_repl_opens         (opens),
      .commit_repl_open           (commit_open),
      .commit_repl_input          (commit_input),
      .commit_repl_group          (commit_group),
      .commit_repl_valid          (commit_close),
      .commit_repl_seg            (commit_seg),
      .commit_repl_whole          (commit_whole),
      .repl_lane_room             (lane_room),
      .repl_table_lookup_valid    (lookup_valid),
      .repl_table_lookup_group    (lookup_group),
      .table_repl_lookup_ready    (lookup_ready),
      .table_repl_lookup_rsp_valid(lookup_rsp_valid),
      .table_repl_lookup_mask     (lookup_mask),
      .route_repl_table           (route_table),
      .link_repl_up               (link_up),
      .queue_repl_mc_over         (mc_over),
      .queue_repl_mc_entries      (mc_entries),
      .repl_queue_members         (queue_members),
      .repl_queue_class           (queue_class),
      .repl_queue_entry           (queue_entry),
      .repl_refused_valid         (refused_valid),
      .repl_refused_class         (refused_class),
      .repl_refused_cells         (refused_cells),
      .repl_walk_valid            (walk_valid),
      .repl_walk_ptr              (walk_ptr),
      .walk_repl_next             (walk_next),
      .walk_repl_ready            (walk_ready)
  );

  ats_pe_buffer_mcast_queues #(
      .NUM_OUTPUTS(NUM_LINKS),
      .DEPTH      (QUEUE_DEPTH),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_queues (
      .clk               (clk),
      .rst_n             (rst_n),
      .repl_queue_members(queue_members),
      .repl_queue_class  (queue_class),
      .repl_queue_entry  (queue_entry),
      .output_queue_cell (out_cell),
      .output_queue_pop  (out_pop),
      .output_queue_class(out_class),
      .queue_mc_head     (mc_head),
      .queue_mc_nonempty (mc_nonempty),
      .queue_mc_entries  (mc_entries),
      .queue_mc_cells    (mc_cells)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic fail(string message);
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Dynamic thresholds as the buffer forms them, registered once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_over <= '0;
    end else begin
      for (int out = 0; out < NUM_LINKS; out++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          mc_over[out][class_index] <= int'(mc_cells[out][class_index]) >=
              (free_cells >> alpha_shift[class_index]);
        end
      end
    end
  end

  // Group table: answers one cycle after it takes a lookup
  always_ff @(posedge clk or negedge rst_n) begin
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

  // Expected members of a group: its FIs on their links that are UP
  function automatic logic [NUM_LINKS-1:0] members_of(int group);
    logic [NUM_LINKS-1:0] mask;
    mask = '0;
    for (int fi = 0; fi < NUM_LINKS; fi++) begin
      int out;
      out = int'(route_table[fi].out_link);
      if (group_members[group][fi] && link_up[out]) begin
        mask[out] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Rows of a new segment: the next run of free rows, in order, so that the
  // walk can follow them by the next row
  function automatic int free_rows(int len);
    int start;
    start = next_head;
    forever begin
      bit clear;
      if (start + len > ROWS) start = 0;
      clear = 1'b1;
      for (int row = start; row < start + len; row++) clear &= !row_used[row];
      if (clear) break;
      start = (start + 1) % ROWS;
    end
    for (int row = start; row < start + len; row++) row_used[row] = 1'b1;
    return start;
  endfunction

  // A group of the scenario's fan-out, members chosen at random. Each
  // segment takes a group of its own, so no entry changes under a lookup.
  function automatic int group_of_fanout(int count);
    int group;
    logic [MAX_FI-1:0] mask;
    group = next_group;
    next_group = (next_group + 1) % NUM_GROUPS;
    mask  = '0;
    while ($countones(mask) < count) mask[rng.range(0, NUM_LINKS - 1)] = 1'b1;
    if (paused != '0) mask = mask | MAX_FI'(paused);
    group_members[group] = mask;
    return group;
  endfunction

  // Stimulus and model, one process on the falling edge, where every
  // register of the design is settled
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;

      // Check the entry made in the cycle before this edge
      if (queue_members != '0 || refused_valid != '0) begin
        int head;
        head = int'(queue_entry.head);
        if (!segs.exists(head)) begin
          fail($sformatf("entry for unknown segment %0d", head));
        end else begin
          seg_t seg;
          seg = segs[head];
          if (!seg.closed) fail($sformatf("segment %0d replicated before it closed", head));
          if ((queue_members | refused_valid) != seg.expect_members) begin
            fail($sformatf("segment %0d: members %h refused %h, expected %h", head, queue_members,
                           refused_valid, seg.expect_members));
          end
          if ((queue_members & refused_valid) != '0) fail("copy both taken and refused");
          if (int'(queue_entry.cells) != seg.cells || int'(queue_class) != seg.traffic_class) begin
            fail($sformatf("segment %0d: %0d cells class %0d, expected %0d class %0d", head,
                           queue_entry.cells, queue_class, seg.cells, seg.traffic_class));
          end
          if (refused_valid != '0 &&
              (int'(refused_cells) != seg.cells || int'(refused_class) != seg.traffic_class)) begin
            fail($sformatf("segment %0d: refused %0d cells of class %0d", head, refused_cells,
                           refused_class));
          end
          if (seg.order != input_done[seg.input_index]) begin
            fail($sformatf("input %0d: segment %0d of its order %0d out of turn, expected %0d",
                           seg.input_index, head, seg.order, input_done[seg.input_index]));
          end
          input_done[seg.input_index]++;
          replicated++;
          if (measuring) enqueue_cycles++;
          for (int out = 0; out < NUM_LINKS; out++) begin
            if (queue_members[out]) begin
              bit under;
              under = 1'b0;
              for (int age = 0; age < HISTORY; age++) under |= !over_threshold[age][out][queue_class];
              if (!under) begin
                fail($sformatf("output %0d took segment %0d of class %0d over its threshold", out,
                               head, queue_class));
              end
              out_q[out][queue_class].push_back(head);
              expected_copies[out]++;
            end
            if (refused_valid[out]) begin
              bit seen;
              seen = 1'b0;
              for (int age = 0; age < HISTORY; age++) seen |= at_threshold[age][out][queue_class];
              if (!seen) begin
                unjustified++;
                fail($sformatf("output %0d refused segment %0d of class %0d under its threshold",
                               out, head, queue_class));
              end
              refused_copies[out]++;
              refused_cell_count[out] += int'(refused_cells);
            end
          end
          if (queue_members != '0) begin
            if (int'(queue_entry.copies) != $countones(queue_members)) fail("copies count");
            copies_of[head] = $countones(queue_members);
            copy_cells[head] = seg.cells;
          end else begin
            walk_queue.push_back(head);
            walk_len.push_back(seg.cells);
          end
          segs.delete(head);
        end
      end

      // Walk: rows follow the head in order in this model, and one is freed
      // at the next edge when the walk is ready
      walk_ready = rng.chance(walk_ready_percent);
      if (walk_valid && walk_ready) begin
        if (walk_rows_left == 0) begin
          if (walk_queue.size() == 0) begin
            fail("walk with no segment to free");
          end else begin
            walk_row_next  = walk_queue.pop_front();
            walk_rows_left = walk_len.pop_front();
          end
        end
        if (int'(walk_ptr) != walk_row_next) begin
          fail($sformatf("walk frees row %0d, expected %0d", walk_ptr, walk_row_next));
        end
        row_used[walk_row_next] = 1'b0;
        walk_row_next = (walk_row_next + 1) % ROWS;
        walk_rows_left--;
        held_cells--;
        if (walk_rows_left == 0) walked_segments++;
      end

      // Outputs send one whole entry at a time, a cell per cycle, and
      // hand the entry's rows back with its last copy
      out_cell = '0;
      out_pop  = '0;
      for (int out = 0; out < NUM_LINKS; out++) begin
        out_class[out] = '0;
        if (!paused[out]) begin
          for (int class_index = NUM_CLASSES - 1; class_index >= 0; class_index--) begin
            if (out_cell[out] == 1'b0 && mc_nonempty[out][class_index] &&
                (out_left[out] == 0 || out_current[out] == class_index)) begin
              int head;
              head = int'(mc_head[out][class_index].head);
              if (out_q[out][class_index].size() == 0 || out_q[out][class_index][0] != head) begin
                fail($sformatf("output %0d class %0d: head %0d not expected", out, class_index,
                               head));
              end
              out_cell[out]  = 1'b1;
              out_class[out] = CLASS_WIDTH'(class_index);
              if (out_left[out] == 0) out_left[out] = int'(mc_head[out][class_index].cells);
              out_current[out] = class_index;
              out_left[out]--;
              if (out_left[out] == 0) begin
                out_pop[out] = 1'b1;
                void'(out_q[out][class_index].pop_front());
                delivered[out]++;
                copies_of[head]--;
                if (copies_of[head] == 0) begin
                  held_cells -= copy_cells[head];
                  for (int row = head; row < head + copy_cells[head]; row++) row_used[row] = 1'b0;
                  copies_of.delete(head);
                  copy_cells.delete(head);
                end
              end
            end
          end
        end
      end

      // Free rows for the thresholds, from the cells held, and the queues at
      // their threshold or full in this cycle
      free_cells = PE_CELLS - held_cells;
      for (int age = HISTORY - 1; age > 0; age--) begin
        at_threshold[age]   = at_threshold[age-1];
        over_threshold[age] = over_threshold[age-1];
      end
      for (int out = 0; out < NUM_LINKS; out++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          at_threshold[0][out][class_index] =
              int'(mc_cells[out][class_index]) >= (free_cells >> alpha_shift[class_index]) ||
              int'(mc_entries[out][class_index]) >= QUEUE_DEPTH - 1;
          over_threshold[0][out][class_index] =
              int'(mc_cells[out][class_index]) >= (free_cells >> alpha_shift[class_index]) ||
              int'(mc_entries[out][class_index]) >= QUEUE_DEPTH;
        end
      end

      // Inputs: admit a segment when the cap covers it, and commit its
      // cells in the input's phase slot, one per eight cycles
      opens = '0;
      commit_open = '0;
      commit_close = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        commit_input[lane] = '0;
        commit_group[lane] = '0;
        commit_seg[lane]   = '0;
        commit_whole[lane] = 1'b1;
      end
      for (int in_link = 0; in_link < NUM_LINKS; in_link++) begin
        int lane;
        lane = in_link / PHASES;
        for (int index = 0; index < admit_wait[in_link].size(); index++) begin
          admit_wait[in_link][index]--;
        end
        if (traffic_on && admit_wait[in_link].size() < 2) begin
          int len;
          len = int'(rng.range(min_len, max_len));
          if (held_cells + outstanding + len <= CAP && !lane_room[lane]) room_short++;
          if (held_cells + outstanding + len <= CAP && lane_room[lane]) begin
            outstanding += len;
            admitted++;
            admit_wait[in_link].push_back(ADMIT_DELAY);
            admit_len[in_link].push_back(len);
            opens[lane] = opens[lane] + 1'b1;
          end
        end
        if (int'(cycle % longint'(PHASES)) == in_link % PHASES) begin
          if (open_left[in_link] == 0 && admit_wait[in_link].size() > 0 &&
              admit_wait[in_link][0] <= 0) begin
            int len;
            int group;
            void'(admit_wait[in_link].pop_front());
            len = admit_len[in_link].pop_front();
            group = group_of_fanout(fanout);
            next_head = free_rows(len);
            open_head[in_link] = next_head;
            open_left[in_link] = len;
            segs[next_head] = '{
                input_index: in_link,
                order: input_order[in_link],
                cells: len,
                traffic_class: (fixed_class >= 0) ? fixed_class :
                    int'(rng.range(0, NUM_CLASSES - 1)),
                expect_members: members_of(group),
                closed: 1'b0
            };
            input_order[in_link]++;
            if (slow_output >= 0 && segs[next_head].expect_members[slow_output]) slow_segments++;
            commit_open[lane] = 1'b1;
            commit_group[lane] = GROUP_WIDTH'(group);
            next_head = (next_head + len) % ROWS;
          end
          if (open_left[in_link] != 0) begin
            int head;
            head = open_head[in_link];
            commit_input[lane] = OUTPUT_INDEX_WIDTH'(in_link);
            open_left[in_link]--;
            outstanding--;
            held_cells++;
            if (open_left[in_link] == 0) begin
              commit_close[lane] = 1'b1;
              commit_seg[lane] = '{
                  head: 12'(head),
                  cells: SEG_LEN_WIDTH'(segs[head].cells),
                  group: commit_group[lane],
                  traffic_class: CLASS_WIDTH'(segs[head].traffic_class)
              };
              segs[head].closed = 1'b1;
            end
          end
        end
      end
    end
  end

  assign walk_next = PTR_WIDTH'((int'(walk_ptr) + 1) % 4096);

  task automatic reset_counts();
    replicated = 0;
    admitted = 0;
    walked_segments = 0;
    enqueue_cycles = 0;
    room_short = 0;
    slow_segments = 0;
    for (int out = 0; out < NUM_LINKS; out++) begin
      delivered[out] = 0;
      refused_copies[out] = 0;
      refused_cell_count[out] = 0;
      expected_copies[out] = 0;
    end
  endtask

  // Wait until every admitted segment has left the replication and every
  // copy has been sent
  task automatic drain(string name);
    int limit;
    limit = 20000;
    traffic_on = 1'b0;
    while (limit > 0 && (segs.size() != 0 || held_cells != 0 || outstanding != 0 ||
                         walk_queue.size() != 0)) begin
      @(posedge clk);
      limit--;
    end
    repeat (20) @(posedge clk);
    if (segs.size() != 0 || held_cells != 0 || outstanding != 0) begin
      fail($sformatf("%s: %0d segments, %0d held cells and %0d outstanding left after the drain",
                     name, segs.size(), held_cells, outstanding));
    end
    if (room_short != 0) fail($sformatf("%s: %0d admissions found no room", name, room_short));
  endtask

  // Single-cell segments on every input at the cap, members at random
  task automatic scenario_single(int count);
    reset_counts();
    fanout = count;
    min_len = 1;
    max_len = 1;
    paused = '0;
    traffic_on = 1'b1;
    repeat (200) @(posedge clk);
    measuring = 1'b1;
    repeat (2000) @(posedge clk);
    measuring = 1'b0;
    drain($sformatf("fan-out %0d", count));
    $display("[%0d] fan-out %0d: %0d segments admitted, %0d replicated, %0d in 2000 cycles",
             cycle, count, admitted, replicated, enqueue_cycles);
    if (replicated != admitted) fail($sformatf("fan-out %0d: %0d of %0d segments replicated", count,
                                               replicated, admitted));
    // Above eight links the inputs offer more than one segment per cycle, so
    // replication must run at one per cycle
    if (enqueue_cycles < ((NUM_LINKS >= PHASES) ? 2000 : 2000 * NUM_LINKS / PHASES) * 97 / 100) begin
      fail($sformatf("fan-out %0d: %0d segments in 2000 cycles", count, enqueue_cycles));
    end
    for (int out = 0; out < NUM_LINKS; out++) begin
      if (refused_copies[out] != 0) begin
        fail($sformatf("fan-out %0d: output %0d refused %0d copies under its threshold", count,
                       out, refused_copies[out]));
      end
      if (delivered[out] != expected_copies[out]) begin
        fail($sformatf("fan-out %0d: output %0d sent %0d of %0d copies", count, out,
                       delivered[out], expected_copies[out]));
      end
    end
  endtask

  // One member held paused over its threshold: its copies are refused and
  // counted, every other member gets every copy, and segments whose only
  // member is the paused one have their rows freed by the walk
  task automatic scenario_paused();
    reset_counts();
    slow_output = NUM_LINKS - 1;
    paused = '0;
    paused[slow_output] = 1'b1;
    fixed_class = 2;
    alpha_shift = '0;
    // The other outputs, which send every cycle, stay under this threshold
    alpha_shift[2] = (NUM_LINKS >= 64) ? 3'd7 : 3'd2;
    fanout = 1;
    min_len = 4;
    max_len = 8;
    traffic_on = 1'b1;
    repeat (4000) @(posedge clk);
    traffic_on = 1'b0;
    // Let every admitted segment close and be replicated
    for (int wait_cycles = 0; wait_cycles < 5000 && (segs.size() != 0 || outstanding != 0);
         wait_cycles++) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    $display("[%0d] paused member: output %0d in %0d segments, took %0d copies, refused %0d (%0d cells)",
             cycle, slow_output, slow_segments, expected_copies[slow_output],
             refused_copies[slow_output], refused_cell_count[slow_output]);
    if (refused_copies[slow_output] == 0) fail("paused member: no copy refused");
    if (expected_copies[slow_output] > QUEUE_DEPTH) begin
      fail($sformatf("paused member: %0d copies queued past the queue", expected_copies[slow_output]));
    end
    if (expected_copies[slow_output] + refused_copies[slow_output] != slow_segments) begin
      fail($sformatf("paused member: %0d copies taken and %0d refused of %0d segments",
                     expected_copies[slow_output], refused_copies[slow_output], slow_segments));
    end
    for (int out = 0; out < NUM_LINKS; out++) begin
      if (out != slow_output && refused_copies[out] != 0) begin
        fail($sformatf("paused member: output %0d refused %0d copies", out, refused_copies[out]));
      end
    end
    // Let the paused output go, and everything must drain
    paused = '0;
    drain("paused member");
    for (int out = 0; out < NUM_LINKS; out++) begin
      if (delivered[out] != expected_copies[out]) begin
        fail($sformatf("paused member: output %0d sent %0d of %0d copies", out, delivered[out],
                       expected_copies[out]));
      end
    end
    $display("[%0d] paused member: %0d segments, %0d freed by the walk", cycle, replicated,
             walked_segments);
    if (walked_segments == 0) fail("paused member: no segment freed by the walk");
    if (replicated != admitted) fail("paused member: segments lost");
    if (replicated < 100) fail("paused member: too few segments");
    alpha_shift = '0;
    fixed_class = -1;
    slow_output = -1;
  endtask

  initial begin
    string test;
    rng = new(plusarg_seed(21));
    errors = 0;
    cycle = 0;
    next_head = 0;
    next_group = 0;
    held_cells = 0;
    outstanding = 0;
    traffic_on = 1'b0;
    measuring = 1'b0;
    lookup_ready_percent = 100;
    walk_ready_percent = 100;
    paused = '0;
    alpha_shift = '0;
    fixed_class = -1;
    slow_output = -1;
    free_cells = PE_CELLS;
    walk_ready = 1'b1;
    link_up = '1;
    for (int link = 0; link < NUM_LINKS; link++) begin
      input_order[link] = 0;
      input_done[link] = 0;
      open_left[link] = 0;
      open_head[link] = 0;
      out_left[link] = 0;
      out_current[link] = 0;
    end
    for (int fi = 0; fi < MAX_FI; fi++) begin
      route_table[fi] = '{valid: (fi < NUM_LINKS), out_link: LINK_ID_WIDTH'(fi % NUM_LINKS)};
    end
    opens = '0;
    commit_open = '0;
    commit_close = '0;
    commit_input = '0;
    commit_group = '0;
    commit_seg = '0;
    commit_whole = '1;
    out_cell = '0;
    out_pop = '0;
    out_class = '0;
    if (!$value$plusargs("test=%s", test)) test = "all";
    $display("ats_pe_replicate_tb: %0d links, %0d lanes, %0d segments per lane, test %s",
             NUM_LINKS, LANES, LANE_SEGMENTS, test);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    // Wait for the store sweep after reset
    while (lane_room != '1) @(posedge clk);
    $display("[%0d] store sweep done", cycle);

    if (test == "all" || test == "fanout") begin
      scenario_single(1);
      scenario_single(2);
      if (NUM_LINKS >= 8) scenario_single(8);
      scenario_single(NUM_LINKS);
    end
    if (test == "all" || test == "paused") scenario_paused();

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "cycle watchdog at %0d cycles", MAX_CYCLES);
  end

endmodule
/* verilator lint_on BLKSEQ */
