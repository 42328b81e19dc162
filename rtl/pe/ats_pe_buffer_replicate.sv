// PE multicast replication engine

module ats_pe_buffer_replicate
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int LANES = 1,
    parameter int PTR_WIDTH = 8,
    parameter int QUEUE_DEPTH = 4,
    parameter int ENTRY_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1),
    parameter int PENDING_DEPTH = 24,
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
    // segment entries onto the multicast queues, one per cycle
    output logic repl_queue_valid,
    output logic [OUTPUT_INDEX_WIDTH-1:0] repl_queue_output,
    output logic [CLASS_WIDTH-1:0] repl_queue_class,
    output pe_mcast_entry_t repl_queue_entry,
    // copies refused at a threshold or a full queue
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
  localparam int PENDING_COUNT_WIDTH = $clog2(PENDING_DEPTH + 1);
  localparam int PER_LANE = (NUM_LINKS < 8) ? NUM_LINKS : 8;
  localparam int SLOTS = PENDING_DEPTH;
  localparam int SLOT_WIDTH = $clog2(SLOTS);
  localparam int SEG_WIDTH = $bits(pe_mcast_seg_t);
  localparam int CLOSE_WIDTH = SEG_WIDTH + 1 + SLOT_WIDTH;
  localparam int LOOKUP_WIDTH = GROUP_WIDTH + SLOT_WIDTH;

  typedef enum logic [1:0] {
    ENGINE_IDLE    = 2'd0,
    ENGINE_ENQUEUE = 2'd1,
    ENGINE_WALK    = 2'd2
  } engine_state_e;

  // Segments of each lane from admission to the engine
  logic [LANES-1:0][PENDING_COUNT_WIDTH-1:0] used_q;
  // Queue room at each push, for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] close_room;
  logic [LANES-1:0] lookup_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Segment slots of each lane: taken at the first cell, given back when
  // the segment leaves for the engine
  logic [LANES-1:0][SLOTS-1:0] slot_used_q;
  logic [LANES-1:0][SLOTS-1:0] slot_ready_q;
  logic [NUM_LINKS-1:0] slot_members_q[LANES][SLOTS];
  logic [NUM_LINKS-1:0] head_members;
  logic [SLOT_WIDTH-1:0] open_slot_q[NUM_LINKS];
  logic [LANES-1:0][SLOT_WIDTH-1:0] free_slot;
  logic [LANES-1:0][SLOT_WIDTH-1:0] close_slot;

  // Lookup queues, the lookup in the table and its answer
  logic [LANES-1:0] lookup_valid;
  logic [LANES-1:0][LOOKUP_WIDTH-1:0] lookup_data;
  logic [LANES-1:0] lookup_pop;
  logic [LANES-1:0] lookup_gnt;
  logic [LANE_INDEX_WIDTH-1:0] lookup_lane;
  logic lookup_any;
  logic look_valid_q;
  logic [LANE_INDEX_WIDTH-1:0] look_lane_q;
  logic [SLOT_WIDTH-1:0] look_slot_q;
  logic [GROUP_WIDTH-1:0] look_group_q;
  logic look_take;
  logic look_fill;
  logic rsp_wait_q;
  logic [LANE_INDEX_WIDTH-1:0] rsp_lane_q;
  logic [SLOT_WIDTH-1:0] rsp_slot_q;
  logic rsp_take;
  logic [NUM_LINKS-1:0] member_out;

  // Closed segments, the segment chosen for the engine and the engine
  logic [LANES-1:0] close_valid;
  logic [LANES-1:0][CLOSE_WIDTH-1:0] close_data;
  pe_mcast_seg_t [LANES-1:0] close_seg;
  logic [LANES-1:0] close_whole;
  logic [LANES-1:0][SLOT_WIDTH-1:0] close_head_slot;
  logic [LANES-1:0] close_ready;
  logic [LANES-1:0] close_pop;
  logic [LANES-1:0] close_gnt;
  logic [LANE_INDEX_WIDTH-1:0] close_lane;
  logic close_any;
  logic next_valid_q;
  pe_mcast_seg_t next_seg_q;
  logic next_whole_q;
  logic [NUM_LINKS-1:0] next_members_q;
  logic next_fill;
  logic next_take;
  logic engine_last;

  logic [NUM_LINKS-1:0] refused;
  logic [NUM_LINKS-1:0] members;
  logic [PE_COPIES_WIDTH-1:0] copies;
  logic next_cells;

  engine_state_e state_q;
  // The group was looked up before the segment reached the engine
  /* verilator lint_off UNUSEDSIGNAL */
  pe_mcast_seg_t seg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_LINKS-1:0] remaining_q;
  logic [PE_COPIES_WIDTH-1:0] copies_q;
  logic [PTR_WIDTH-1:0] walk_ptr_q;
  logic [SEG_LEN_WIDTH-1:0] walk_left_q;
  logic [NUM_LINKS-1:0] first_member;
  logic [OUTPUT_INDEX_WIDTH-1:0] first_index;

  logic [NUM_LINKS-1:0] refused_q;
  logic [CLASS_WIDTH-1:0] refused_class_q;
  logic [SEG_LEN_WIDTH-1:0] refused_cells_q;

  // Lowest free slot of each lane, and the slot a close names. A segment of
  // one cell opens and closes in the same commit.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      free_slot[lane] = '0;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (!slot_used_q[lane][slot]) free_slot[lane] = SLOT_WIDTH'(slot);
      end
      close_slot[lane] = commit_repl_open[lane] ? free_slot[lane] :
          open_slot_q[commit_repl_input[lane]];
    end
  end

  // One lookup queue and one queue of closed segments per lane. A segment
  // is counted from its admission at the input, which can come 20 cycles
  // before its close reaches the queue, until the engine takes it. An input
  // admits a segment only while the count leaves room for one segment of
  // every input of the lane in that cycle, so a close always finds a place
  // and a first cell always finds a slot.
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    // Room is given by the used count, so the counts and readies are only
    // watched by the checker
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PENDING_COUNT_WIDTH-1:0] count;
    logic [$clog2(SLOTS+1)-1:0] lookup_count;
    /* verilator lint_on UNUSEDSIGNAL */
    logic close_in_ready;
    logic lookup_in_ready;

    ats_fifo_flop #(
        .WIDTH(LOOKUP_WIDTH),
        .DEPTH(SLOTS)
    ) u_lookup (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (commit_repl_open[lane]),
        .in_ready (lookup_in_ready),
        .in_data  ({commit_repl_group[lane], free_slot[lane]}),
        .out_valid(lookup_valid[lane]),
        .out_ready(lookup_pop[lane]),
        .out_data (lookup_data[lane]),
        .count    (lookup_count)
    );

    ats_fifo_flop #(
        .WIDTH(CLOSE_WIDTH),
        .DEPTH(PENDING_DEPTH)
    ) u_pending (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (commit_repl_valid[lane]),
        .in_ready (close_in_ready),
        .in_data  ({commit_repl_seg[lane], commit_repl_whole[lane], close_slot[lane]}),
        .out_valid(close_valid[lane]),
        .out_ready(close_pop[lane]),
        .out_data (close_data[lane]),
        .count    (count)
    );

    assign close_room[lane] = close_in_ready;
    assign lookup_room[lane] = lookup_in_ready;
    assign close_seg[lane] = pe_mcast_seg_t'(close_data[lane][CLOSE_WIDTH-1-:SEG_WIDTH]);
    assign close_whole[lane] = close_data[lane][SLOT_WIDTH];
    assign close_head_slot[lane] = close_data[lane][SLOT_WIDTH-1:0];
    assign repl_lane_room[lane] = (used_q[lane] <= PENDING_COUNT_WIDTH'(PENDING_DEPTH - PER_LANE));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (ingress_repl_opens[lane] != '0 || close_pop[lane]) begin
          used_q[lane] <= used_q[lane] + PENDING_COUNT_WIDTH'(ingress_repl_opens[lane]) -
              PENDING_COUNT_WIDTH'(close_pop[lane]);
        end
      end
    end
  end

  // Slots and the open slot of every input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q  <= '0;
      slot_ready_q <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int slot = 0; slot < SLOTS; slot++) slot_members_q[lane][slot] <= '0;
      end
      for (int input_index = 0; input_index < NUM_LINKS; input_index++) begin
        open_slot_q[input_index] <= '0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          logic take;
          logic give;
          logic answer;
          take   = commit_repl_open[lane] && (int'(free_slot[lane]) == slot);
          give   = close_pop[lane] && (int'(close_head_slot[lane]) == slot);
          answer = rsp_take && (int'(rsp_lane_q) == lane) && (int'(rsp_slot_q) == slot);
          if (take || give) slot_used_q[lane][slot] <= take;
          if (take || answer) slot_ready_q[lane][slot] <= answer;
          if (answer) slot_members_q[lane][slot] <= member_out;
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (commit_repl_open[lane]) open_slot_q[commit_repl_input[lane]] <= free_slot[lane];
      end
    end
  end

  // Lookups in the order first cells commit, lanes in turn, one per cycle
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
  assign repl_table_lookup_valid = look_valid_q;
  assign repl_table_lookup_group = look_group_q;
  assign look_take = look_valid_q && table_repl_lookup_ready;
  assign rsp_take = table_repl_lookup_rsp_valid && rsp_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
      look_lane_q  <= '0;
      look_slot_q  <= '0;
      look_group_q <= '0;
      rsp_wait_q   <= 1'b0;
      rsp_lane_q   <= '0;
      rsp_slot_q   <= '0;
    end else begin
      if (look_fill || look_take) look_valid_q <= look_fill;
      if (look_fill) begin
        look_lane_q  <= lookup_lane;
        look_slot_q  <= lookup_data[lookup_lane][SLOT_WIDTH-1:0];
        look_group_q <= lookup_data[lookup_lane][LOOKUP_WIDTH-1-:GROUP_WIDTH];
      end
      if (look_take || rsp_wait_q) rsp_wait_q <= look_take;
      if (look_take) begin
        rsp_lane_q <= look_lane_q;
        rsp_slot_q <= look_slot_q;
      end
    end
  end

  // Members: the FIs of the group mapped to their output links, on links
  // that are UP when the answer comes
  always_comb begin
    member_out = '0;
    for (int fi = 0; fi < MAX_FI; fi++) begin
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (table_repl_lookup_mask[fi] && route_repl_table[fi].valid &&
            int'(route_repl_table[fi].out_link) == out) begin
          member_out[out] = 1'b1;
        end
      end
    end
    member_out = member_out & link_repl_up;
  end

  // A closed segment goes to the engine once its members are known. Its
  // slot is given back then, so a late answer never lands in a reused slot.
  // Read the slots by compare, because SLOTS need not be a power of two
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic head_ready;
      head_ready = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (close_head_slot[lane] == SLOT_WIDTH'(slot)) head_ready = slot_ready_q[lane][slot];
      end
      close_ready[lane] = close_valid[lane] && head_ready;
    end
  end

  always_comb begin
    head_members = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (close_head_slot[close_lane] == SLOT_WIDTH'(slot)) begin
        head_members = slot_members_q[close_lane][slot];
      end
    end
  end

  ats_arb_rr #(
      .N(LANES)
  ) u_close_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (close_ready),
      .advance  (next_fill),
      .gnt      (close_gnt),
      .gnt_index(close_lane),
      .gnt_valid(close_any)
  );

  assign engine_last = (state_q == ENGINE_IDLE) ||
      (state_q == ENGINE_ENQUEUE && remaining_q == first_member);
  assign next_take = next_valid_q && engine_last;
  assign next_fill = close_any && (!next_valid_q || next_take);
  assign close_pop = next_fill ? close_gnt : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_seg_q <= '0;
      next_whole_q <= 1'b0;
      next_members_q <= '0;
    end else begin
      if (next_fill || next_take) next_valid_q <= next_fill;
      if (next_fill) begin
        next_seg_q <= close_seg[close_lane];
        next_whole_q <= close_whole[close_lane];
        next_members_q <= head_members;
      end
    end
  end

  // A copy goes to a member whose link is still UP, and is refused when its
  // queue is at its threshold or has no room for another entry. A segment
  // that never completed, or has no cell, goes to no output.
  assign next_cells = (next_seg_q.cells != '0);

  always_comb begin
    for (int out = 0; out < NUM_LINKS; out++) begin
      logic full;
      logic last_entry;
      // The engine's own enqueue in this cycle is not counted yet
      last_entry = (state_q == ENGINE_ENQUEUE) && first_member[out] &&
          (seg_q.traffic_class == next_seg_q.traffic_class);
      full = (queue_repl_mc_entries[out][next_seg_q.traffic_class] ==
              ENTRY_COUNT_WIDTH'(QUEUE_DEPTH)) ||
          (last_entry && queue_repl_mc_entries[out][next_seg_q.traffic_class] ==
           ENTRY_COUNT_WIDTH'(QUEUE_DEPTH - 1));
      refused[out] = next_members_q[out] && link_repl_up[out] && next_whole_q && next_cells &&
          (queue_repl_mc_over[out][next_seg_q.traffic_class] || full);
    end
    members = (next_whole_q && next_cells) ? (next_members_q & link_repl_up & ~refused) : '0;
    copies  = '0;
    for (int out = 0; out < NUM_LINKS; out++) copies = copies + PE_COPIES_WIDTH'(members[out]);
  end

  // Lowest member left
  always_comb begin
    first_member = remaining_q & (~remaining_q + 1'b1);
    first_index  = '0;
    for (int out = 0; out < NUM_LINKS; out++) begin
      if (first_member[out]) first_index = OUTPUT_INDEX_WIDTH'(out);
    end
  end

  // Engine: one enqueue per cycle, or one row freed per cycle when no
  // output takes the segment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENGINE_IDLE;
      seg_q <= '0;
      remaining_q <= '0;
      copies_q <= '0;
      walk_ptr_q <= '0;
      walk_left_q <= '0;
    end else begin
      if (next_take) begin
        seg_q <= next_seg_q;
        remaining_q <= members;
        copies_q <= copies;
        walk_ptr_q <= next_seg_q.head[PTR_WIDTH-1:0];
        walk_left_q <= next_seg_q.cells;
        if (members != '0) state_q <= ENGINE_ENQUEUE;
        else if (next_cells) state_q <= ENGINE_WALK;
        else state_q <= ENGINE_IDLE;
      end else begin
        case (state_q)
          ENGINE_ENQUEUE: begin
            remaining_q <= remaining_q & ~first_member;
            if (remaining_q == first_member) state_q <= ENGINE_IDLE;
          end
          ENGINE_WALK: begin
            if (walk_repl_ready) begin
              walk_ptr_q  <= walk_repl_next;
              walk_left_q <= walk_left_q - 1'b1;
              if (walk_left_q == SEG_LEN_WIDTH'(1)) state_q <= ENGINE_IDLE;
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign repl_queue_valid = (state_q == ENGINE_ENQUEUE);
  assign repl_queue_output = first_index;
  assign repl_queue_class = seg_q.traffic_class;
  assign repl_queue_entry = '{head: seg_q.head, cells: seg_q.cells, copies: copies_q};
  assign repl_walk_valid = (state_q == ENGINE_WALK);
  assign repl_walk_ptr = walk_ptr_q;

  // Refusals, one cycle after the segment reaches the engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= '0;
      refused_class_q <= '0;
      refused_cells_q <= '0;
    end else begin
      if (next_take) begin
        refused_q <= refused;
        refused_class_q <= next_seg_q.traffic_class;
        refused_cells_q <= next_seg_q.cells;
      end else if (refused_q != '0) begin
        refused_q <= '0;
      end
    end
  end

  assign repl_refused_valid = refused_q;
  assign repl_refused_class = refused_class_q;
  assign repl_refused_cells = refused_cells_q;

endmodule
