// VOQ scheduler checker

module ats_fi_voq_sched_chk
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int STEP_SLOTS = 8,
    parameter int SLOT_WIDTH = 4,
    parameter int DEQ_LATENCY = BM_DEQ_LATENCY
) (
    input logic                                  clk,
    input logic                                  rst_n,
    // Only some fields of the frame, allocation and response are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_t                                frame,
    input logic                                  alloc_valid,
    input spray_alloc_t                          alloc,
    input logic         [            NUM_FI-1:0] room,
    input logic         [       NUM_CLASSES-1:0] mcast_ok,
    input logic                                  deq_valid,
    input logic                                  credit_nonzero,
    input logic                                  stamp_valid,
    input logic                                  info_in_ready,
    input logic                                  rsp_valid,
    input dequeue_rsp_t                          rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  info_out_valid,
    input logic                                  info_mcast,
    input logic         [       FI_ID_WIDTH-1:0] info_dst_fi,
    input logic         [       CLASS_WIDTH-1:0] info_class,
    input logic                                  out_in_ready,
    input logic                                  desc_valid,
    input logic                                  close,
    input logic                                  free_node_valid,
    input logic                                  fresh_left,
    input logic                                  free_push,
    input logic                                  free_in_ready,
    input logic                                  adjust_valid,
    input logic         [CREDIT_COUNT_WIDTH-1:0] adjust_sub,
    input logic         [CREDIT_COUNT_WIDTH-1:0] adjust_balance,
    input logic                                  state_write,
    input logic         [        SLOT_WIDTH-1:0] end_count,
    input logic                                  discard_push,
    input logic                                  discard_in_ready,
    input logic                                  entry_push,
    input logic                                  entry_in_ready,
    input logic                                  entry_valid,
    input logic                                  entry_ready,
    input ctrl_entry_t                           entry
);

  // Issue: one cell per data slot, against credit and plane room
  a_issue_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> $past(frame.data_slot))
  else $error("voq_sched: cell picked outside a data slot");

  a_issue_credit :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc.mcast |-> credit_nonzero)
  else $error("voq_sched: unicast cell issued without credit");

  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc.mcast |-> room[alloc.dst_fi[$clog2(
      NUM_FI
  )-1:0]])
  else $error("voq_sched: cell issued to a destination without room");

  a_issue_consent :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc.mcast |-> mcast_ok[alloc.traffic_class])
  else $error("voq_sched: multicast cell issued without the spray's consent");

  a_issue_dequeue :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid == deq_valid)
  else $error("voq_sched: allocation and dequeue apart");

  // Dequeue responses pair with their stamps, at the latency the scheduler
  // was built for
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> ##DEQ_LATENCY rsp_valid)
  else $error("voq_sched: dequeue not answered at the built latency");

  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(deq_valid, DEQ_LATENCY))
  else $error("voq_sched: dequeue answer at other than the built latency");

  a_info_room :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_valid |-> info_in_ready)
  else $error("voq_sched: stamp queue overflow");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> info_out_valid)
  else $error("voq_sched: dequeue response with nothing issued");

  a_rsp_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> rsp.voq.mcast == info_mcast && rsp.voq.traffic_class == info_class &&
      (info_mcast || rsp.voq.dst_fi == info_dst_fi))
  else $error("voq_sched: dequeue response for another queue");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> out_in_ready)
  else $error("voq_sched: descriptor queue overflow");

  a_desc_slot :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> frame.data_slot)
  else $error("voq_sched: descriptor outside a data slot");

  // Step lists never run out of nodes, and the free queue never fills
  a_node_free :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> free_node_valid || fresh_left)
  else $error("voq_sched: step list out of nodes");

  a_free_room :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_in_ready)
  else $error("voq_sched: free node queue overflow");

  // A return never takes more than the balance
  a_return_balance :
  assert property (@(posedge clk) disable iff (!rst_n) adjust_valid |-> adjust_sub <= adjust_balance)
  else $error("voq_sched: return larger than the balance");

  a_step_slots :
  assert property (@(posedge clk) disable iff (!rst_n) state_write |-> end_count <= SLOT_WIDTH'(STEP_SLOTS))
  else $error("voq_sched: more step ends than slots");

  // Entry queues
  a_discard_room :
  assert property (@(posedge clk) disable iff (!rst_n) discard_push |-> discard_in_ready)
  else $error("voq_sched: discard queue overflow, a discard would be lost");

  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_push |-> entry_in_ready)
  else $error("voq_sched: entry queue overflow");

  a_entry_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid |-> entry.entry_type inside {ENTRY_REQUEST, ENTRY_STATUS, ENTRY_DISCARD})
  else $error("voq_sched: entry of a type the scheduler does not own");

  ats_common_handshake_chk #(
      .WIDTH($bits(ctrl_entry_t))
  ) u_entry_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(entry_valid),
      .ready(entry_ready),
      .data (entry)
  );

endmodule
