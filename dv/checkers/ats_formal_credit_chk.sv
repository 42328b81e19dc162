// Credit scheduler pool conservation checker

module ats_formal_credit_chk
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int USED_WIDTH = CREDIT_COUNT_WIDTH + 2
) (
    input logic                                             clk,
    input logic                                             rst_n,
    // Only the pool size is used
    /* verilator lint_off UNUSEDSIGNAL */
    input fi_cfg_t                                          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             init_done,
    input logic                                             end_valid,
    input credit_end_t                                      credit_end,
    input logic                                             grant,
    input logic                                             flush,
    input logic [$clog2(NUM_FI*NUM_CLASSES)-1:0]            flow,
    input logic [CREDIT_COUNT_WIDTH-1:0]                    amount,
    input logic                                             return_valid,
    input logic [$clog2(NUM_FI*NUM_CLASSES)-1:0]            return_flow,
    input logic [CREDIT_COUNT_WIDTH-1:0]                    return_amount,
    input logic [USED_WIDTH-1:0]                            pool_used,
    input logic [NUM_CLASSES-1:0][USED_WIDTH-1:0]           class_out
);

  localparam int NUM_FLOWS = NUM_FI * NUM_CLASSES;
  localparam int FLOW_WIDTH = $clog2(NUM_FLOWS);
  // Cycles from a credit end or return at the ports to its release in the pool
  localparam int SETTLE = 6;

  logic end_taken;
  logic [FLOW_WIDTH-1:0] end_flow;
  longint outstanding_q[NUM_FLOWS];
  longint outstanding_sum;
  int quiet_q;
  longint class_sum;

  assign end_taken = init_done && end_valid && 32'(credit_end.src_fi) < NUM_FI;
  assign end_flow = FLOW_WIDTH'({credit_end.src_fi, credit_end.traffic_class});

  // Credits outstanding per flow, from grants, returns and the credit ends at the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_FLOWS; index++) outstanding_q[index] <= 0;
      quiet_q <= 0;
    end else begin
      for (int index = 0; index < NUM_FLOWS; index++) begin
        longint next;
        next = outstanding_q[index];
        if (grant && flow == FLOW_WIDTH'(index)) next += longint'(amount);
        if (flush && flow == FLOW_WIDTH'(index)) next = 0;
        if (return_valid && return_flow == FLOW_WIDTH'(index)) next -= longint'(return_amount);
        if (end_taken && end_flow == FLOW_WIDTH'(index)) next -= 1;
        outstanding_q[index] <= next;
      end
      quiet_q <= (end_taken || return_valid || flush) ? 0 : (quiet_q < SETTLE ? quiet_q + 1 : quiet_q);
    end
  end

  always_comb begin
    outstanding_sum = 0;
    for (int index = 0; index < NUM_FLOWS; index++) outstanding_sum += outstanding_q[index];
    class_sum = 0;
    for (int index = 0; index < NUM_CLASSES; index++) class_sum += longint'(class_out[index]);
  end

  a_pool_floor :
  assert property (@(posedge clk) disable iff (!rst_n) longint'(pool_used) >= outstanding_sum)
  else $error("credit conservation: pool %0d below the %0d credits outstanding", pool_used,
              outstanding_sum);

  a_pool_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_q == SETTLE |-> longint'(pool_used) == outstanding_sum)
  else $error("credit conservation: pool %0d, %0d credits outstanding", pool_used, outstanding_sum);

  a_pool_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pool_used <= USED_WIDTH'(cfg.credit_pool))
  else $error("credit conservation: pool %0d above CREDIT_POOL", pool_used);

  a_class_sum :
  assert property (@(posedge clk) disable iff (!rst_n) longint'(pool_used) == class_sum)
  else $error("credit conservation: pool %0d, classes %0d", pool_used, class_sum);

endmodule
