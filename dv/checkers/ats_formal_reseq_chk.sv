// Resequencer order, single release and loss bound checker

module ats_formal_reseq_chk #(
    parameter int NUM_FI = 4,
    parameter int CELL_ID_WIDTH = 11,
    parameter int FLOW_WIDTH = 9,
    parameter int SEQ_WIDTH = ats_pkg::SEQ_WIDTH,
    parameter int TIMER_WIDTH = ats_pkg::TIMER_WIDTH,
    // Cycles allowed beyond the loss timeout and two sweep periods
    parameter int SLACK = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_done,
    input logic [TIMER_WIDTH-1:0]   loss_timeout,
    input logic                     cell_valid,
    input logic [CELL_ID_WIDTH-1:0] cell_id,
    input logic                     cell_mcast,
    input logic [FLOW_WIDTH-1:0]    cell_flow,
    input logic [SEQ_WIDTH-1:0]     cell_seq,
    input logic                     release_valid,
    input logic                     release_ready,
    input logic                     release_has_cell,
    input logic [CELL_ID_WIDTH-1:0] release_cell_id,
    input logic                     release_mcast,
    input logic [FLOW_WIDTH-1:0]    release_index,
    input logic                     release_gap,
    input logic                     release_drop,
    input logic                     status_valid,
    input logic [FLOW_WIDTH-1:0]    status_flow,
    input logic [SEQ_WIDTH-1:0]     status_next,
    input logic                     pop_valid,
    input logic [FLOW_WIDTH-1:0]    pop_flow,
    input logic [SEQ_WIDTH-1:0]     pop_seq,
    input logic                     pop_stale,
    input logic                     pop_flush,
    input logic                     flush_close,
    input logic [FLOW_WIDTH-1:0]    flush_flow,
    input logic                     skip_valid,
    input logic [FLOW_WIDTH-1:0]    skip_flow,
    input logic [SEQ_WIDTH-1:0]     skip_seq,
    input logic                     engine_free
);

  localparam int NUM_FLOWS = 1 << FLOW_WIDTH;
  localparam int CELL_IDS = 1 << CELL_ID_WIDTH;
  localparam int SEQ_HALF = 1 << (SEQ_WIDTH - 1);
  localparam int SWEEP_PERIOD = NUM_FI * 8;
  localparam int WAIT_WIDTH = TIMER_WIDTH + 2;

  function automatic logic seq_after(input logic [SEQ_WIDTH-1:0] a, input logic [SEQ_WIDTH-1:0] b);
    logic [SEQ_WIDTH-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[SEQ_WIDTH-1];
  endfunction

  // Ghost cells held, with their flow and number
  logic held_q[CELL_IDS];
  logic unicast_q[CELL_IDS];
  logic [FLOW_WIDTH-1:0] flow_of_q[CELL_IDS];
  logic [SEQ_WIDTH-1:0] seq_of_q[CELL_IDS];

  // Ghost flows: expected number, last number at the port, last report
  logic [SEQ_WIDTH-1:0] expect_q[NUM_FLOWS];
  logic released_any_q[NUM_FLOWS];
  logic [SEQ_WIDTH-1:0] last_seq_q[NUM_FLOWS];
  logic report_valid_q[NUM_FLOWS];
  logic [SEQ_WIDTH-1:0] report_q[NUM_FLOWS];

  logic release_now;
  logic deliver_now;
  logic [SEQ_WIDTH-1:0] release_seq;
  logic [SEQ_WIDTH-1:0] release_step;
  int release_flow;
  int pop_index;
  int skip_index;
  int flush_index;

  assign release_now = release_valid && release_ready && release_has_cell;
  assign deliver_now = release_now && !release_mcast && !release_drop;
  assign release_seq = seq_of_q[release_cell_id];
  assign release_flow = int'(release_index);
  assign release_step = release_seq - last_seq_q[release_flow];
  assign pop_index = int'(pop_flow);
  assign skip_index = int'(skip_flow);
  assign flush_index = int'(flush_flow);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < CELL_IDS; index++) held_q[index] <= 1'b0;
      for (int index = 0; index < NUM_FLOWS; index++) begin
        expect_q[index]       <= '0;
        released_any_q[index] <= 1'b0;
        report_valid_q[index] <= 1'b0;
      end
    end else begin
      if (release_now) held_q[release_cell_id] <= 1'b0;
      if (cell_valid) begin
        held_q[cell_id]    <= 1'b1;
        unicast_q[cell_id] <= !cell_mcast;
        flow_of_q[cell_id] <= cell_flow;
        seq_of_q[cell_id]  <= cell_seq;
      end
      if (deliver_now) begin
        released_any_q[release_flow] <= 1'b1;
        last_seq_q[release_flow]     <= release_seq;
      end
      if (pop_valid && !pop_stale) expect_q[pop_index] <= expect_q[pop_index] + 1'b1;
      if (skip_valid) expect_q[skip_index] <= expect_q[skip_index] + 1'b1;
      if (status_valid && init_done) begin
        report_valid_q[status_flow] <= 1'b1;
        report_q[status_flow]       <= status_next;
      end
      // A flushed flow starts again from 0 with no report and no release
      if (flush_close) begin
        expect_q[flush_index]       <= '0;
        released_any_q[flush_index] <= 1'b0;
        report_valid_q[flush_index] <= 1'b0;
      end
    end
  end

  // Input rule: the egress names a cell again only after its release
  a_cell_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_valid |-> !held_q[cell_id] || (release_now && release_cell_id == cell_id))
  else $error("reseq: cell %0d written again while held", cell_id);

  // Every released cell was held and is released once
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_now |-> held_q[release_cell_id])
  else $error("reseq: cell %0d released but not held", release_cell_id);

  // Unicast cells leave in sequence, with a gap only where numbers were declared lost
  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver_now && released_any_q[release_flow] && !release_gap |-> release_step == 1)
  else $error("reseq: flow %0d released %0d after %0d", release_flow, release_seq,
              last_seq_q[release_flow]);

  a_release_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver_now && released_any_q[release_flow] |-> release_step != 0 &&
      int'(release_step) < SEQ_HALF)
  else $error("reseq: flow %0d released %0d after %0d, not ahead", release_flow, release_seq,
              last_seq_q[release_flow]);

  // Each number is popped or declared lost exactly once, in order
  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_stale |-> pop_seq == expect_q[pop_index])
  else $error("reseq: flow %0d popped %0d, expected %0d", pop_index, pop_seq,
              expect_q[pop_index]);

  a_skip_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_valid |-> skip_seq == expect_q[skip_index])
  else $error("reseq: flow %0d declared %0d lost, expected %0d", skip_index, skip_seq,
              expect_q[skip_index]);

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop_valid && skip_valid))
  else $error("reseq: pop and loss declaration in one cycle");

  // A number is declared lost only below the source's report
  a_skip_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_valid |-> report_valid_q[skip_index] && seq_after(report_q[skip_index], skip_seq))
  else $error("reseq: flow %0d declared %0d lost ahead of its report", skip_index, skip_seq);

  // A dropped cell is behind its flow
  a_stale_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && pop_stale && !pop_flush |-> seq_after(expect_q[pop_index], pop_seq))
  else $error("reseq: flow %0d dropped %0d, not behind %0d", pop_index, pop_seq,
              expect_q[pop_index]);

  // Wait of each flow on its expected number while a later unicast cell is
  // held and the report is past the number. Cycles in which the output or
  // loss FIFO holds the engine back are not counted.
  logic waiting[NUM_FLOWS];
  logic [WAIT_WIDTH-1:0] wait_q[NUM_FLOWS];
  logic [WAIT_WIDTH-1:0] bound;

  assign bound = WAIT_WIDTH'(loss_timeout) + WAIT_WIDTH'(2 * SWEEP_PERIOD + SLACK);

  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow++) waiting[flow] = 1'b0;
    for (int index = 0; index < CELL_IDS; index++) begin
      if (held_q[index] && unicast_q[index] &&
          seq_after(seq_of_q[index], expect_q[flow_of_q[index]])) begin
        waiting[flow_of_q[index]] = 1'b1;
      end
    end
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      waiting[flow] = waiting[flow] && report_valid_q[flow] &&
          seq_after(report_q[flow], expect_q[flow]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int flow = 0; flow < NUM_FLOWS; flow++) wait_q[flow] <= '0;
    end else begin
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        if ((pop_valid && !pop_stale && pop_index == flow) || (skip_valid && skip_index == flow) ||
            !waiting[flow] || loss_timeout == '0) begin
          wait_q[flow] <= '0;
        end else if (engine_free && wait_q[flow] <= bound) begin
          wait_q[flow] <= wait_q[flow] + 1'b1;
        end
      end
    end
  end

  // A blocked number is released or declared lost within the bound
  for (genvar flow = 0; flow < NUM_FLOWS; flow++) begin : gen_progress
    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[flow] <= bound)
    else $error("reseq: flow %0d waited %0d cycles for %0d", flow, wait_q[flow], expect_q[flow]);
  end

endmodule
