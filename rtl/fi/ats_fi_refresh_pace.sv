// Refresh sweep pacing

module ats_fi_refresh_pace
  import ats_pkg::*;
#(
    parameter int STEP_WIDTH = 10,
    parameter int TOKEN_WIDTH = 5,
    parameter int BEHIND = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   enable,
    input  logic [TIMER_WIDTH-1:0] refresh_interval,
    input  logic                   step,
    output logic                   due,
    output logic                   behind
);

  localparam int PASS_WIDTH = TIMER_WIDTH + 1;
  localparam int SUM_WIDTH = PASS_WIDTH + 2;
  localparam logic [SUM_WIDTH-1:0] STEPS = SUM_WIDTH'(1 << STEP_WIDTH);
  localparam logic [TOKEN_WIDTH-1:0] TOKEN_MAX = '1;

  logic [ PASS_WIDTH-1:0] interval;
  logic [ PASS_WIDTH-1:0] pass_q;
  logic                   saturated_q;
  logic [ PASS_WIDTH-1:0] phase_q;
  logic [  SUM_WIDTH-1:0] phase_sum;
  logic [  SUM_WIDTH-1:0] phase_over;
  logic                   token;
  logic [TOKEN_WIDTH-1:0] tokens_q;

  // A pass of every step takes seven eighths of the interval, which leaves
  // an eighth for a sweep that has fallen behind to catch up
  assign interval = (refresh_interval == '0) ? PASS_WIDTH'(1 << TIMER_WIDTH) :
      PASS_WIDTH'(refresh_interval);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q      <= PASS_WIDTH'(1 << TIMER_WIDTH);
      saturated_q <= 1'b0;
    end else begin
      pass_q      <= interval - (interval >> 3);
      saturated_q <= STEPS >= SUM_WIDTH'(pass_q);
    end
  end

  // Steps are spread evenly over the pass: a token falls due each time the
  // phase passes the pass length. An interval too short for one step a cycle
  // gives a token every cycle.
  assign phase_sum = SUM_WIDTH'(phase_q) + STEPS;
  assign phase_over = phase_sum - SUM_WIDTH'(pass_q);
  assign token = enable && (saturated_q || !phase_over[SUM_WIDTH-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q  <= '0;
      tokens_q <= '0;
    end else begin
      if (enable) begin
        if (saturated_q) phase_q <= '0;
        else phase_q <= token ? PASS_WIDTH'(phase_over) : PASS_WIDTH'(phase_sum);
      end
      if (token && !step && tokens_q != TOKEN_MAX) tokens_q <= tokens_q + 1'b1;
      else if (step && !token) tokens_q <= tokens_q - 1'b1;
    end
  end

  assign due = (tokens_q != '0);
  assign behind = (tokens_q >= TOKEN_WIDTH'(BEHIND));

endmodule
