// Credit scheduler flow selection

module ats_fi_credit_sched_select
  import ats_pkg::*;
  import ats_fi_credit_sched_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_FLOWS = NUM_FI * NUM_CLASSES,
    parameter int FLOW_WIDTH = $clog2(NUM_FLOWS)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [     NUM_FI-1:0]                 frozen,
    // a flow with a request total ahead of its grant
    input  logic                                   request_update_valid,
    input  logic [ FLOW_WIDTH-1:0]                 request_update_flow,
    // decision of the check stage
    input  logic                                   update_valid,
    input  logic [ FLOW_WIDTH-1:0]                 update_flow,
    input  logic                                   update_clear_pending,
    input  logic                                   update_clear_active,
    input  logic                                   update_clear_fresh,
    input  logic                                   update_set_active,
    input  logic                                   update_park,
    // holds on shared room
    input  logic                                   dest_hold_valid,
    input  logic [ FLOW_WIDTH-1:0]                 dest_hold_flow,
    input  logic [NUM_CLASSES-1:0]                 class_hold_valid,
    input  logic [NUM_CLASSES-1:0][FLOW_WIDTH-1:0] class_hold_flow,
    // room for a class holder, a changed limit, a credit ended or returned,
    // each of which wakes parked flows
    input  logic [NUM_CLASSES-1:0]                 class_wake,
    input  logic                                   limit_wake,
    input  logic                                   end_wake_valid,
    input  logic [ FLOW_WIDTH-1:0]                 end_wake_flow,
    input  logic                                   return_wake_valid,
    input  logic [ FLOW_WIDTH-1:0]                 return_wake_flow,
    // drop every flow of one source
    input  logic                                   flush_valid,
    input  logic [     NUM_FI-1:0]                 flush_sources,
    // pick, taken by the grant path
    output logic                                   pick_valid,
    output logic [ FLOW_WIDTH-1:0]                 pick_flow,
    input  logic                                   pick_take,
    // state looked up by the grant path
    input  logic [ FLOW_WIDTH-1:0]                 check_flow,
    output logic                                   check_eligible,
    input  logic                                   decide_next_valid,
    input  logic [ FLOW_WIDTH-1:0]                 decide_next_flow,
    output logic                                   decide_fresh,
    // a new weighted round started
    output logic                                   round_start
);

  localparam int SOURCE_WIDTH = (NUM_FI > 1) ? $clog2(NUM_FI) : 1;
  localparam int ARB_GROUP = (NUM_FI > 8) ? 8 : NUM_FI;

  logic [                   NUM_FLOWS-1:0]                   pending_q;
  logic [                   NUM_FLOWS-1:0]                   active_q;
  logic [                   NUM_FLOWS-1:0]                   fresh_q;
  logic [                   NUM_FLOWS-1:0]                   parked_q;
  logic [                   NUM_FLOWS-1:0]                   allowed_q;
  logic [                   NUM_FLOWS-1:0]                   eligible;
  logic [                   NUM_FLOWS-1:0]                   weighted_mask;
  logic [                   NUM_FLOWS-1:0]                   frozen_flows;
  logic [                   NUM_FLOWS-1:0]                   class_held_flows;
  logic                                                      round_start_q;

  logic [                 NUM_CLASSES-1:0]                   class_valid;
  logic [                 NUM_CLASSES-1:0][SOURCE_WIDTH-1:0] class_source;
  logic [                 NUM_CLASSES-1:0]                   class_advance;
  logic [        NUM_WEIGHTED_CLASSES-1:0]                   weighted_gnt;
  logic [$clog2(NUM_WEIGHTED_CLASSES)-1:0]                   weighted_index;
  logic                                                      weighted_valid;
  logic [                 CLASS_WIDTH-1:0]                   pick_class;

  // Flows that may be picked. A weighted flow leaves the pick for the rest of
  // its round, and any flow while it is parked.
  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      weighted_mask[flow] = !strict_class(CLASS_WIDTH'(flow % NUM_CLASSES));
      frozen_flows[flow] = frozen[flow/NUM_CLASSES];
      class_held_flows[flow] = class_hold_valid[flow%NUM_CLASSES];
      eligible[flow] = pending_q[flow] && !frozen_flows[flow] && active_q[flow] &&
          !parked_q[flow] && allowed_q[flow];
    end
  end

  // Keep the pick to the holder while a flow holds the destination, and to
  // the holder of a class within that class. Registered, so the grant path
  // also checks the holds at its decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_q <= '1;
    end else begin
      logic [NUM_FLOWS-1:0] allowed;
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        if (dest_hold_valid) begin
          allowed[flow] = FLOW_WIDTH'(flow) == dest_hold_flow;
        end else begin
          allowed[flow] = !class_hold_valid[flow%NUM_CLASSES] ||
              FLOW_WIDTH'(flow) == class_hold_flow[flow%NUM_CLASSES];
        end
      end
      if (allowed != allowed_q) allowed_q <= allowed;
    end
  end

  // Start a round when no weighted flow is left to check in the current one.
  // Parked flows are passed over, and so are the classes that wait on their
  // own room. No round starts while a flow holds the destination.
  logic round_left;
  logic round_wanted;

  assign round_left =
      (pending_q & active_q & ~parked_q & weighted_mask & ~frozen_flows & ~class_held_flows) != '0;
  assign round_wanted = (pending_q & weighted_mask & ~frozen_flows & ~class_held_flows) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_start_q <= 1'b0;
    end else begin
      round_start_q <= !round_start_q && round_wanted && !round_left && !dest_hold_valid;
    end
  end
  assign round_start = round_start_q;

  // Flow state bits. A request update or a wake is newer than a decision in
  // the same cycle, so its set wins over the clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      active_q  <= '1;
      fresh_q   <= '1;
      parked_q  <= '0;
    end else begin
      logic [NUM_FLOWS-1:0] pending;
      logic [NUM_FLOWS-1:0] active;
      logic [NUM_FLOWS-1:0] fresh;
      logic [NUM_FLOWS-1:0] parked;
      pending = pending_q;
      active  = active_q;
      fresh   = fresh_q;
      parked  = parked_q;
      if (update_valid) begin
        if (update_clear_pending) pending[update_flow] = 1'b0;
        if (update_clear_active) active[update_flow] = 1'b0;
        if (update_clear_fresh) fresh[update_flow] = 1'b0;
        if (update_set_active) active[update_flow] = 1'b1;
        if (update_park) parked[update_flow] = 1'b1;
      end
      if (round_start_q) begin
        active = '1;
        fresh  = '1;
      end
      if (limit_wake) parked = '0;
      // The holder of the destination is never parked, because a check picked
      // before another one parked the flow can still take the hold
      if (dest_hold_valid) parked[dest_hold_flow] = 1'b0;
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        if (class_wake[traffic_class]) parked[class_hold_flow[traffic_class]] = 1'b0;
      end
      if (request_update_valid) begin
        pending[request_update_flow] = 1'b1;
        parked[request_update_flow]  = 1'b0;
      end
      if (end_wake_valid) parked[end_wake_flow] = 1'b0;
      if (return_wake_valid) parked[return_wake_flow] = 1'b0;
      if (flush_valid) begin
        for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
          if (flush_sources[flow/NUM_CLASSES]) begin
            pending[flow] = 1'b0;
            active[flow]  = 1'b1;
            fresh[flow]   = 1'b1;
            parked[flow]  = 1'b0;
          end
        end
      end
      if (pending != pending_q) pending_q <= pending;
      if (active != active_q) active_q <= active;
      if (fresh != fresh_q) fresh_q <= fresh;
      if (parked != parked_q) parked_q <= parked;
    end
  end

  // One round-robin tree per class over the sources
  for (genvar traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin : gen_class
    logic [NUM_FI-1:0] request;
    for (genvar source = 0; source < NUM_FI; source++) begin : gen_source
      assign request[source] = eligible[source*NUM_CLASSES+traffic_class];
    end

    ats_arb_rr_tree #(
        .N    (NUM_FI),
        .GROUP(ARB_GROUP)
    ) u_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (request),
        .advance  (class_advance[traffic_class]),
        .stall    (1'b0),
        .gnt_valid(class_valid[traffic_class]),
        .gnt_index(class_source[traffic_class])
    );
  end

  // Round robin over the weighted classes
  ats_arb_rr #(
      .N(NUM_WEIGHTED_CLASSES)
  ) u_weighted (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (class_valid[NUM_WEIGHTED_CLASSES-1:0]),
      .advance  (pick_take && !class_valid[7] && !class_valid[6]),
      .gnt      (weighted_gnt),
      .gnt_index(weighted_index),
      .gnt_valid(weighted_valid)
  );

  // Class 7, then class 6, then the weighted classes
  always_comb begin
    if (class_valid[7]) pick_class = 3'd7;
    else if (class_valid[6]) pick_class = 3'd6;
    else pick_class = CLASS_WIDTH'(weighted_index);
  end

  always_comb begin
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      class_advance[traffic_class] = pick_take && (pick_class == CLASS_WIDTH'(traffic_class));
    end
  end

  assign pick_valid = class_valid[7] || class_valid[6] || weighted_valid;
  assign pick_flow = FLOW_WIDTH'({class_source[pick_class], pick_class});

  // Lookups for the grant path
  assign check_eligible = eligible[check_flow];

  // Look up the fresh bit of the flow that reaches the decision next, as it
  // will stand after this cycle's updates. A lookup by the decision's own flow
  // sat ahead of the whole decision and missed the clock.
  logic [(1 << SOURCE_WIDTH)-1:0] flush_sources_padded;
  logic decide_next_cleared;
  logic decide_next_set;
  logic decide_fresh_q;

  assign flush_sources_padded = (1 << SOURCE_WIDTH)'(flush_sources);
  assign decide_next_cleared = update_valid && update_clear_fresh && update_flow == decide_next_flow;
  assign decide_next_set = round_start_q ||
      (flush_valid && flush_sources_padded[decide_next_flow[FLOW_WIDTH-1:CLASS_WIDTH]]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_fresh_q <= 1'b1;
    end else begin
      if (decide_next_valid) begin
        decide_fresh_q <= (fresh_q[decide_next_flow] && !decide_next_cleared) || decide_next_set;
      end
    end
  end

  assign decide_fresh = decide_fresh_q;

  // The one-hot weighted grant is encoded by the arbiter
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_gnt;
  assign unused_gnt = ^weighted_gnt;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
