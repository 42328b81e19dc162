// Scheduler grant intake and operation choice

module ats_fi_voq_sched_intake
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int GRANT_DEPTH = 4,
    parameter int NUM_UNICAST = NUM_FI * NUM_CLASSES,
    parameter int QUEUE_WIDTH = $clog2(NUM_UNICAST + NUM_CLASSES),
    parameter int UNICAST_WIDTH = $clog2(NUM_UNICAST),
    parameter int PIPE_STAGES = 5
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Grant entries and session flushes
    input  logic                                             grant_valid,
    input  logic [     UNICAST_WIDTH-1:0]                    grant_voq,
    input  logic [CREDIT_COUNT_WIDTH-1:0]                    grant_total,
    output logic                                             grant_dropped,
    input  logic                                             flush_valid,
    input  logic [       FI_ID_WIDTH-1:0]                    flush_dest,
    output logic                                             flush_ready,
    // Returns due and queues wanting service
    input  logic                                             return_valid,
    input  logic [     UNICAST_WIDTH-1:0]                    return_voq,
    output logic                                             return_take,
    input  logic                                             want_pick_valid,
    input  logic [       QUEUE_WIDTH-1:0]                    want_pick_voq,
    output logic                                             want_pick_take,
    // Operations in the pipeline
    input  logic [       PIPE_STAGES-1:0]                    pipe_valid,
    input  logic [       PIPE_STAGES-1:0][  QUEUE_WIDTH-1:0] pipe_voq,
    // Chosen operation
    output logic                                             choice_valid,
    output logic                                             choice_grant,
    output logic                                             choice_flush,
    output logic                                             choice_return,
    output logic [       QUEUE_WIDTH-1:0]                    choice_voq,
    output logic [CREDIT_COUNT_WIDTH-1:0]                    choice_total,
    // Returns in flight hold the issue of their VOQ
    output logic [       PIPE_STAGES-1:0]                    hold_valid,
    output logic [       PIPE_STAGES-1:0][UNICAST_WIDTH-1:0] hold_voq
);

  localparam int CNT = CREDIT_COUNT_WIDTH;
  localparam int GRANT_WIDTH = 1 + UNICAST_WIDTH + CNT;
  // Cycles from taking a flush to queueing its operations, so every grant
  // entry of the destination that passed the hub's session filter is queued
  // ahead of them
  localparam logic [1:0] FLUSH_DELAY = 2'd2;

  logic                             grant_in_ready;
  logic                             grant_out_valid;
  logic [        UNICAST_WIDTH-1:0] grant_head_voq;
  logic [                  CNT-1:0] grant_head_total;
  logic                             grant_head_flush;
  logic                             grant_pop;
  logic [          GRANT_WIDTH-1:0] grant_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(GRANT_DEPTH+1)-1:0] grant_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             grant_push;
  logic [          GRANT_WIDTH-1:0] grant_push_data;
  logic                             flush_active_q;
  logic [          FI_ID_WIDTH-1:0] flush_dest_q;
  logic [          CLASS_WIDTH-1:0] flush_class_q;
  logic [                      1:0] flush_delay_q;
  logic                             flush_push;

  // Queue the flush operations of a destination behind its last grants. A
  // flush operation takes the slot of a grant arriving in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_active_q <= 1'b0;
      flush_class_q  <= '0;
      flush_delay_q  <= '0;
    end else begin
      if (flush_valid && flush_ready) begin
        flush_active_q <= 1'b1;
        flush_class_q  <= '0;
        flush_delay_q  <= '0;
      end else if (flush_active_q && flush_delay_q != FLUSH_DELAY) begin
        flush_delay_q <= flush_delay_q + 1'b1;
      end else if (flush_push) begin
        flush_class_q <= flush_class_q + 1'b1;
        if (flush_class_q == CLASS_WIDTH'(NUM_CLASSES - 1)) flush_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_valid && flush_ready) flush_dest_q <= flush_dest;
  end

  assign flush_ready = !flush_active_q;
  assign flush_push = flush_active_q && flush_delay_q == FLUSH_DELAY && grant_in_ready;
  assign grant_push = flush_push || grant_valid;
  assign grant_push_data = flush_push ? {1'b1, UNICAST_WIDTH'({flush_dest_q, flush_class_q}), CNT'(0)}
                                      : {1'b0, grant_voq, grant_total};

  ats_fifo_flop #(
      .WIDTH(GRANT_WIDTH),
      .DEPTH(GRANT_DEPTH)
  ) u_grants (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_push),
      .in_ready (grant_in_ready),
      .in_data  (grant_push_data),
      .out_valid(grant_out_valid),
      .out_ready(grant_pop),
      .out_data (grant_out_data),
      .count    (grant_count)
  );

  // A grant entry lost to a full queue is harmless, because the grant total
  // comes again with the next refresh
  assign grant_dropped = grant_valid && (!grant_in_ready || flush_push);
  assign {grant_head_flush, grant_head_voq, grant_head_total} = grant_out_data;

  // Compare a VOQ against every operation in the pipeline
  function automatic logic busy(input logic [PIPE_STAGES-1:0] stage_valid,
                                 input logic [PIPE_STAGES-1:0][QUEUE_WIDTH-1:0] stage_voq,
                                 input logic [QUEUE_WIDTH-1:0] voq);
    logic hit;
    hit = 1'b0;
    for (int stage = 0; stage < PIPE_STAGES; stage++) begin
      hit = hit || (stage_valid[stage] && stage_voq[stage] == voq);
    end
    return hit;
  endfunction

  // One operation per cycle, never on a VOQ already in the pipeline. Grants
  // and service take turns when both wait, so refreshed grant entries cannot
  // starve the requests.
  logic grant_ready;
  logic return_ready;
  logic want_ready;
  logic service_turn_q;

  assign grant_ready  = grant_out_valid && !busy(pipe_valid, pipe_voq, QUEUE_WIDTH'(grant_head_voq));
  assign return_ready = return_valid && !busy(pipe_valid, pipe_voq, QUEUE_WIDTH'(return_voq));
  assign want_ready   = want_pick_valid && !busy(pipe_valid, pipe_voq, want_pick_voq);

  // A grant goes first unless it is the service turn and something else
  // waits. The return take is written without the service pick, which comes
  // late from the want set and does not change it.
  logic grant_first;

  assign grant_first = grant_ready && !service_turn_q;
  assign grant_pop = grant_ready && (!service_turn_q || (!return_ready && !want_ready));
  assign return_take = return_ready && !grant_first;
  assign want_pick_take = want_ready && !return_ready && !grant_first;

  always_comb begin
    choice_valid  = 1'b0;
    choice_grant  = 1'b0;
    choice_flush  = 1'b0;
    choice_return = 1'b0;
    choice_voq    = '0;
    choice_total  = '0;
    if (grant_pop) begin
      choice_valid = 1'b1;
      choice_grant = !grant_head_flush;
      choice_flush = grant_head_flush;
      choice_voq   = QUEUE_WIDTH'(grant_head_voq);
      choice_total = grant_head_total;
    end else if (return_ready) begin
      choice_valid  = 1'b1;
      choice_return = 1'b1;
      choice_voq    = QUEUE_WIDTH'(return_voq);
    end else if (want_ready) begin
      choice_valid = 1'b1;
      choice_voq   = want_pick_voq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) service_turn_q <= 1'b0;
    else if (grant_ready && (return_ready || want_ready)) service_turn_q <= !service_turn_q;
  end

  // Returns in flight
  // Keep the returns in a pipeline of their own, so the issue's compare does
  // not load the operation registers, which fan out widely
  logic                                      return_start;
  logic [PIPE_STAGES-1:0]                    return_valid_q;
  logic [PIPE_STAGES-1:0][UNICAST_WIDTH-1:0] return_voq_q;

  assign return_start = choice_valid && (choice_return || choice_flush);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= '0;
    end else begin
      return_valid_q <= {return_valid_q[PIPE_STAGES-2:0], return_start};
    end
  end

  always_ff @(posedge clk) begin
    if (return_start) return_voq_q[0] <= choice_voq[UNICAST_WIDTH-1:0];
    for (int stage = 1; stage < PIPE_STAGES; stage++) begin
      if (return_valid_q[stage-1]) return_voq_q[stage] <= return_voq_q[stage-1];
    end
  end

  assign hold_valid = return_valid_q;
  assign hold_voq   = return_voq_q;

endmodule
