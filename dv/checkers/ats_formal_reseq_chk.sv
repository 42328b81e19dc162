// Resequencer unicast order and single release checker

module ats_formal_reseq_chk #(
    parameter int CELL_ID_WIDTH = 11,
    parameter int FLOW_WIDTH = 9,
    parameter int SEQ_WIDTH = ats_pkg::SEQ_WIDTH
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cell_valid,
    input logic [CELL_ID_WIDTH-1:0] cell_id,
    input logic [SEQ_WIDTH-1:0]     cell_seq,
    input logic                     release_valid,
    input logic                     release_ready,
    input logic                     release_has_cell,
    input logic [CELL_ID_WIDTH-1:0] release_cell_id,
    input logic                     release_mcast,
    input logic [FLOW_WIDTH-1:0]    release_index,
    input logic                     release_gap,
    input logic                     release_drop
);

  localparam int NUM_FLOWS = 1 << FLOW_WIDTH;
  localparam int CELL_IDS = 1 << CELL_ID_WIDTH;
  localparam int SEQ_HALF = 1 << (SEQ_WIDTH - 1);

  // Ghost: cells held, their sequence numbers, and the last number released per flow
  logic held_q[CELL_IDS];
  logic [SEQ_WIDTH-1:0] seq_of_q[CELL_IDS];
  logic released_any_q[NUM_FLOWS];
  logic [SEQ_WIDTH-1:0] last_seq_q[NUM_FLOWS];

  logic release_now;
  logic deliver_now;
  logic [SEQ_WIDTH-1:0] release_seq;
  logic [SEQ_WIDTH-1:0] release_step;
  int release_flow;

  assign release_now = release_valid && release_ready && release_has_cell;
  assign deliver_now = release_now && !release_mcast && !release_drop;
  assign release_seq = seq_of_q[release_cell_id];
  assign release_flow = int'(release_index);
  assign release_step = release_seq - last_seq_q[release_flow];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < CELL_IDS; index++) held_q[index] <= 1'b0;
      for (int index = 0; index < NUM_FLOWS; index++) released_any_q[index] <= 1'b0;
    end else begin
      if (release_now) held_q[release_cell_id] <= 1'b0;
      if (cell_valid) begin
        held_q[cell_id]   <= 1'b1;
        seq_of_q[cell_id] <= cell_seq;
      end
      if (deliver_now) begin
        released_any_q[release_flow] <= 1'b1;
        last_seq_q[release_flow]     <= release_seq;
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
      int'(release_step) <= SEQ_HALF)
  else $error("reseq: flow %0d released %0d after %0d, not ahead", release_flow, release_seq,
              last_seq_q[release_flow]);

endmodule
