// VOQ linked-list checker

module ats_fi_voq_bm_queues_chk #(
    parameter int PTR_WIDTH = 10
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   d1_valid,
    input logic                                                   d1_in_segment,
    input logic                     [              PTR_WIDTH-1:0] d1_head,
    input logic                     [ats_pkg::NUM_HOST_PORTS-1:0] link_valid,
    input ats_pkg::packer_bm_link_t [ats_pkg::NUM_HOST_PORTS-1:0] link,
    input logic                     [ ats_pkg::SEG_LEN_WIDTH-1:0] d1_left
);

  import ats_pkg::*;

  // A cell being dequeued is never relinked, so its next-cell read is never skipped
  for (genvar lane = 0; lane < NUM_HOST_PORTS; lane++) begin : gen_lane
    a_no_relink :
    assert property (@(posedge clk) disable iff (!rst_n)
        d1_valid && d1_in_segment && link_valid[lane] |->
        link[lane].cell_ptr[PTR_WIDTH-1:0] != d1_head)
    else $error("voq_bm queues: port %0d links a cell being dequeued", lane);
  end

  // Every head belongs to a segment with cells left
  a_head_left :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid |-> d1_left != '0)
  else $error("voq_bm queues: head of a segment with no cells left");

endmodule
