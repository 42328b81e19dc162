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
    input  logic                          adjust_clear,
    input  logic                          adjust_ahead_valid,
    input  logic [         VOQ_WIDTH-1:0] adjust_ahead_voq,
    input  logic [CREDIT_COUNT_WIDTH-1:0] adjust_add,
    input  logic [CREDIT_COUNT_WIDTH-1:0] adjust_sub,
    input  logic [         VOQ_WIDTH-1:0] read_voq,
    output logic [CREDIT_COUNT_WIDTH-1:0] read_balance,
    output logic                          read_pending,
    input  logic [         VOQ_WIDTH-1:0] check_voq,
    output logic                          check_nonzero,
    output logic                          check_one,
    input  logic                          take_valid,
    output logic [          NUM_VOQS-1:0] has_credit
);

  logic [          NUM_VOQS-1:0][CREDIT_COUNT_WIDTH-1:0] balance_q;
  logic [          NUM_VOQS-1:0]                         nonzero;
  logic [          NUM_VOQS-1:0]                         above_one;
  logic [          NUM_VOQS-1:0]                         is_one;
  logic [          NUM_VOQS-1:0]                         is_two;
  logic [          NUM_VOQS-1:0]                         taken_here;
  logic                                                  take;
  logic                                                  take_q;
  logic [         VOQ_WIDTH-1:0]                         take_voq_q;
  logic                                                  check_taken;
  logic                                                  read_taken;
  logic [CREDIT_COUNT_WIDTH-1:0]                         read_latest;
  logic                                                  same;
  logic                                                  same_q;
  logic [         VOQ_WIDTH-1:0]                         adjust_voq_q;
  logic [CREDIT_COUNT_WIDTH-1:0]                         adjusted;
  logic [CREDIT_COUNT_WIDTH-1:0]                         taken_old;
  logic [CREDIT_COUNT_WIDTH-1:0]                         adjust_old_q;

  // Flag every balance, so that the checks select one bit
  always_comb begin
    for (int v = 0; v < NUM_VOQS; v++) begin
      nonzero[v]    = (balance_q[v] != '0);
      above_one[v]  = (balance_q[v][CREDIT_COUNT_WIDTH-1:1] != '0);
      is_one[v]     = (balance_q[v] == CREDIT_COUNT_WIDTH'(1));
      is_two[v]     = (balance_q[v] == CREDIT_COUNT_WIDTH'(2));
      taken_here[v] = take_q && (take_voq_q == VOQ_WIDTH'(v));
    end
  end

  // A take is written a cycle later, so every read counts the take in flight
  assign check_taken = take_q && (take_voq_q == check_voq);
  assign read_taken = take_q && (take_voq_q == read_voq);
  assign read_latest = balance_q[read_voq] - CREDIT_COUNT_WIDTH'(read_taken);
  assign check_nonzero = check_taken ? above_one[check_voq] : nonzero[check_voq];
  assign check_one = check_taken ? is_two[check_voq] : is_one[check_voq];
  // Read the engine's balance a cycle ahead. A take committed in that cycle is
  // passed beside it as a pending credit, because the commit is late. No
  // adjustment can meet the read, since the engine holds one operation per VOQ.
  always_ff @(posedge clk) begin
    read_balance <= read_latest;
    read_pending <= take && (check_voq == read_voq);
  end
  assign take = take_valid && check_nonzero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
    end else begin
      take_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) take_voq_q <= check_voq;
  end

  // A take and an adjustment of one VOQ in one cycle merge into one write
  assign same = same_q && adjust_valid;
  assign adjusted = adjust_clear ? '0 : adjust_old_q + adjust_add - adjust_sub - CREDIT_COUNT_WIDTH'(same);

  // Read the balance to adjust a cycle ahead. Only a take can write it in
  // between, because the engine adjusts each VOQ once in its pipeline. The
  // VOQ is held in a register of its own, since the write decode loads it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      same_q <= 1'b0;
    end else begin
      same_q <= take && (check_voq == adjust_ahead_voq);
    end
  end

  always_ff @(posedge clk) begin
    if (adjust_ahead_valid) begin
      adjust_voq_q <= adjust_ahead_voq;
      adjust_old_q <= balance_q[adjust_ahead_voq] -
          CREDIT_COUNT_WIDTH'(take_q && take_voq_q == adjust_ahead_voq);
    end
  end
  assign taken_old = balance_q[take_voq_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance_q <= '0;
    end else begin
      if (take_q && !same) balance_q[take_voq_q] <= taken_old - 1'b1;
      if (adjust_valid) balance_q[adjust_voq_q] <= adjusted;
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_VOQS; v++) has_credit[v] = nonzero[v] && !(taken_here[v] && is_one[v]);
  end

endmodule
