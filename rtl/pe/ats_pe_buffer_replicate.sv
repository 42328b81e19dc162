// PE multicast replication engine

module ats_pe_buffer_replicate
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int LANES = 1,
    parameter int PTR_WIDTH = 8,
    parameter int QUEUE_DEPTH = 4,
    parameter int ENTRY_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1),
    parameter int PENDING_DEPTH = 16,
    parameter int OUTPUT_INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1
) (
    input logic clk,
    input logic rst_n,
    // closed segments from the write side, per lane
    input logic [LANES-1:0] commit_repl_valid,
    input pe_mcast_seg_t [LANES-1:0] commit_repl_seg,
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
  localparam int SEG_WIDTH = $bits(pe_mcast_seg_t);

  typedef enum logic [1:0] {
    ENGINE_IDLE    = 2'd0,
    ENGINE_ENQUEUE = 2'd1,
    ENGINE_WALK    = 2'd2
  } engine_state_e;

  // Lane queues of closed segments
  logic [LANES-1:0] lane_valid;
  pe_mcast_seg_t [LANES-1:0] lane_seg;
  logic [LANES-1:0] lane_pop;
  logic [LANES-1:0] lane_gnt;
  logic [LANE_INDEX_WIDTH-1:0] lane_index;
  logic lane_any;

  // Lookup stage, response stage and engine
  logic look_valid_q;
  pe_mcast_seg_t look_seg_q;
  logic rsp_wait_q;
  pe_mcast_seg_t rsp_seg_q;
  logic look_take;
  logic look_fill;
  logic engine_last;
  logic engine_ready;

  logic [NUM_LINKS-1:0] member_out;
  logic [NUM_LINKS-1:0] refused;
  logic [NUM_LINKS-1:0] members;
  logic [PE_COPIES_WIDTH-1:0] copies;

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

  // One queue per lane. An input opens a segment only while its lane's
  // queue has room for a segment of every input of the lane, so a close
  // always finds a place.
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    logic [PENDING_COUNT_WIDTH-1:0] count;
    // Room is given by the count, so the ready is only watched by the checker
    /* verilator lint_off UNUSEDSIGNAL */
    logic in_ready;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SEG_WIDTH-1:0] out_data;

    ats_fifo_flop #(
        .WIDTH(SEG_WIDTH),
        .DEPTH(PENDING_DEPTH)
    ) u_pending (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (commit_repl_valid[lane]),
        .in_ready (in_ready),
        .in_data  (commit_repl_seg[lane]),
        .out_valid(lane_valid[lane]),
        .out_ready(lane_pop[lane]),
        .out_data (out_data),
        .count    (count)
    );

    assign lane_seg[lane] = pe_mcast_seg_t'(out_data);
    assign repl_lane_room[lane] = (count <= PENDING_COUNT_WIDTH'(PENDING_DEPTH - PER_LANE));
  end

  ats_arb_rr #(
      .N(LANES)
  ) u_lane_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (lane_valid),
      .advance  (look_fill),
      .gnt      (lane_gnt),
      .gnt_index(lane_index),
      .gnt_valid(lane_any)
  );

  assign look_fill = lane_any && (!look_valid_q || look_take);
  assign lane_pop = look_fill ? lane_gnt : '0;

  // Look the group up once the engine can take the answer in the next cycle
  assign engine_last = (state_q == ENGINE_IDLE) ||
      (state_q == ENGINE_ENQUEUE && remaining_q == first_member);
  assign engine_ready = engine_last && !rsp_wait_q;
  assign repl_table_lookup_valid = look_valid_q && engine_ready;
  assign repl_table_lookup_group = look_seg_q.group;
  assign look_take = repl_table_lookup_valid && table_repl_lookup_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
      look_seg_q <= '0;
      rsp_wait_q <= 1'b0;
      rsp_seg_q <= '0;
    end else begin
      if (look_fill || look_take) look_valid_q <= look_fill;
      if (look_fill) look_seg_q <= lane_seg[lane_index];
      if (look_take || rsp_wait_q) rsp_wait_q <= look_take;
      if (look_take) rsp_seg_q <= look_seg_q;
    end
  end

  // Members: the FIs of the group mapped to their output links, on links
  // that are UP. A copy is refused when its queue is at its threshold or
  // has no room for another entry.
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
    for (int out = 0; out < NUM_LINKS; out++) begin
      refused[out] = member_out[out] &&
          (queue_repl_mc_over[out][rsp_seg_q.traffic_class] ||
           queue_repl_mc_entries[out][rsp_seg_q.traffic_class] ==
           ENTRY_COUNT_WIDTH'(QUEUE_DEPTH));
    end
    members = member_out & ~refused;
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
      if (table_repl_lookup_rsp_valid && rsp_wait_q) begin
        seg_q <= rsp_seg_q;
        remaining_q <= members;
        copies_q <= copies;
        walk_ptr_q <= rsp_seg_q.head[PTR_WIDTH-1:0];
        walk_left_q <= rsp_seg_q.cells;
        state_q <= (members != '0) ? ENGINE_ENQUEUE : ENGINE_WALK;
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

  // Refusals, one cycle after the answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= '0;
      refused_class_q <= '0;
      refused_cells_q <= '0;
    end else begin
      if (table_repl_lookup_rsp_valid && rsp_wait_q) begin
        refused_q <= refused;
        refused_class_q <= rsp_seg_q.traffic_class;
        refused_cells_q <= rsp_seg_q.cells;
      end else if (refused_q != '0) begin
        refused_q <= '0;
      end
    end
  end

  assign repl_refused_valid = refused_q;
  assign repl_refused_class = refused_class_q;
  assign repl_refused_cells = refused_cells_q;

endmodule
