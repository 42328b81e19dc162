// Scheduler credit balances

module ats_fi_voq_sched_credit
  import ats_pkg::*;
#(
    parameter int NUM_VOQS  = 512,
    parameter int VOQ_WIDTH = $clog2(NUM_VOQS)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          adjust_valid,
    input  logic [         VOQ_WIDTH-1:0] adjust_voq,
    input  logic [CREDIT_COUNT_WIDTH-1:0] adjust_add,
    input  logic [CREDIT_COUNT_WIDTH-1:0] adjust_sub,
    input  logic [         VOQ_WIDTH-1:0] read_voq,
    output logic [CREDIT_COUNT_WIDTH-1:0] read_balance,
    input  logic [         VOQ_WIDTH-1:0] check_voq,
    output logic                          check_nonzero,
    output logic                          check_one,
    input  logic                          take_valid,
    output logic [          NUM_VOQS-1:0] has_credit
);

  localparam logic [CREDIT_COUNT_WIDTH-1:0] ONE = CREDIT_COUNT_WIDTH'(1);

  logic [          NUM_VOQS-1:0][CREDIT_COUNT_WIDTH-1:0] balance_q;
  logic [CREDIT_COUNT_WIDTH-1:0]                         adjusted;
  logic [CREDIT_COUNT_WIDTH-1:0]                         checked;
  logic                                                  same;
  logic                                                  take;

  assign read_balance = balance_q[read_voq];
  assign checked = balance_q[check_voq];
  assign check_nonzero = (checked != '0);
  assign check_one = (checked == ONE);
  assign take = take_valid && check_nonzero;

  // A take and an adjustment of one VOQ in one cycle merge into one write
  assign same = take && adjust_valid && (check_voq == adjust_voq);
  assign adjusted = balance_q[adjust_voq] + adjust_add - adjust_sub - CREDIT_COUNT_WIDTH'(same);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance_q <= '0;
    end else begin
      if (take && !same) balance_q[check_voq] <= checked - 1'b1;
      if (adjust_valid) balance_q[adjust_voq] <= adjusted;
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_VOQS; v++) has_credit[v] = (balance_q[v] != '0);
  end

endmodule
