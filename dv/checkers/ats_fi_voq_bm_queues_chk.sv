// VOQ linked-list checker

module ats_fi_voq_bm_queues_chk #(
    parameter int PTR_WIDTH = 10,
    parameter int INDEX_WIDTH = PTR_WIDTH - 2
) (
    input logic                                                                  clk,
    input logic                                                                  rst_n,
    input logic                                                                  d1_valid,
    input logic                                                                  d1_in_segment,
    input logic [                PTR_WIDTH-1:0]                                  d1_head,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0]                                    lane_write,
    input logic [              INDEX_WIDTH-1:0]                                  lane_index[ats_pkg::NUM_HOST_PORTS],
    input logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::NUM_HOST_PORTS-1:0]       slot_valid,
    input logic [              INDEX_WIDTH-1:0]                                  slot_index[ats_pkg::NUM_HOST_PORTS][ats_pkg::NUM_HOST_PORTS],
    input logic [   ats_pkg::SEG_LEN_WIDTH-1:0]                                  d1_left
);

  import ats_pkg::*;

  localparam int LANE_BITS = $clog2(NUM_HOST_PORTS);

  // A cell being dequeued is never relinked, so its next-cell read is never
  // skipped, and its link has left its slot before the read
  for (genvar lane = 0; lane < NUM_HOST_PORTS; lane++) begin : gen_lane
    a_no_relink :
    assert property (@(posedge clk) disable iff (!rst_n)
        d1_valid && d1_in_segment && lane_write[lane] && d1_head[LANE_BITS-1:0] == LANE_BITS'(lane)
        |-> lane_index[lane] != d1_head[PTR_WIDTH-1:LANE_BITS])
    else $error("voq_bm queues: lane %0d links a cell being dequeued", lane);

    for (genvar port = 0; port < NUM_HOST_PORTS; port++) begin : gen_port
      a_link_landed :
      assert property (@(posedge clk) disable iff (!rst_n)
          d1_valid && d1_in_segment && slot_valid[port][lane] &&
          d1_head[LANE_BITS-1:0] == LANE_BITS'(lane)
          |-> slot_index[port][lane] != d1_head[PTR_WIDTH-1:LANE_BITS])
      else $error("voq_bm queues: port %0d still holds the link of a cell being dequeued", port);
    end
  end

  // Every head belongs to a segment with cells left
  a_head_left :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid |-> d1_left != '0)
  else $error("voq_bm queues: head of a segment with no cells left");

endmodule
