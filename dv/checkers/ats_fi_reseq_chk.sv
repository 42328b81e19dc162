// Resequencer checker

module ats_fi_reseq_chk
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FLOWS = 512,
    parameter int NUM_PLANES = 8,
    parameter int FLOW_INDEX_WIDTH = $clog2(NUM_FLOWS),
    parameter int PLANE_INDEX_WIDTH = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1
) (
    input logic clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic init_done,

    // Outputs
    input logic           release_valid,
    input logic           release_ready,
    input reseq_release_t release_data,
    input logic           loss_valid,
    input logic           loss_ready,
    input credit_end_t    loss,

    // Release engine
    input logic                                                         pop,
    // Only the flow and the drop flag of a released cell are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input reseq_release_t                                               pop_cell,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [       SEQ_WIDTH-1:0]                        pop_seq,
    input logic                                                         pop_flush,
    input logic                                                         flush_close,
    input logic           [FLOW_INDEX_WIDTH-1:0]                        flush_flow,
    input logic                                                         skip_applied,
    input logic           [FLOW_INDEX_WIDTH-1:0]                        skip_flow,
    input logic                                                         act_valid,
    input logic           [FLOW_INDEX_WIDTH-1:0]                        act_flow,
    input logic           [      NUM_PLANES-1:0]                        act_head_valid,
    input logic           [       NUM_FLOWS-1:0][       NUM_PLANES-1:0] busy,
    input logic           [                 1:0]                        head_set_en,
    input logic           [                 1:0][PLANE_INDEX_WIDTH-1:0] head_set_plane,
    input logic                                                         busy_clear_en,

    // Multicast events and sweep
    input logic cell_valid,
    input logic cell_mcast,
    input logic event_fifo_ready,
    input logic status_valid,
    input source_status_t status,
    input logic skip_valid,
    input logic [FLOW_INDEX_WIDTH-1:0] skip_request_flow,
    input logic [SEQ_WIDTH-1:0] skip_request_seq
);

  // Handshakes
  ats_common_handshake_chk #(
      .WIDTH($bits(reseq_release_t))
  ) u_release_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(release_valid),
      .ready(release_ready),
      .data (release_data)
  );

  ats_common_handshake_chk #(
      .WIDTH($bits(credit_end_t))
  ) u_loss_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(loss_valid),
      .ready(loss_ready),
      .data (loss)
  );

  // Nothing leaves before the clearing sweep is done
  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !release_valid && !loss_valid)
  else $error("reseq: output during initialization");

  // Expected number of every flow, kept apart from the design: a release
  // carries it and advances it, a declared loss advances it, and a dropped
  // cell lies behind it
  logic [SEQ_WIDTH-1:0] model_q[NUM_FLOWS];
  logic [FLOW_INDEX_WIDTH-1:0] pop_flow;

  assign pop_flow = FLOW_INDEX_WIDTH'(pop_cell.index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) model_q[flow] <= '0;
    end else begin
      if (pop && !pop_cell.drop) model_q[pop_flow] <= pop_seq + 1'b1;
      if (skip_applied) model_q[skip_flow] <= model_q[skip_flow] + 1'b1;
      if (flush_close) model_q[flush_flow] <= '0;
    end
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !pop_cell.drop |-> pop_seq == model_q[pop_flow])
  else $error("reseq: flow %0d released %0d, expected %0d", pop_flow, pop_seq, model_q[pop_flow]);

  a_drop_behind :
  assert property (@(posedge clk) disable iff (!rst_n) pop && pop_cell.drop && !pop_flush |-> seq_after(
      model_q[pop_flow], pop_seq
  ))
  else
    $error(
        "reseq: flow %0d dropped %0d, which is not behind %0d", pop_flow, pop_seq, model_q[pop_flow]
    );

  a_one_action :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && skip_applied))
  else $error("reseq: release and loss in one cycle");

  // A flush close leaves no cell of the flow behind and is alone in its cycle
  a_flush_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n) flush_close |-> !pop && !skip_applied)
  else $error("reseq: flush close of flow %0d with a release or loss", flush_flow);

  a_flush_close_empty :
  assert property (@(posedge clk) disable iff (!rst_n) flush_close |=> busy[$past(flush_flow)] == '0)
  else $error("reseq: flow %0d closed by its flush with cells listed", flush_flow);

  // Heads held by the active flow are of lists marked busy
  a_head_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_valid |-> (act_head_valid & ~busy[act_flow]) == '0)
  else $error("reseq: active flow %0d holds a head of an empty list", act_flow);

  // Two new heads in one cycle are on different planes, so their banks differ
  a_head_set_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_set_en == 2'b11 |-> head_set_plane[0] != head_set_plane[1])
  else $error("reseq: two new heads on plane %0d", head_set_plane[0]);

  a_busy_clear_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(busy_clear_en))
  else $error("reseq: unknown busy clear");

  // The multicast event FIFO holds one event per buffer cell and plane
  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid && cell_mcast |-> event_fifo_ready)
  else $error("reseq: multicast event FIFO full");

  // Loss only below the source's reported next number, as last reported
  logic                        report_valid_q[NUM_FLOWS];
  logic [       SEQ_WIDTH-1:0] report_q      [NUM_FLOWS];
  logic [FLOW_INDEX_WIDTH-1:0] status_flow;

  assign status_flow = FLOW_INDEX_WIDTH'({status.src_fi, status.traffic_class});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) report_valid_q[flow] <= 1'b0;
    end else begin
      if (status_valid) begin
        report_valid_q[status_flow] <= 1'b1;
        report_q[status_flow]       <= status.next_seq;
      end
    end
  end

  a_skip_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_valid |-> report_valid_q[skip_request_flow] &&
                     seq_after(
      report_q[skip_request_flow], skip_request_seq
  ))
  else
    $error(
        "reseq: loss of %0d on flow %0d not below the reported next number",
        skip_request_seq,
        skip_request_flow
    );

endmodule
