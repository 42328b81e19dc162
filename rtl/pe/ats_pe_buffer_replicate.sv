// PE multicast replication

module ats_pe_buffer_replicate
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int LANES = 1,
    parameter int PTR_WIDTH = 8,
    parameter int QUEUE_DEPTH = 4,
    parameter int ENTRY_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1),
    parameter int LANE_SEGMENTS = 136,
    parameter int OPENS_WIDTH = 4,
    parameter int OUTPUT_INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1
) (
    input logic clk,
    input logic rst_n,
    // segments admitted by the inputs, and opened and closed by the write
    // side, per lane
    input logic [LANES-1:0][OPENS_WIDTH-1:0] ingress_repl_opens,
    input logic [LANES-1:0] commit_repl_open,
    input logic [LANES-1:0][OUTPUT_INDEX_WIDTH-1:0] commit_repl_input,
    input logic [LANES-1:0][GROUP_WIDTH-1:0] commit_repl_group,
    input logic [LANES-1:0] commit_repl_valid,
    input pe_mcast_seg_t [LANES-1:0] commit_repl_seg,
    input logic [LANES-1:0] commit_repl_whole,
    output logic [LANES-1:0] repl_lane_room,
    // group table lookups
    output logic repl_table_lookup_valid,
    output logic [GROUP_WIDTH-1:0] repl_table_lookup_group,
    input logic table_repl_lookup_ready,
    input logic table_repl_lookup_rsp_valid,
    input logic [MAX_FI-1:0] table_repl_lookup_mask,
    // routes, output link state and queue state
    input pe_route_t [MAX_FI-1:0] route_repl_table,
    input logic [NUM_LINKS-1:0] link_repl_up,
    input logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] queue_repl_mc_over,
    input logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][ENTRY_COUNT_WIDTH-1:0] queue_repl_mc_entries,
    // one segment entry onto the multicast queue of every member, per cycle
    output logic [NUM_LINKS-1:0] repl_queue_members,
    output logic [CLASS_WIDTH-1:0] repl_queue_class,
    output pe_mcast_entry_t repl_queue_entry,
    // copies refused at a threshold
    output logic [NUM_LINKS-1:0] repl_refused_valid,
    output logic [CLASS_WIDTH-1:0] repl_refused_class,
    output logic [SEG_LEN_WIDTH-1:0] repl_refused_cells,
    // rows of a segment that no output takes, freed one per cycle
    output logic repl_walk_valid,
    output logic [PTR_WIDTH-1:0] repl_walk_ptr,
    input logic [PTR_WIDTH-1:0] walk_repl_next,
    input logic walk_repl_ready
);

  localparam int LANE_INDEX_WIDTH = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int USED_WIDTH = $clog2(LANE_SEGMENTS + 1);
  localparam int TAG_WIDTH = $clog2(LANE_SEGMENTS);
  localparam logic [TAG_WIDTH-1:0] LAST_TAG = TAG_WIDTH'(LANE_SEGMENTS - 1);
  localparam int BANK_DEPTH = LANE_SEGMENTS / 2;
  localparam int BANK_WIDTH = $clog2(BANK_DEPTH);
  localparam logic [BANK_WIDTH-1:0] LAST_BANK_INDEX = BANK_WIDTH'(BANK_DEPTH - 1);
  localparam int PER_LANE = (NUM_LINKS < 8) ? NUM_LINKS : 8;
  localparam int SEG_ENTRY_WIDTH = PTR_WIDTH + SEG_LEN_WIDTH + CLASS_WIDTH + 2;
  localparam int WALK_DEPTH = 4;
  localparam int WALK_WIDTH = PTR_WIDTH + SEG_LEN_WIDTH;
  localparam int WALK_COUNT_WIDTH = $clog2(WALK_DEPTH + 1);

  // Store entry of a closed segment. The lap bit tells an entry closed in
  // the ring's present pass from one left by the pass before.
  typedef struct packed {
    logic                     lap;
    logic [PTR_WIDTH-1:0]     head;
    logic [SEG_LEN_WIDTH-1:0] cells;
    logic [CLASS_WIDTH-1:0]   traffic_class;
    logic                     whole;
  } seg_entry_t;

  // Admission counts and the ring of every lane. A segment takes the next
  // tag of its lane when its first cell commits and gives it back when it
  // leaves the ring, so tags are given back in the order they were taken.
  logic [LANES-1:0][USED_WIDTH-1:0] admitted_q;
  logic [LANES-1:0][USED_WIDTH-1:0] opened_q;
  logic [LANES-1:0][USED_WIDTH-1:0] answered_q;
  logic [LANES-1:0][USED_WIDTH-1:0] popped_q;
  logic [LANES-1:0][USED_WIDTH-1:0] used;
  // The ring count is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0][USED_WIDTH-1:0] ring_count;
  logic [LANES-1:0][USED_WIDTH-1:0] unpopped_answers;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0][TAG_WIDTH-1:0] open_ptr_q;
  logic [LANES-1:0][TAG_WIDTH-1:0] answer_ptr_q;
  logic [LANES-1:0][TAG_WIDTH-1:0] head_ptr_q;
  logic [LANES-1:0] open_lap_q;
  logic [LANES-1:0] head_lap_q;
  logic [TAG_WIDTH-1:0] open_tag_q[NUM_LINKS];
  logic [NUM_LINKS-1:0] open_tag_lap_q;
  logic [LANES-1:0] answer_written_q;
  logic [LANES-1:0][TAG_WIDTH-1:0] head_next;
  logic [LANES-1:0][BANK_WIDTH-1:0] even_read_q;
  logic [LANES-1:0][BANK_WIDTH-1:0] odd_read_q;
  logic [LANES-1:0] head_odd_q;
  logic [LANES-1:0][BANK_WIDTH-1:0] even_read_next;
  logic [LANES-1:0][BANK_WIDTH-1:0] odd_read_next;
  logic [LANES-1:0][TAG_WIDTH-1:0] close_tag;
  seg_entry_t [LANES-1:0] close_entry;
  logic [LANES-1:0] seg_write;
  logic [LANES-1:0][TAG_WIDTH-1:0] seg_write_tag;
  seg_entry_t [LANES-1:0] seg_write_entry;
  logic [LANES-1:0] head_ready;
  logic sweep_active_q;
  logic [BANK_WIDTH-1:0] sweep_index_q;

  // Lookups
  logic [LANES-1:0] lookup_valid;
  logic [LANES-1:0][GROUP_WIDTH-1:0] lookup_group;
  logic [LANES-1:0] lookup_pop;
  logic [LANES-1:0] lookup_gnt;
  // Room of the lookup queues is kept by the admission count
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] lookup_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANE_INDEX_WIDTH-1:0] lookup_lane;
  logic lookup_any;
  logic look_fill;
  logic look_take;
  logic look_valid_q;
  logic [LANE_INDEX_WIDTH-1:0] look_lane_q;
  logic [GROUP_WIDTH-1:0] look_group_q;
  logic rsp_wait_q;
  logic [LANE_INDEX_WIDTH-1:0] rsp_lane_q;
  logic rsp_take;
  logic answer_valid_q;
  logic [LANE_INDEX_WIDTH-1:0] answer_lane_q;
  logic [MAX_FI-1:0] answer_mask_q;
  logic [NUM_LINKS-1:0] answer_members;

  // Replication pipeline: pop, threshold compare, enqueue
  logic [LANES-1:0] pop_gnt;
  logic [LANES-1:0] pop;
  logic [LANE_INDEX_WIDTH-1:0] pop_lane;
  logic pop_any;
  logic pop_room;
  seg_entry_t [LANES-1:0] even_seg;
  seg_entry_t [LANES-1:0] odd_seg;
  logic [LANES-1:0] head_lap_ok;
  logic [LANES-1:0][NUM_LINKS-1:0] even_members;
  logic [LANES-1:0][NUM_LINKS-1:0] odd_members;
  logic read_valid_q;
  logic [LANE_INDEX_WIDTH-1:0] read_lane_q;
  // The lap bit is used up at the pop
  /* verilator lint_off UNUSEDSIGNAL */
  seg_entry_t read_seg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_LINKS-1:0] read_members;
  logic read_odd_q;
  logic compare_valid_q;
  // The lap bit is used up at the pop
  /* verilator lint_off UNUSEDSIGNAL */
  seg_entry_t compare_seg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_LINKS-1:0] compare_members_q;
  logic [NUM_LINKS-1:0] compare_refused;
  logic [NUM_LINKS-1:0] compare_keep;
  logic [PE_COPIES_WIDTH-1:0] compare_copies;
  logic enqueue_valid_q;
  // The lap and whole bits are used up before the enqueue
  /* verilator lint_off UNUSEDSIGNAL */
  seg_entry_t enqueue_seg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_LINKS-1:0] enqueue_keep_q;
  logic [NUM_LINKS-1:0] enqueue_refused_q;
  logic [PE_COPIES_WIDTH-1:0] enqueue_copies_q;

  // Walk of the rows of segments that no output takes
  logic walk_push;
  // The pipeline credit keeps the walk queue from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  logic walk_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic walk_out_valid;
  logic walk_pop;
  logic [WALK_WIDTH-1:0] walk_out_data;
  logic [WALK_COUNT_WIDTH-1:0] walk_count;
  logic walk_active_q;
  logic [PTR_WIDTH-1:0] walk_ptr_q;
  logic [SEG_LEN_WIDTH-1:0] walk_left_q;

  // Tag of each closing segment. A segment of one cell opens and closes in
  // the same commit.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      close_tag[lane] = commit_repl_open[lane] ? open_ptr_q[lane] :
          open_tag_q[commit_repl_input[lane]];
      close_entry[lane] = '{
          lap: commit_repl_open[lane] ? open_lap_q[lane] : open_tag_lap_q[commit_repl_input[lane]],
          head: commit_repl_seg[lane].head[PTR_WIDTH-1:0],
          cells: commit_repl_seg[lane].cells,
          traffic_class: commit_repl_seg[lane].traffic_class,
          whole: commit_repl_whole[lane]
      };
      seg_write[lane] = sweep_active_q || commit_repl_valid[lane];
      seg_write_tag[lane] = sweep_active_q ? {sweep_index_q, 1'b0} : close_tag[lane];
      seg_write_entry[lane] = sweep_active_q ? '{lap: 1'b1, default: '0} : close_entry[lane];
      head_next[lane] = (head_ptr_q[lane] == LAST_TAG) ? '0 : head_ptr_q[lane] + 1'b1;
    end
  end

  // Each bank reads the first tag of its parity from the oldest on. Either
  // the oldest tag or the one after it is the oldest in the next cycle, so
  // the read address never waits for this cycle's choice. The addresses and
  // the parity are registers of their own, apart from the oldest tag, to
  // keep the RAM pins off its fan-out.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [BANK_WIDTH-1:0] index;
      index = head_next[lane][TAG_WIDTH-1:1];
      odd_read_next[lane] = index;
      even_read_next[lane] = index;
      if (head_next[lane][0]) begin
        even_read_next[lane] = (index == LAST_BANK_INDEX) ? '0 : index + 1'b1;
      end
      head_lap_ok[lane] = head_odd_q[lane] ? (odd_seg[lane].lap == head_lap_q[lane]) :
          (even_seg[lane].lap == head_lap_q[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_read_q <= '0;
      odd_read_q  <= '0;
      head_odd_q  <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (pop[lane]) begin
          even_read_q[lane] <= even_read_next[lane];
          odd_read_q[lane]  <= odd_read_next[lane];
          head_odd_q[lane]  <= head_next[lane][0];
        end
      end
    end
  end

  // Write the lap bit of every store entry after reset, as the opposite of
  // the first pass, because the closed state of a tag is read from the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else begin
      if (sweep_active_q) begin
        sweep_index_q <= sweep_index_q + 1'b1;
        if (sweep_index_q == LAST_BANK_INDEX) sweep_active_q <= 1'b0;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    // The ring count covers the lookup queue too
    /* verilator lint_off UNUSEDSIGNAL */
    logic [USED_WIDTH-1:0] lookup_count;
    /* verilator lint_on UNUSEDSIGNAL */

    // Groups in the order first cells commit
    ats_fifo_ram #(
        .WIDTH(GROUP_WIDTH),
        .DEPTH(LANE_SEGMENTS)
    ) u_lookup (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (commit_repl_open[lane]),
        .in_ready (lookup_room[lane]),
        .in_data  (commit_repl_group[lane]),
        .out_valid(lookup_valid[lane]),
        .out_ready(lookup_pop[lane]),
        .out_data (lookup_group[lane]),
        .count    (lookup_count)
    );

    // Closed segments by tag, even and odd tags in two banks
    ats_ram_1r1w #(
        .DATA_WIDTH(SEG_ENTRY_WIDTH),
        .DEPTH     (BANK_DEPTH)
    ) u_even (
        .clk    (clk),
        .rd_en  (1'b1),
        .rd_addr(even_read_q[lane]),
        .rd_data(even_seg[lane]),
        .wr_en  (seg_write[lane] && (sweep_active_q || !seg_write_tag[lane][0])),
        .wr_addr(seg_write_tag[lane][TAG_WIDTH-1:1]),
        .wr_data(seg_write_entry[lane])
    );

    ats_ram_1r1w #(
        .DATA_WIDTH(SEG_ENTRY_WIDTH),
        .DEPTH     (BANK_DEPTH)
    ) u_odd (
        .clk    (clk),
        .rd_en  (1'b1),
        .rd_addr(odd_read_q[lane]),
        .rd_data(odd_seg[lane]),
        .wr_en  (seg_write[lane] && (sweep_active_q || seg_write_tag[lane][0])),
        .wr_addr(seg_write_tag[lane][TAG_WIDTH-1:1]),
        .wr_data(seg_write_entry[lane])
    );

    // Members by tag, in the same two banks, written in tag order as the
    // lookups are answered
    ats_ram_1r1w #(
        .DATA_WIDTH(NUM_LINKS),
        .DEPTH     (BANK_DEPTH)
    ) u_even_members (
        .clk    (clk),
        .rd_en  (1'b1),
        .rd_addr(even_read_q[lane]),
        .rd_data(even_members[lane]),
        .wr_en  (answer_valid_q && int'(answer_lane_q) == lane && !answer_ptr_q[lane][0]),
        .wr_addr(answer_ptr_q[lane][TAG_WIDTH-1:1]),
        .wr_data(answer_members)
    );

    ats_ram_1r1w #(
        .DATA_WIDTH(NUM_LINKS),
        .DEPTH     (BANK_DEPTH)
    ) u_odd_members (
        .clk    (clk),
        .rd_en  (1'b1),
        .rd_addr(odd_read_q[lane]),
        .rd_data(odd_members[lane]),
        .wr_en  (answer_valid_q && int'(answer_lane_q) == lane && answer_ptr_q[lane][0]),
        .wr_addr(answer_ptr_q[lane][TAG_WIDTH-1:1]),
        .wr_data(answer_members)
    );

    // A segment leaves the ring in tag order once it has closed and its
    // lookup has been answered. A RAM write is read back two cycles later,
    // so an answer counts from then on, and a close is seen then.
    assign head_ready[lane] = (answered_q[lane] != popped_q[lane]) && head_lap_ok[lane];
    assign repl_lane_room[lane] = !sweep_active_q &&
        (used[lane] <= USED_WIDTH'(LANE_SEGMENTS - PER_LANE));
  end

  // Count segments from their admission at the input, which can come 20
  // cycles before their first cell commits, until they leave the ring. Each
  // event has a running total of its own, and the counts are differences of
  // the totals, so a pop only enables one incrementer and stays off the
  // adders.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_q <= '0;
      opened_q   <= '0;
      answered_q <= '0;
      popped_q   <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (ingress_repl_opens[lane] != '0) begin
          admitted_q[lane] <= admitted_q[lane] + USED_WIDTH'(ingress_repl_opens[lane]);
        end
        if (commit_repl_open[lane]) opened_q[lane] <= opened_q[lane] + 1'b1;
        if (answer_written_q[lane]) answered_q[lane] <= answered_q[lane] + 1'b1;
        if (pop[lane]) popped_q[lane] <= popped_q[lane] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      used[lane] = admitted_q[lane] - popped_q[lane];
      ring_count[lane] = opened_q[lane] - popped_q[lane];
      unpopped_answers[lane] = answered_q[lane] - popped_q[lane];
    end
  end

  // Ring pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_written_q <= '0;
      open_ptr_q <= '0;
      answer_ptr_q <= '0;
      head_ptr_q <= '0;
      open_lap_q <= '0;
      head_lap_q <= '0;
      open_tag_lap_q <= '0;
      for (int input_index = 0; input_index < NUM_LINKS; input_index++) begin
        open_tag_q[input_index] <= '0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic answer;
        answer = answer_valid_q && int'(answer_lane_q) == lane;
        if (commit_repl_open[lane]) begin
          open_ptr_q[lane] <= (open_ptr_q[lane] == LAST_TAG) ? '0 : open_ptr_q[lane] + 1'b1;
          if (open_ptr_q[lane] == LAST_TAG) open_lap_q[lane] <= !open_lap_q[lane];
          open_tag_q[commit_repl_input[lane]] <= open_ptr_q[lane];
          open_tag_lap_q[commit_repl_input[lane]] <= open_lap_q[lane];
        end
        if (answer) begin
          answer_ptr_q[lane] <= (answer_ptr_q[lane] == LAST_TAG) ? '0 : answer_ptr_q[lane] + 1'b1;
        end
        if (answer || answer_written_q[lane]) answer_written_q[lane] <= answer;
        if (pop[lane]) begin
          head_ptr_q[lane] <= head_next[lane];
          if (head_ptr_q[lane] == LAST_TAG) head_lap_q[lane] <= !head_lap_q[lane];
        end
      end
    end
  end

  // Lookups, lanes in turn, one per cycle
  ats_arb_rr #(
      .N(LANES)
  ) u_lookup_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (lookup_valid),
      .advance  (look_fill),
      .gnt      (lookup_gnt),
      .gnt_index(lookup_lane),
      .gnt_valid(lookup_any)
  );

  assign look_fill = lookup_any && (!look_valid_q || look_take);
  assign lookup_pop = look_fill ? lookup_gnt : '0;
  assign look_take = look_valid_q && table_repl_lookup_ready;
  assign rsp_take = table_repl_lookup_rsp_valid && rsp_wait_q;
  assign repl_table_lookup_valid = look_valid_q;
  assign repl_table_lookup_group = look_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
      look_lane_q <= '0;
      look_group_q <= '0;
      rsp_wait_q <= 1'b0;
      rsp_lane_q <= '0;
      answer_valid_q <= 1'b0;
      answer_lane_q <= '0;
      answer_mask_q <= '0;
    end else begin
      if (look_fill || look_take) look_valid_q <= look_fill;
      if (look_fill) begin
        look_lane_q  <= lookup_lane;
        look_group_q <= lookup_group[lookup_lane];
      end
      if (look_take || rsp_wait_q) rsp_wait_q <= look_take;
      if (look_take) rsp_lane_q <= look_lane_q;
      if (rsp_take || answer_valid_q) answer_valid_q <= rsp_take;
      if (rsp_take) begin
        answer_lane_q <= rsp_lane_q;
        answer_mask_q <= table_repl_lookup_mask;
      end
    end
  end

  // Members: the FIs of the group mapped to their output links, on links
  // that are UP when the answer is written
  always_comb begin
    answer_members = '0;
    for (int fi = 0; fi < MAX_FI; fi++) begin
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (answer_mask_q[fi] && route_repl_table[fi].valid &&
            int'(route_repl_table[fi].out_link) == out) begin
          answer_members[out] = 1'b1;
        end
      end
    end
    answer_members = answer_members & link_repl_up;
  end

  // Take one segment per cycle from the lanes in turn, while the walk has
  // room for every segment in the pipeline
  assign pop_room = (int'(walk_count) + int'(read_valid_q) + int'(compare_valid_q) +
                     int'(enqueue_valid_q)) < WALK_DEPTH;

  ats_arb_rr #(
      .N(LANES)
  ) u_pop_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (head_ready & {LANES{pop_room}}),
      .advance  (pop_any),
      .gnt      (pop_gnt),
      .gnt_index(pop_lane),
      .gnt_valid(pop_any)
  );

  assign pop = pop_gnt;

  // The banks go on reading the chosen tag in the cycle after the choice,
  // because their addresses move only at its end, so the chosen entry is
  // taken from them then, by registered lane and parity.
  assign read_seg = read_odd_q ? odd_seg[read_lane_q] : even_seg[read_lane_q];
  assign read_members = read_odd_q ? odd_members[read_lane_q] : even_members[read_lane_q];

  // The chosen segment and its members on links still UP. A segment that
  // never completed, or has no cell, goes to no output.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_lane_q <= '0;
      read_odd_q <= 1'b0;
      compare_valid_q <= 1'b0;
      compare_seg_q <= '0;
      compare_members_q <= '0;
    end else begin
      if (pop_any || read_valid_q) read_valid_q <= pop_any;
      if (pop_any) begin
        read_lane_q <= pop_lane;
        read_odd_q  <= head_odd_q[pop_lane];
      end
      if (read_valid_q || compare_valid_q) compare_valid_q <= read_valid_q;
      if (read_valid_q) begin
        compare_seg_q <= read_seg;
        compare_members_q <= (read_seg.whole && read_seg.cells != '0) ?
            (read_members & link_repl_up) : '0;
      end
    end
  end

  // Thresholds. A member is refused when its queue of the class is at its
  // threshold, or is full counting the entry made in this cycle.
  always_comb begin
    for (int out = 0; out < NUM_LINKS; out++) begin
      logic [ENTRY_COUNT_WIDTH-1:0] entries;
      logic same;
      logic full;
      entries = queue_repl_mc_entries[out][compare_seg_q.traffic_class];
      same = enqueue_keep_q[out] && (enqueue_seg_q.traffic_class == compare_seg_q.traffic_class);
      full = (entries == ENTRY_COUNT_WIDTH'(QUEUE_DEPTH)) ||
          (same && entries == ENTRY_COUNT_WIDTH'(QUEUE_DEPTH - 1));
      compare_refused[out] = compare_members_q[out] &&
          (queue_repl_mc_over[out][compare_seg_q.traffic_class] || full);
    end
    compare_keep   = compare_members_q & ~compare_refused;
    compare_copies = '0;
    for (int out = 0; out < NUM_LINKS; out++) begin
      compare_copies = compare_copies + PE_COPIES_WIDTH'(compare_keep[out]);
    end
  end

  // Enqueue on every member left, and count the refused copies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enqueue_valid_q <= 1'b0;
      enqueue_seg_q <= '0;
      enqueue_keep_q <= '0;
      enqueue_refused_q <= '0;
      enqueue_copies_q <= '0;
    end else begin
      if (compare_valid_q || enqueue_valid_q) begin
        enqueue_valid_q   <= compare_valid_q;
        enqueue_keep_q    <= compare_valid_q ? compare_keep : '0;
        enqueue_refused_q <= compare_valid_q ? compare_refused : '0;
      end
      if (compare_valid_q) begin
        enqueue_seg_q <= compare_seg_q;
        enqueue_copies_q <= compare_copies;
      end
    end
  end

  assign repl_queue_members = enqueue_keep_q;
  assign repl_queue_class = enqueue_seg_q.traffic_class;
  assign repl_queue_entry = '{
          head: 12'(enqueue_seg_q.head),
          cells: enqueue_seg_q.cells,
          copies: enqueue_copies_q
      };
  assign repl_refused_valid = enqueue_refused_q;
  assign repl_refused_class = enqueue_seg_q.traffic_class;
  assign repl_refused_cells = enqueue_seg_q.cells;

  // Segments that no output takes wait for the walk
  assign walk_push = enqueue_valid_q && (enqueue_keep_q == '0) && (enqueue_seg_q.cells != '0);

  ats_fifo_flop #(
      .WIDTH(WALK_WIDTH),
      .DEPTH(WALK_DEPTH)
  ) u_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_push),
      .in_ready (walk_in_ready),
      .in_data  ({enqueue_seg_q.head, enqueue_seg_q.cells}),
      .out_valid(walk_out_valid),
      .out_ready(walk_pop),
      .out_data (walk_out_data),
      .count    (walk_count)
  );

  // Free one row per cycle, following the segment's chain
  assign walk_pop = walk_out_valid && !walk_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_ptr_q <= '0;
      walk_left_q <= '0;
    end else begin
      if (walk_pop) begin
        walk_active_q <= 1'b1;
        walk_ptr_q <= walk_out_data[WALK_WIDTH-1-:PTR_WIDTH];
        walk_left_q <= walk_out_data[SEG_LEN_WIDTH-1:0];
      end else if (walk_active_q && walk_repl_ready) begin
        walk_ptr_q  <= walk_repl_next;
        walk_left_q <= walk_left_q - 1'b1;
        if (walk_left_q == SEG_LEN_WIDTH'(1)) walk_active_q <= 1'b0;
      end
    end
  end

  assign repl_walk_valid = walk_active_q;
  assign repl_walk_ptr   = walk_ptr_q;

endmodule
