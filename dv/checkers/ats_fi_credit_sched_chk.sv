// Egress credit scheduler checker

module ats_fi_credit_sched_chk
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int NUM_FLOWS = NUM_FI * NUM_CLASSES,
    parameter int FLOW_WIDTH = $clog2(NUM_FLOWS),
    parameter int USED_WIDTH = CREDIT_COUNT_WIDTH + 2
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    // Only the credit limits of the configuration are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input fi_cfg_t                                                    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [        NUM_PLANES-1:0]                       link_up,
    input logic                                                       credit_hub_entry_valid,
    input ctrl_entry_t                                                credit_hub_entry,
    input logic                                                       credit_hub_entry_ready,
    // decision stage
    input logic                                                       grant,
    input logic                                                       flush,
    input logic        [        FLOW_WIDTH-1:0]                       flow,
    input logic        [CREDIT_COUNT_WIDTH-1:0]                       amount,
    input logic        [CREDIT_COUNT_WIDTH-1:0]                       release_amount,
    input logic        [CREDIT_COUNT_WIDTH-1:0]                       grant_old,
    input logic        [CREDIT_COUNT_WIDTH-1:0]                       grant_new,
    input logic        [CREDIT_COUNT_WIDTH-1:0]                       req_total,
    input logic        [CREDIT_COUNT_WIDTH-1:0]                       seg_end,
    input logic        [CREDIT_COUNT_WIDTH-1:0]                       outstanding,
    input logic signed [                  16:0]                       deficit,
    // holds on shared room
    input logic                                                       dest_hold_valid,
    input logic        [        FLOW_WIDTH-1:0]                       dest_hold_flow,
    input logic        [       NUM_CLASSES-1:0]                       class_hold_valid,
    input logic        [       NUM_CLASSES-1:0][      FLOW_WIDTH-1:0] class_hold_flow,
    // credit given back
    input logic                                                       return_valid,
    input logic        [        FLOW_WIDTH-1:0]                       return_flow,
    input logic        [CREDIT_COUNT_WIDTH-1:0]                       return_amount,
    input logic                                                       release_valid,
    input logic        [        FLOW_WIDTH-1:0]                       release_flow,
    // counts
    input logic        [        USED_WIDTH-1:0]                       pool_used,
    input logic        [       NUM_CLASSES-1:0][      USED_WIDTH-1:0] class_out,
    input logic        [       NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] occupancy,
    input logic        [  CELL_COUNT_WIDTH+2:0]                       occupancy_sum
);

  // Credits outstanding per flow, as the pool counts them
  int outstanding_model[NUM_FLOWS];
  int model_sum;
  logic return_valid_q;
  logic [FLOW_WIDTH-1:0] return_flow_q;
  int return_amount_q;
  logic release_valid_q;
  logic [FLOW_WIDTH-1:0] release_flow_q;
  logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] occupancy_q;
  logic [CELL_COUNT_WIDTH+2:0] occupancy_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_FLOWS; index++) outstanding_model[index] <= 0;
      model_sum <= 0;
      return_valid_q <= 1'b0;
      release_valid_q <= 1'b0;
      occupancy_q <= '0;
      occupancy_sum_q <= '0;
    end else begin
      int sum;
      int next[NUM_FLOWS];
      next = outstanding_model;
      sum  = model_sum;
      return_valid_q <= return_valid;
      return_flow_q <= return_flow;
      return_amount_q <= int'(return_amount);
      release_valid_q <= release_valid;
      release_flow_q <= release_flow;
      occupancy_q <= occupancy;
      occupancy_sum_q <= occupancy_sum;
      if (grant) begin
        next[flow] = next[flow] + int'(amount);
        sum = sum + int'(amount);
      end
      if (flush) begin
        a_flush_release :
        assert (int'(release_amount) == next[flow])
        else
          $error(
              "credit_sched: flush of flow %0d releases %0d, %0d outstanding",
              flow,
              release_amount,
              next[flow]
          );
        sum = sum - next[flow];
        next[flow] = 0;
      end
      if (return_valid_q) begin
        a_return_underflow :
        assert (next[return_flow_q] >= return_amount_q)
        else
          $error(
              "credit_sched: flow %0d returns %0d of %0d outstanding",
              return_flow_q,
              return_amount_q,
              next[return_flow_q]
          );
        next[return_flow_q] = next[return_flow_q] - return_amount_q;
        sum = sum - return_amount_q;
      end
      if (release_valid_q) begin
        a_end_underflow :
        assert (next[release_flow_q] >= 1)
        else $error("credit_sched: credit end on flow %0d with none outstanding", release_flow_q);
        next[release_flow_q] = next[release_flow_q] - 1;
        sum = sum - 1;
      end
      outstanding_model <= next;
      model_sum <= sum;
    end
  end

  // Pool equals the credits outstanding
  a_pool_sum :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pool_used) == model_sum)
  else $error("credit_sched: pool count %0d, credits outstanding %0d", pool_used, model_sum);

  a_pool_classes :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_used == class_out[0] + class_out[1] + class_out[2] + class_out[3] + class_out[4] +
      class_out[5] + class_out[6] + class_out[7])
  else $error("credit_sched: pool count differs from the class counts");

  a_pool_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_used[USED_WIDTH-1])
  else $error("credit_sched: pool count underflow");

  for (genvar traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin : gen_class
    a_class_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) !class_out[traffic_class][USED_WIDTH-1])
    else $error("credit_sched: class %0d count underflow", traffic_class);
  end

  // Pool of the UP links, the largest of the last four cycles, because a
  // change of the links reaches the decision three cycles late
  int pool_now;
  int pool_history [4];
  int pool_allowed;

  always_comb begin
    pool_now = int'(cfg.credit_pool) * $countones(link_up);
    pool_allowed = pool_now;
    for (int index = 0; index < 4; index++) begin
      if (pool_history[index] > pool_allowed) pool_allowed = pool_history[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < 4; index++) pool_history[index] <= 0;
    end else begin
      pool_history[0] <= pool_now;
      for (int index = 1; index < 4; index++) pool_history[index] <= pool_history[index-1];
    end
  end

  // A grant fits the pool, the limits and the cap
  a_grant_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> 32'(pool_used) + 32'(amount) <= pool_allowed)
  else $error("credit_sched: grant of %0d exceeds the pool", amount);

  // No grant passes a flow that holds the destination or the flow's class
  a_grant_dest_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && dest_hold_valid |-> flow == dest_hold_flow)
  else
    $error(
        "credit_sched: flow %0d granted while flow %0d holds the destination", flow, dest_hold_flow
    );

  a_grant_class_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && class_hold_valid[flow[CLASS_WIDTH-1:0]] |->
      flow == class_hold_flow[flow[CLASS_WIDTH-1:0]])
  else $error("credit_sched: flow %0d granted while its class is held", flow);

  a_grant_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> 32'(pool_used) + 32'(occupancy_sum_q) + 32'(amount) <= 32'(cfg.total_limit))
  else $error("credit_sched: grant of %0d exceeds the total limit", amount);

  a_grant_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> 32'(class_out[flow[CLASS_WIDTH-1:0]]) + 32'(amount) +
      32'(occupancy_q[flow[CLASS_WIDTH-1:0]]) <= 32'(cfg.class_limit[flow[CLASS_WIDTH-1:0]]))
  else $error("credit_sched: grant of %0d exceeds the class limit", amount);

  a_grant_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> 32'(outstanding) + 32'(amount) <= 32'(cfg.source_cap))
  else $error("credit_sched: grant of %0d exceeds the source cap", amount);

  // Grants land on a segment end or the request total, and move forward
  a_grant_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> (grant_new == req_total || grant_new == seg_end) &&
      count_ahead(
      grant_new, grant_old
  ) && !count_ahead(
      grant_new, req_total
  ) && amount == grant_new - grant_old)
  else
    $error(
        "credit_sched: grant %0d from %0d is not whole (R %0d, E %0d)",
        grant_new,
        grant_old,
        req_total,
        seg_end
    );

  // A weighted grant beyond the deficit stops at the oldest segment end
  a_grant_deficit :
  assert property (@(posedge clk) disable iff (!rst_n) grant && !strict_class(
      flow[CLASS_WIDTH-1:0]
  ) && int'(amount) > int'(deficit) |-> grant_new == seg_end)
  else $error("credit_sched: grant of %0d beyond a deficit of %0d", amount, deficit);

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant && flush))
  else $error("credit_sched: grant and flush in one cycle");

  // Grant entries
  ats_common_handshake_chk #(
      .WIDTH($bits(ctrl_entry_t))
  ) u_entry_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(credit_hub_entry_valid),
      .ready(credit_hub_entry_ready),
      .data (credit_hub_entry)
  );

  a_entry_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_hub_entry_valid |-> credit_hub_entry.entry_type == ENTRY_GRANT)
  else $error("credit_sched: entry of type %0d", credit_hub_entry.entry_type);

endmodule
