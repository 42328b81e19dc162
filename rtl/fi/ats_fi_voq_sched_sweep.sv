// Scheduler grant lifetime sweep

module ats_fi_voq_sched_sweep
  import ats_pkg::*;
#(
    parameter int NUM_UNICAST   = 512,
    parameter int RETURN_DEPTH  = 4,
    parameter int UNICAST_WIDTH = $clog2(NUM_UNICAST)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic [  TIMER_WIDTH-1:0]                    grant_lifetime,
    input  logic [  NUM_UNICAST-1:0]                    has_credit,
    input  logic [              1:0]                    used_set_valid,
    input  logic [              1:0][UNICAST_WIDTH-1:0] used_set_voq,
    output logic                                        return_valid,
    output logic [UNICAST_WIDTH-1:0]                    return_voq,
    input  logic                                        return_take,
    output logic                                        poke_valid,
    output logic [UNICAST_WIDTH-1:0]                    poke_voq,
    output logic [  NUM_UNICAST-1:0]                    used
);

  // The sweep visits one VOQ per cycle over a power-of-two period, so the
  // lifetime converts to whole periods by a shift
  localparam int PERIOD_SHIFT = UNICAST_WIDTH;
  localparam int AGE_WIDTH = TIMER_WIDTH - PERIOD_SHIFT + 1;

  logic [           NUM_UNICAST-1:0] used_q;
  logic [           NUM_UNICAST-1:0] used_set;
  logic [         UNICAST_WIDTH-1:0] visit_q;
  logic                              first_pass_q;
  logic                              visit_ok;
  logic                              check_valid_q;
  logic [         UNICAST_WIDTH-1:0] check_voq_q;
  logic                              check_used_q;
  logic                              check_credit_q;
  logic                              check_first_q;
  logic [             AGE_WIDTH-1:0] age_rdata;
  logic [             AGE_WIDTH-1:0] age;
  logic [             AGE_WIDTH-1:0] age_next;
  logic [             AGE_WIDTH-1:0] threshold_q;
  logic                              expired;
  // A full return queue drops the request, which comes again a period later
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              return_in_ready;
  logic [$clog2(RETURN_DEPTH+1)-1:0] return_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign visit_ok = (int'(visit_q) < NUM_UNICAST);

  always_comb begin
    used_set = '0;
    for (int s = 0; s < 2; s++) if (used_set_valid[s]) used_set[used_set_voq[s]] = 1'b1;
  end

  // Visit, and clear the used flag it reads; a use in the same cycle wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q         <= '0;
      visit_q        <= '0;
      first_pass_q   <= 1'b1;
      check_valid_q  <= 1'b0;
      check_used_q   <= 1'b0;
      check_credit_q <= 1'b0;
      check_first_q  <= 1'b0;
      threshold_q    <= '0;
    end else begin
      used_q <= used_q | used_set;
      if (visit_ok) used_q[visit_q] <= used_set[visit_q];
      visit_q <= visit_q + 1'b1;
      if (visit_q == '1) first_pass_q <= 1'b0;
      check_valid_q <= visit_ok;
      check_used_q <= visit_ok && used_q[visit_q];
      check_credit_q <= visit_ok && has_credit[visit_q];
      check_first_q <= first_pass_q;
      threshold_q    <= AGE_WIDTH'(({1'b0, grant_lifetime} + (TIMER_WIDTH + 1)'((1 << PERIOD_SHIFT) - 1))
                                   >> PERIOD_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    check_voq_q <= visit_q;
  end

  // Age in whole periods without use while credit is held
  ats_ram_1r1w #(
      .DATA_WIDTH(AGE_WIDTH),
      .DEPTH     (NUM_UNICAST)
  ) u_age (
      .clk    (clk),
      .rd_en  (visit_ok),
      .rd_addr(visit_q),
      .rd_data(age_rdata),
      .wr_en  (check_valid_q),
      .wr_addr(check_voq_q),
      .wr_data(age_next)
  );

  assign age = check_first_q ? '0 : age_rdata;

  always_comb begin
    age_next = '0;
    if (!check_used_q && check_credit_q) age_next = (age == '1) ? age : age + 1'b1;
  end

  assign expired = check_valid_q && !check_used_q && check_credit_q && (age_next >= threshold_q);

  ats_fifo_flop #(
      .WIDTH(UNICAST_WIDTH),
      .DEPTH(RETURN_DEPTH)
  ) u_returns (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (expired),
      .in_ready (return_in_ready),
      .in_data  (check_voq_q),
      .out_valid(return_valid),
      .out_ready(return_take),
      .out_data (return_voq),
      .count    (return_count)
  );

  // Look again at every VOQ holding credit, for requests that waited on
  // step slots
  assign used = used_q;
  assign poke_valid = check_valid_q && check_credit_q;
  assign poke_voq = check_voq_q;

endmodule
