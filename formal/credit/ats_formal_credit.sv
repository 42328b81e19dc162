// Credit scheduler pool conservation

module ats_formal_credit
  import ats_pkg::*;
#(
    parameter int NUM_FI = 2
) (
    input logic                  clk,
    input fi_cfg_t               cfg_start,
    input logic                  entry_valid,
    input ctrl_entry_t           entry,
    input logic                  end_valid,
    input credit_end_t           credit_end,
    input logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] occupancy,
    input logic                  grant_ready,
    input logic                  table_valid,
    input table_req_t            table_request,
    input logic                  flush_valid,
    input logic [FI_ID_WIDTH-1:0] flush_source
);

  localparam int NUM_FLOWS = NUM_FI * NUM_CLASSES;
  localparam int FLOW_WIDTH = $clog2(NUM_FLOWS);
  localparam int CNT = CREDIT_COUNT_WIDTH;
  localparam int SUM_WIDTH = CNT + 6;
  // Cycles from a credit end or return at the ports to its release in the pool
  localparam int SETTLE = 6;

  logic init_q = 1'b1;
  logic rst_n;

  always @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Configuration is static: hold an open start value
  fi_cfg_t cfg;

  always @(posedge clk) cfg <= cfg;

  // Unit under proof
  logic grant_valid;
  ctrl_entry_t grant_entry;
  logic status_valid;
  source_status_t status;
  logic discard_valid;
  source_discard_t discard;
  logic table_ready;
  logic table_rsp_valid;
  table_rsp_t table_rsp;
  logic flush_ready;
  logic init_done;
  logic entry_dropped;

  ats_fi_credit_sched #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(1)
  ) u_sched (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .link_up                   (1'b1),
      .hub_credit_entry_valid    (entry_valid),
      .hub_credit_entry          (entry),
      .egress_credit_end_valid   (end_valid),
      .egress_credit_end         (credit_end),
      .egress_credit_occupancy   (occupancy),
      .credit_hub_entry_valid    (grant_valid),
      .credit_hub_entry          (grant_entry),
      .credit_hub_entry_ready    (grant_ready),
      .credit_reseq_status_valid (status_valid),
      .credit_reseq_status       (status),
      .credit_reseq_discard_valid(discard_valid),
      .credit_reseq_discard      (discard),
      .table_req_valid           (table_valid),
      .table_req                 (table_request),
      .table_req_ready           (table_ready),
      .table_rsp_valid           (table_rsp_valid),
      .table_rsp                 (table_rsp),
      .flush_valid               (flush_valid),
      .flush_source              (flush_source),
      .flush_ready               (flush_ready),
      .init_done                 (init_done),
      .entry_dropped             (entry_dropped)
  );

  // Grant decisions and returns inside the unit
  logic grant_now;
  logic flush_now;
  logic [FLOW_WIDTH-1:0] decide_flow;
  logic [CNT-1:0] grant_amount;
  logic return_now;
  logic [FLOW_WIDTH-1:0] return_flow;
  logic [CNT-1:0] return_amount;
  logic end_taken;
  logic [FLOW_WIDTH-1:0] end_flow;

  assign grant_now = u_sched.u_grant.p3_grant;
  assign flush_now = u_sched.u_grant.p3_flush;
  assign decide_flow = u_sched.u_grant.p3_flow_q;
  assign grant_amount = u_sched.u_grant.p3_amount;
  assign return_now = u_sched.return_valid;
  assign return_flow = u_sched.return_flow;
  assign return_amount = u_sched.return_amount;
  assign end_taken = rst_n && init_done && end_valid && 32'(credit_end.src_fi) < NUM_FI;
  assign end_flow = FLOW_WIDTH'({credit_end.src_fi, credit_end.traffic_class});

  // Ghost credits outstanding per flow and the cycles since the last end or return
  logic [CNT:0] outstanding_q[NUM_FLOWS];
  logic [3:0] quiet_q;
  logic [SUM_WIDTH-1:0] outstanding_sum;

  initial begin
    for (int flow = 0; flow < NUM_FLOWS; flow++) outstanding_q[flow] = '0;
    quiet_q = '0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        logic [CNT:0] next;
        next = outstanding_q[flow];
        if (grant_now && decide_flow == FLOW_WIDTH'(flow)) next = next + (CNT + 1)'(grant_amount);
        if (flush_now && decide_flow == FLOW_WIDTH'(flow)) next = '0;
        if (return_now && return_flow == FLOW_WIDTH'(flow)) next = next - (CNT + 1)'(return_amount);
        if (end_taken && end_flow == FLOW_WIDTH'(flow)) next = next - 1'b1;
        outstanding_q[flow] <= next;
      end
      quiet_q <= (end_taken || return_now || flush_now) ? '0 :
          (quiet_q == 4'(SETTLE) ? quiet_q : quiet_q + 1'b1);
    end
  end

  always_comb begin
    outstanding_sum = '0;
    for (int flow = 0; flow < NUM_FLOWS; flow++) outstanding_sum += SUM_WIDTH'(outstanding_q[flow]);
  end

  // Sources and the egress never give back more than was granted
  always @(posedge clk) begin
    if (rst_n) begin
      if (end_taken) assume (outstanding_q[end_flow] != '0);
      if (return_now) assume ((CNT + 1)'(return_amount) <= outstanding_q[return_flow]);
      // Only ends taken before a flush of the flow are owed
      if (end_valid && flush_now) assume (end_flow != decide_flow);
    end
  end

  // Reachability targets, each run as a check that must fail
`ifdef REACH_GRANT
  always @(posedge clk) if (rst_n) reach_target : assert (!grant_now);
`endif

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      // The pool never runs below the credits outstanding, and meets them once settled
      a_pool_floor : assert (SUM_WIDTH'(u_sched.u_grant.u_room.pool_used_q) >= outstanding_sum);
      if (quiet_q == 4'(SETTLE)) begin
        a_pool_exact : assert (SUM_WIDTH'(u_sched.u_grant.u_room.pool_used_q) == outstanding_sum);
      end
      a_pool_limit : assert (u_sched.u_grant.u_room.pool_used_q <= (CNT + 2)'(cfg.credit_pool));
      a_class_sum : assert (u_sched.u_grant.u_room.pool_used_q ==
          u_sched.u_grant.u_room.class_out_q[0] + u_sched.u_grant.u_room.class_out_q[1] +
          u_sched.u_grant.u_room.class_out_q[2] + u_sched.u_grant.u_room.class_out_q[3] +
          u_sched.u_grant.u_room.class_out_q[4] + u_sched.u_grant.u_room.class_out_q[5] +
          u_sched.u_grant.u_room.class_out_q[6] + u_sched.u_grant.u_room.class_out_q[7]);
    end
  end

endmodule
