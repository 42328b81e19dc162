// Spray checker

module ats_fi_spray_chk
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int QUEUE_DEPTH = 56,
    parameter int QUEUE_COUNT_WIDTH = 6,
    parameter int RESERVE_WIDTH = 5
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    // Only some fields of the frame, allocation and descriptor are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_t                                                 frame,
    input logic                                                   alloc_valid,
    input spray_alloc_t                                           alloc,
    input logic                                                   alloc_ok,
    input logic         [ NUM_CLASSES-1:0]                        mcast_ok,
    input logic         [      NUM_FI-1:0]                        room,
    input logic                                                   desc_valid,
    input cell_desc_t                                             desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                   pending_in_ready,
    input logic                                                   pending_out_valid,
    input logic                                                   pending_out_mcast,
    input logic         [  NUM_PLANES-1:0]                        link_up,
    input logic         [  NUM_PLANES-1:0]                        purge,
    input logic         [  NUM_PLANES-1:0]                        cell_ready,
    input logic         [      NUM_FI-1:0][       NUM_PLANES-1:0] mask,
    input logic         [  NUM_PLANES-1:0]                        unicast_push,
    input logic         [  NUM_PLANES-1:0]                        unicast_push_ready,
    input logic         [  NUM_PLANES-1:0]                        mcast_push,
    input logic         [  NUM_PLANES-1:0]                        mcast_push_ready,
    input logic         [  NUM_PLANES-1:0][QUEUE_COUNT_WIDTH-1:0] unicast_count,
    input logic         [  NUM_PLANES-1:0][    RESERVE_WIDTH-1:0] unicast_reserved,
    input logic         [  NUM_PLANES-1:0][    RESERVE_WIDTH-1:0] mcast_reserved,
    input logic         [  NUM_PLANES-1:0]                        read_valid,
    input logic         [  NUM_PLANES-1:0]                        free_valid,
    input logic         [  NUM_PLANES-1:0]                        discard_valid,
    input logic         [PLANE_ID_WIDTH:0]                        planes_up,
    input logic         [  NUM_PLANES-1:0]                        beat_valid,
    input cell_beat_t   [  NUM_PLANES-1:0]                        beat
);

  // The arrival-model test drives allocations regardless of room, so it turns
  // this one assertion off
  bit room_rule;
  initial room_rule = !$test$plusargs("spray_arrival_model");

  // Allocations: room, a healthy plane, multicast consent
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n || !room_rule)
      alloc_valid && !alloc.mcast |-> room[alloc.dst_fi[$clog2(
      NUM_FI
  )-1:0]])
  else $error("spray: unicast allocation without room");

  a_alloc_plane :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc.mcast |-> alloc_ok)
  else $error("spray: unicast allocation with no healthy plane");

  a_alloc_consent :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc.mcast |-> mcast_ok[alloc.traffic_class])
  else $error("spray: multicast allocation without consent");

  a_alloc_record :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> pending_in_ready)
  else $error("spray: allocation record queue full");

  // Descriptors follow their allocations in order
  a_desc_expected :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> pending_out_valid)
  else $error("spray: descriptor without an allocation");

  a_desc_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> (desc.cell_type == CELL_MCAST) == pending_out_mcast)
  else $error("spray: descriptor type differs from its allocation");

  a_desc_slot :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> frame.data_slot)
  else $error("spray: descriptor outside a data slot");

  // One release and one discard note per cycle
  a_one_free :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(free_valid))
  else $error("spray: two releases in one cycle");

  a_one_discard :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(discard_valid))
  else $error("spray: two discard notes in one cycle");

  a_planes_up :
  assert property (@(posedge clk) disable iff (!rst_n) planes_up <= (PLANE_ID_WIDTH + 1)'(NUM_PLANES))
  else $error("spray: more planes up than planes");

  for (genvar p = 0; p < NUM_PLANES; p++) begin : gen_plane
    logic [NUM_FI-1:0] column;

    always_comb begin
      for (int d = 0; d < NUM_FI; d++) column[d] = mask[d][p];
    end

    // The plane queue bound is an invariant, never a drop
    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) unicast_count[p] <= QUEUE_COUNT_WIDTH'(QUEUE_DEPTH))
    else $error("spray: plane %0d queue past its bound", p);

    a_unicast_push :
    assert property (@(posedge clk) disable iff (!rst_n) unicast_push[p] |-> unicast_push_ready[p])
    else $error("spray: plane %0d unicast queue overflow", p);

    a_mcast_push :
    assert property (@(posedge clk) disable iff (!rst_n) mcast_push[p] |-> mcast_push_ready[p])
    else $error("spray: plane %0d multicast queue overflow", p);

    a_reserved_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        unicast_reserved[p]
    ) && !$isunknown(
        mcast_reserved[p]
    ))
    else $error("spray: plane %0d reservation unknown", p);

    // Reads only in the plane's own slots, and toward a link with room
    a_read_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[p] |-> frame.data_slot && frame.data_slot_index[2:0] == 3'(p))
    else $error("spray: plane %0d read outside its phase", p);

    a_read_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[p] && !purge[p] |-> link_up[p] && cell_ready[p])
    else $error("spray: plane %0d cell started without transmit room", p);

    // Beats toward the link: a cell starts only while the link is ready, and
    // its beats take consecutive cycles but for the control slot
    a_beat_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] && beat[p].sop |-> link_up[p] && cell_ready[p])
    else $error("spray: plane %0d cell started while its link was not ready", p);

    a_beat_control :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[p] |-> !frame.control_slot)
    else $error("spray: plane %0d beat in the control slot", p);

    a_beat_next :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] && !beat[p].eop |=> beat_valid[p] || frame.control_slot)
    else $error("spray: plane %0d gap inside a cell", p);

    a_beat_after_control :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] && !beat[p].eop ##1 frame.control_slot |=> beat_valid[p])
    else $error("spray: plane %0d cell not resumed after the control slot", p);

    a_discard_purge :
    assert property (@(posedge clk) disable iff (!rst_n) discard_valid[p] |-> purge[p] && read_valid[p])
    else $error("spray: plane %0d discard outside a purge", p);

    // A plane whose link leaves UP is out of every rotation the next cycle,
    // well inside the 64 cycles allowed
    a_removal :
    assert property (@(posedge clk) disable iff (!rst_n) !link_up[p] |=> column == '0)
    else $error("spray: plane %0d still in a rotation after its link went down", p);

    a_purge_out :
    assert property (@(posedge clk) disable iff (!rst_n) purge[p] |-> column == '0)
    else $error("spray: plane %0d in a rotation while purging", p);
  end

endmodule
