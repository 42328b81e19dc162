// Credit scheduler grant check

module ats_fi_credit_sched_grant
  import ats_pkg::*;
  import ats_fi_credit_sched_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int NUM_FLOWS = NUM_FI * NUM_CLASSES,
    parameter int FLOW_WIDTH = $clog2(NUM_FLOWS)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // Only the credit limits of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fi_cfg_t                                                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                   enable,
    input  logic          [  NUM_PLANES-1:0]                       link_up,
    input  logic                                                   init_valid,
    input  logic          [  FLOW_WIDTH-1:0]                       init_flow,
    // pick from the selection, and cycles it must not be taken
    input  logic                                                   pick_valid,
    input  logic          [  FLOW_WIDTH-1:0]                       pick_flow,
    output logic                                                   pick_take,
    input  logic                                                   bubble,
    // flush of one flow, in place of a pick
    input  logic                                                   flush_op_valid,
    input  logic          [  FLOW_WIDTH-1:0]                       flush_op_flow,
    // selection state
    output logic          [  FLOW_WIDTH-1:0]                       check_flow,
    input  logic                                                   check_eligible,
    output logic                                                   decide_next_valid,
    output logic          [  FLOW_WIDTH-1:0]                       decide_next_flow,
    input  logic                                                   decide_fresh,
    output logic                                                   update_valid,
    output logic          [  FLOW_WIDTH-1:0]                       update_flow,
    output logic                                                   update_clear_pending,
    output logic                                                   update_clear_active,
    output logic                                                   update_clear_fresh,
    output logic                                                   update_set_active,
    output logic                                                   update_park,
    output logic                                                   update_granted,
    // holds on shared room, and wakes of parked flows
    output logic                                                   dest_hold_valid,
    output logic          [  FLOW_WIDTH-1:0]                       dest_hold_flow,
    output logic          [ NUM_CLASSES-1:0]                       class_hold_valid,
    output logic          [ NUM_CLASSES-1:0][      FLOW_WIDTH-1:0] class_hold_flow,
    output logic          [ NUM_CLASSES-1:0]                       class_wake,
    output logic                                                   limit_wake,
    // counts taken from the source
    output logic                                                   taken_rd_en,
    output logic          [  FLOW_WIDTH-1:0]                       taken_rd_flow,
    input  credit_taken_t                                          taken_rd_data,
    input  logic                                                   taken_wr_valid,
    input  logic          [  FLOW_WIDTH-1:0]                       taken_wr_flow,
    input  credit_taken_t                                          taken_wr_data,
    // credit ends
    output logic                                                   ended_rd_en,
    output logic          [  FLOW_WIDTH-1:0]                       ended_rd_flow,
    input  logic          [         CNT-1:0]                       ended_rd_data,
    input  logic                                                   ended_wr_valid,
    input  logic          [  FLOW_WIDTH-1:0]                       ended_wr_flow,
    input  logic          [         CNT-1:0]                       ended_wr_data,
    input  logic                                                   ended_next_valid,
    input  logic          [  FLOW_WIDTH-1:0]                       ended_next_flow,
    // source weight
    output logic                                                   weight_rd_en,
    input  logic          [WEIGHT_WIDTH-1:0]                       weight_rd_data,
    // credit given back
    input  logic                                                   return_valid,
    input  logic          [ CLASS_WIDTH-1:0]                       return_class,
    input  logic          [         CNT-1:0]                       return_amount,
    input  logic                                                   release_valid,
    input  logic          [ CLASS_WIDTH-1:0]                       release_class,
    input  logic          [ NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] egress_credit_occupancy,
    // new grant totals
    output logic                                                   grant_wr_valid,
    output logic          [  FLOW_WIDTH-1:0]                       grant_wr_flow,
    output logic          [         CNT-1:0]                       grant_wr_total,
    output logic                                                   grant_wr_flush,
    output logic                                                   count_underflow
);

  typedef enum logic [1:0] {
    OP_NONE  = 2'd0,
    OP_CHECK = 2'd1,
    OP_FLUSH = 2'd2
  } op_e;

  // Stage registers
  op_e p1_op_q;
  logic [FLOW_WIDTH-1:0] p1_flow_q;
  op_e p2_op_q;
  logic [FLOW_WIDTH-1:0] p2_flow_q;
  logic p2_grant_bypass_q;
  logic p2_taken_bypass_q;
  logic p2_ended_bypass_q;
  op_e p3_op_q;
  logic [FLOW_WIDTH-1:0] p3_flow_q;
  logic p3_dirty_q;
  logic [1:0] p3_ended_hits_q;
  logic [CNT-1:0] p3_grant_total_q;
  logic signed [DEFICIT_WIDTH-1:0] p3_deficit_q;
  logic signed [DEFICIT_WIDTH-1:0] p3_deficit_fresh_q;
  logic signed [DEFICIT_WIDTH-1:0] p3_req_left_q;
  logic signed [DEFICIT_WIDTH-1:0] p3_req_left_fresh_q;
  logic signed [DEFICIT_WIDTH-1:0] p3_end_left_q;
  logic signed [DEFICIT_WIDTH-1:0] p3_end_left_fresh_q;
  logic [CNT-1:0] p3_ended_q;
  logic [CNT-1:0] p3_ended_base_q;
  logic [CNT-1:0] p3_req_total_q;
  logic [CNT-1:0] p3_seg_end_q;
  logic p3_req_ahead_q;
  logic p3_end_ahead_q;
  logic [CNT-1:0] p3_req_amount_q;
  logic [CNT-1:0] p3_end_amount_q;
  logic signed [USED_WIDTH-1:0] p3_cap_room_q;
  logic [CNT-1:0] p3_outstanding_q;
  logic p3_static_ok;
  logic p3_held_off_q;
  logic p3_recent_holder_q;
  logic [CNT-1:0] p3_static_limit_q;
  logic [NUM_CLASSES-1:0] p3_class_hot_q;

  // Bypass of the last writes
  credit_grant_state_t grant_last_data_q;
  credit_taken_t taken_last_data_q;
  logic [CNT-1:0] ended_last_data_q;

  // Rooms, limits and holds
  logic [ROOM_WIDTH-1:0] pool_room;
  logic [ROOM_WIDTH-1:0] total_room;
  logic [NUM_CLASSES-1:0][ROOM_WIDTH-1:0] class_room;
  logic [NUM_CLASSES-1:0][CNT-1:0] static_limit;
  logic recent_holder_valid;
  logic [FLOW_WIDTH-1:0] recent_holder_flow;

  credit_grant_state_t grant_rd_data;
  credit_grant_state_t grant_wr_data;
  logic grant_ram_wr;
  logic [FLOW_WIDTH-1:0] grant_ram_wr_flow;
  logic p1_live;
  logic p1_kill;
  logic p1_grant_collides;
  logic p1_taken_collides;
  logic p1_ended_collides;

  // Stage 0: take the pick
  assign pick_take = enable && pick_valid && !bubble && !flush_op_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_op_q <= OP_NONE;
    end else begin
      p1_op_q <= flush_op_valid ? OP_FLUSH : (pick_take ? OP_CHECK : OP_NONE);
    end
  end

  always_ff @(posedge clk) begin
    if (flush_op_valid || pick_take) p1_flow_q <= flush_op_valid ? flush_op_flow : pick_flow;
  end

  // Stage 1: recheck the pick against current state and read the flow. A
  // pick of the flow one stage ahead is dropped and picked again later,
  // because its result is not known before the read.
  assign check_flow = p1_flow_q;
  assign p1_kill = (p1_op_q == OP_CHECK) &&
      (!check_eligible || (p2_op_q != OP_NONE && p2_flow_q == p1_flow_q));
  assign p1_live = (p1_op_q != OP_NONE) && !p1_kill;

  assign p1_grant_collides = grant_ram_wr && grant_ram_wr_flow == p1_flow_q;
  assign p1_taken_collides = taken_wr_valid && taken_wr_flow == p1_flow_q;
  assign p1_ended_collides = ended_wr_valid && ended_wr_flow == p1_flow_q;

  assign taken_rd_en = p1_live && !p1_taken_collides;
  assign taken_rd_flow = p1_flow_q;
  assign ended_rd_en = p1_live && !p1_ended_collides;
  assign ended_rd_flow = p1_flow_q;
  // Read the weight for a killed check too, because the kill comes late from
  // the eligible vector and a killed check never uses the weight
  assign weight_rd_en = p1_op_q != OP_NONE;

  // Stage 2 takes the word only in the cycle after its read
  ats_ram_1r1w #(
      .DATA_WIDTH($bits(credit_grant_state_t)),
      .DEPTH     (NUM_FLOWS),
      .HOLD_READ (1'b0)
  ) u_grant_state (
      .clk    (clk),
      .rd_en  (p1_live && !p1_grant_collides),
      .rd_addr(p1_flow_q),
      .rd_data(grant_rd_data),
      .wr_en  (grant_ram_wr),
      .wr_addr(grant_ram_wr_flow),
      .wr_data(grant_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_op_q <= OP_NONE;
    end else begin
      p2_op_q <= p1_live ? p1_op_q : OP_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_live) begin
      p2_flow_q         <= p1_flow_q;
      p2_grant_bypass_q <= p1_grant_collides;
      p2_taken_bypass_q <= p1_taken_collides;
      p2_ended_bypass_q <= p1_ended_collides;
    end
  end

  // Writes met at the read, kept for the stage after
  always_ff @(posedge clk) begin
    if (grant_ram_wr) grant_last_data_q <= grant_wr_data;
    if (taken_wr_valid) taken_last_data_q <= taken_wr_data;
    if (ended_wr_valid) ended_last_data_q <= ended_wr_data;
  end

  // Stage 2: amounts, outstanding credit and the deficit with a new quantum
  credit_grant_state_t                     p2_grant;
  // The copy carries the next sequence number too, which is not used here
  /* verilator lint_off UNUSEDSIGNAL */
  credit_taken_t                           p2_taken;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                [          CNT-1:0] p2_ended;
  logic                [          CNT-1:0] p2_outstanding;
  logic                [          CNT-1:0] p2_req_amount;
  logic                [          CNT-1:0] p2_end_amount;
  logic                                    p2_req_ahead;
  logic                                    p2_end_ahead;
  logic signed         [DEFICIT_WIDTH-1:0] p2_quantum;
  logic                                    p2_hit_now;
  logic                                    p2_ended_now;
  logic                                    p2_ended_next;

  assign p2_grant = p2_grant_bypass_q ? grant_last_data_q : grant_rd_data;
  assign p2_taken = p2_taken_bypass_q ? taken_last_data_q : taken_rd_data;
  assign p2_ended = p2_ended_bypass_q ? ended_last_data_q : ended_rd_data;

  assign p2_outstanding = p2_grant.grant_total - p2_taken.ret_total - (p2_ended - p2_grant.ended_base);
  assign p2_req_amount = p2_taken.req_total - p2_grant.grant_total;
  assign p2_end_amount = p2_taken.seg_end - p2_grant.grant_total;
  assign p2_req_ahead = count_ahead(p2_taken.req_total, p2_grant.grant_total);
  assign p2_end_ahead = count_ahead(p2_taken.seg_end, p2_grant.grant_total);
  assign p2_quantum = DEFICIT_WIDTH'({weight_rd_data, QUANTUM_SHIFT'(0)});

  // Held off by a flow that waits on the pool or the total limit, or on the
  // room of this flow's own class. Decided a stage early from the holds and
  // the holds that the decision in stage 3 sets now. A hold released now
  // still holds the flow off, which only delays it.
  logic p2_held_off;
  logic p3_sets_dest_hold;
  logic p3_sets_class_hold;

  always_comb begin
    logic [CLASS_WIDTH-1:0] p2_class;
    p2_class = p2_flow_q[CLASS_WIDTH-1:0];
    p2_held_off = (dest_hold_valid && dest_hold_flow != p2_flow_q) ||
        (class_hold_valid[p2_class] && class_hold_flow[p2_class] != p2_flow_q) ||
        p3_sets_dest_hold || (p3_sets_class_hold && p3_flow_q[CLASS_WIDTH-1:0] == p2_class);
  end

  // Counts that moved after the read
  assign p2_hit_now = taken_wr_valid && taken_wr_flow == p2_flow_q;
  assign p2_ended_now = ended_wr_valid && ended_wr_flow == p2_flow_q;

  // The end write that stage 3 meets is known now, so it is matched here
  // rather than against the stage 3 flow, which sat ahead of the room sums
  assign p2_ended_next = ended_next_valid && ended_next_flow == p2_flow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_op_q <= OP_NONE;
    end else begin
      p3_op_q <= p2_op_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_op_q != OP_NONE) begin
      p3_flow_q <= p2_flow_q;
      p3_dirty_q <= p2_hit_now;
      p3_ended_hits_q <= 2'(p2_ended_now) + 2'(p2_ended_next);
      p3_grant_total_q <= p2_grant.grant_total;
      p3_deficit_q <= p2_grant.deficit;
      p3_deficit_fresh_q <= p2_grant.deficit + p2_quantum;
      p3_req_left_q <= p2_grant.deficit - $signed(DEFICIT_WIDTH'(p2_req_amount));
      p3_req_left_fresh_q <= p2_grant.deficit + p2_quantum - $signed(DEFICIT_WIDTH'(p2_req_amount));
      p3_end_left_q <= p2_grant.deficit - $signed(DEFICIT_WIDTH'(p2_end_amount));
      p3_end_left_fresh_q <= p2_grant.deficit + p2_quantum - $signed(DEFICIT_WIDTH'(p2_end_amount));
      p3_ended_q <= p2_ended;
      p3_ended_base_q <= p2_grant.ended_base;
      p3_req_total_q <= p2_taken.req_total;
      p3_seg_end_q <= p2_taken.seg_end;
      p3_req_ahead_q <= p2_req_ahead;
      p3_end_ahead_q <= p2_end_ahead;
      p3_req_amount_q <= p2_req_amount;
      p3_end_amount_q <= p2_end_amount;
      p3_outstanding_q <= p2_outstanding;
      p3_cap_room_q <= USED_WIDTH'(cfg.source_cap) - USED_WIDTH'(p2_outstanding);
      p3_static_limit_q <= static_limit[p2_flow_q[CLASS_WIDTH-1:0]];
      p3_held_off_q <= p2_held_off;
      p3_recent_holder_q <= recent_holder_valid && recent_holder_flow == p2_flow_q;
    end
  end

  // Reset the class select, because the room and hold units write every
  // selected class in each cycle, and two classes selected at power-up
  // would merge their rooms before the first decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_class_hot_q <= '0;
    end else if (p2_op_q != OP_NONE) begin
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        p3_class_hot_q[traffic_class] <= (p2_flow_q[CLASS_WIDTH-1:0] == CLASS_WIDTH'(traffic_class));
      end
    end
  end

  // Stage 3: decide, write back and account
  logic                            p3_check;
  logic                            p3_flush;
  logic        [  CLASS_WIDTH-1:0] p3_class;
  logic                            p3_weighted;
  logic signed [DEFICIT_WIDTH-1:0] p3_deficit_now;
  logic                            p3_allowed;
  logic                            p3_held_off;
  logic                            p3_req_fits;
  logic                            p3_end_fits;
  logic                            p3_req_within;
  logic                            p3_take_req;
  logic                            p3_deficit_wait;
  logic                            p3_park;
  logic                            p3_shared_short;
  logic                            p3_min_own_fits;
  logic                            p3_grant;
  logic                            p3_shared_wait;
  logic                            p3_end_unknown;
  logic                            p3_own_block;
  logic                            p3_dirty;
  logic        [              1:0] p3_ended_hits;
  logic        [          CNT-1:0] p3_grant_new;
  logic        [          CNT-1:0] p3_release;
  logic                            p3_still_pending;
  logic signed [DEFICIT_WIDTH-1:0] p3_deficit_new;
  logic        [          CNT-1:0] p3_amount;
  logic signed [DEFICIT_WIDTH-1:0] p3_deficit_req;
  logic signed [DEFICIT_WIDTH-1:0] p3_deficit_end;
  logic                            p3_spent_out;
  logic                            p3_end_leaves_pending;
  logic                            p3_deficit_used;

  assign p3_check = (p3_op_q == OP_CHECK);
  assign p3_flush = (p3_op_q == OP_FLUSH);
  assign p3_class = p3_flow_q[CLASS_WIDTH-1:0];
  assign p3_weighted = !strict_class(p3_class);
  assign decide_next_valid = (p2_op_q != OP_NONE);
  assign decide_next_flow = p2_flow_q;
  assign p3_deficit_now = decide_fresh ? p3_deficit_fresh_q : p3_deficit_q;
  assign p3_allowed = !p3_weighted || (p3_deficit_now > 0);

  // The class room is selected by a class decoded a stage early, which keeps
  // the decode of the flow number off the decision
  logic [ROOM_WIDTH-1:0] p3_class_room;

  always_comb begin
    p3_class_room = '0;
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      if (p3_class_hot_q[traffic_class]) p3_class_room = p3_class_room | class_room[traffic_class];
    end
  end

  assign p3_held_off = p3_held_off_q;

  assign p3_req_fits = p3_req_ahead_q && $signed(
      {2'b00, p3_req_amount_q}
  ) <= p3_cap_room_q && fits_room(
      p3_req_amount_q, pool_room
  ) && fits_room(
      p3_req_amount_q, total_room
  ) && fits_room(
      p3_req_amount_q, p3_class_room
  );
  assign p3_end_fits = p3_end_ahead_q && $signed(
      {2'b00, p3_end_amount_q}
  ) <= p3_cap_room_q && fits_room(
      p3_end_amount_q, pool_room
  ) && fits_room(
      p3_end_amount_q, total_room
  ) && fits_room(
      p3_end_amount_q, p3_class_room
  );
  // A weighted flow takes its whole request only within its deficit, else
  // the oldest segment. The sign bits were formed in stage 2.
  assign p3_req_within = !p3_weighted ||
      !(decide_fresh ? p3_req_left_fresh_q[DEFICIT_WIDTH-1] : p3_req_left_q[DEFICIT_WIDTH-1]);
  assign p3_take_req = p3_req_fits && p3_req_within;

  // The smallest target against the lowest static limit of its class
  logic [CNT-1:0] p3_min_amount;

  assign p3_min_amount = p3_end_ahead_q ? p3_end_amount_q : p3_req_amount_q;
  assign p3_static_ok = p3_min_amount <= p3_static_limit_q;

  assign p3_min_own_fits = $signed(
      {2'b00, p3_end_ahead_q ? p3_end_amount_q : p3_req_amount_q}
  ) <= p3_cap_room_q;

  // A strict flow whose next segment end is not known yet, and whose request
  // total alone is above a static limit, waits for its next REQUEST entry with
  // the hold instead of being parked
  assign p3_end_unknown = !p3_weighted && !p3_end_ahead_q && !p3_static_ok;

  assign p3_grant = p3_check && p3_req_ahead_q && p3_allowed && !p3_held_off &&
      (p3_take_req || p3_end_fits);
  // The request is beyond the deficit and its oldest segment end is not known
  // yet, so the flow takes its quantum and waits for the next round
  assign p3_deficit_wait = p3_check && p3_req_ahead_q && p3_allowed && !p3_held_off &&
      p3_req_fits && !p3_req_within && !p3_end_fits;
  assign p3_shared_short = p3_check && p3_req_ahead_q && p3_allowed && !p3_held_off &&
      !p3_req_fits && !p3_end_fits && ((p3_static_ok && p3_min_own_fits) || p3_end_unknown);
  assign p3_shared_wait = p3_shared_short && !p3_recent_holder_q;
  assign p3_own_block = p3_check && p3_req_ahead_q && p3_allowed && !p3_held_off &&
      !p3_req_fits && !p3_end_fits && !(p3_static_ok && p3_min_own_fits) && !p3_end_unknown;

  // Park a flow held by its own cap or a static limit, and one that waits on
  // its class room. Not when a count moved after the read, because the wake
  // of that move may already have passed. The holder of the destination is
  // the only flow left in the pick, so it is checked again at once instead.
  assign p3_park = (p3_own_block || p3_sets_class_hold) && !p3_dirty && p3_ended_hits_q == '0;

  // The larger target that is taken
  assign p3_amount = p3_take_req ? p3_req_amount_q : p3_end_amount_q;
  assign p3_grant_new = !p3_grant ? p3_grant_total_q : (p3_take_req ? p3_req_total_q : p3_seg_end_q);
  assign p3_end_leaves_pending = count_ahead(p3_req_total_q, p3_seg_end_q);
  assign p3_still_pending = p3_grant ? (!p3_take_req && p3_end_leaves_pending) : p3_req_ahead_q;

  // Counts moved after the read
  assign p3_dirty = p3_dirty_q || (taken_wr_valid && taken_wr_flow == p3_flow_q);
  assign p3_ended_hits = p3_ended_hits_q;
  assign p3_release = p3_outstanding_q - CNT'(p3_ended_hits);

  // Deficit in cells. A flow that empties keeps a debt and drops a surplus.
  // The deficit after either target is formed in stage 2, with and without a
  // new quantum, because synthesis folded a subtract here behind the decision.
  assign p3_deficit_req = decide_fresh ? p3_req_left_fresh_q : p3_req_left_q;
  assign p3_deficit_end = decide_fresh ? p3_end_left_fresh_q : p3_end_left_q;
  assign p3_spent_out = p3_take_req ? (p3_deficit_req <= 0) : (p3_deficit_end <= 0);

  always_comb begin
    logic signed [DEFICIT_WIDTH-1:0] spent;
    // A flow out of deficit takes its quantum even when a hold keeps it off,
    // else a flow with a debt that is always held off never gets positive
    p3_deficit_used = p3_weighted && p3_check && (!p3_held_off || !p3_allowed) &&
        p3_req_ahead_q && !p3_shared_short && !p3_own_block;
    spent = p3_deficit_now;
    if (p3_grant) spent = p3_take_req ? p3_deficit_req : p3_deficit_end;
    p3_deficit_new = p3_deficit_used ? spent : p3_deficit_q;
    if (p3_check && !p3_still_pending && !p3_dirty && p3_deficit_new > 0) p3_deficit_new = '0;
  end

  always_comb begin
    grant_ram_wr = 1'b0;
    grant_ram_wr_flow = p3_flow_q;
    grant_wr_data = '{grant_total: p3_grant_new, deficit: p3_deficit_new, ended_base: '0};
    if (init_valid) begin
      grant_ram_wr = 1'b1;
      grant_ram_wr_flow = init_flow;
      grant_wr_data = '0;
    end else if (p3_flush) begin
      grant_ram_wr = 1'b1;
      grant_wr_data = '{
          grant_total: '0,
          deficit: '0,
          ended_base: p3_ended_q + CNT'(p3_ended_hits)
      };
    end else if (p3_check) begin
      grant_ram_wr = 1'b1;
      grant_wr_data.ended_base = p3_ended_base_q;
    end
  end

  // Selection state
  assign update_valid = p3_check;
  assign update_flow = p3_flow_q;
  assign update_clear_pending = !p3_still_pending && !p3_dirty;
  assign update_clear_active = p3_weighted && (!p3_allowed || p3_deficit_wait ||
      (p3_grant && (p3_spent_out || (!p3_still_pending && !p3_dirty))));
  assign update_park = p3_park;
  assign update_granted = p3_grant;
  assign update_clear_fresh = p3_deficit_used && decide_fresh;
  // A flow that waits on shared room stays in the round, even when a check of
  // it that was decided after its pick cleared it, so that it can claim the hold
  assign update_set_active = p3_shared_wait;

  // Report the new total
  assign grant_wr_valid = p3_grant || p3_flush;
  assign grant_wr_flow = p3_flow_q;
  assign grant_wr_total = p3_flush ? '0 : p3_grant_new;
  assign grant_wr_flush = p3_flush;

  // Hold the shared room for a flow that waits on it. A flow short of the
  // pool or the total limit holds the destination, one short of its class
  // room holds its class.
  logic p3_dest_short;

  assign p3_dest_short = !fits_room(
      p3_min_amount, pool_room
  ) || !fits_room(
      p3_min_amount, total_room
  );
  assign p3_sets_dest_hold = p3_shared_wait && p3_dest_short;
  assign p3_sets_class_hold = p3_shared_wait && !p3_dest_short;

  ats_fi_credit_sched_hold #(
      .NUM_FI(NUM_FI)
  ) u_hold (
      .clk                (clk),
      .rst_n              (rst_n),
      .decide_set_dest    (p3_sets_dest_hold),
      .decide_set_class   (p3_sets_class_hold),
      .decide_drop        (p3_flush || (p3_check && !p3_held_off)),
      .decide_grant       (p3_grant),
      .decide_flow        (p3_flow_q),
      .decide_class       (p3_class_hot_q),
      .decide_amount      (p3_min_amount),
      .class_room         (class_room),
      .dest_hold_valid    (dest_hold_valid),
      .dest_hold_flow     (dest_hold_flow),
      .class_hold_valid   (class_hold_valid),
      .class_hold_flow    (class_hold_flow),
      .class_wake         (class_wake),
      .recent_holder_valid(recent_holder_valid),
      .recent_holder_flow (recent_holder_flow)
  );

  // Counts and rooms, changed by the decision
  ats_fi_credit_sched_room #(
      .NUM_PLANES(NUM_PLANES)
  ) u_room (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .link_up                (link_up),
      .return_valid           (return_valid),
      .return_class           (return_class),
      .return_amount          (return_amount),
      .release_valid          (release_valid),
      .release_class          (release_class),
      .egress_credit_occupancy(egress_credit_occupancy),
      .decide_grant           (p3_grant),
      .decide_flush           (p3_flush),
      .decide_take_req        (p3_take_req),
      .decide_amount          (p3_amount),
      .decide_req_amount      (p3_req_amount_q),
      .decide_end_amount      (p3_end_amount_q),
      .decide_release         (p3_release),
      .decide_class           (p3_class_hot_q),
      .pool_room              (pool_room),
      .total_room             (total_room),
      .class_room             (class_room),
      .static_limit           (static_limit),
      .limit_wake             (limit_wake),
      .count_underflow        (count_underflow)
  );

endmodule
