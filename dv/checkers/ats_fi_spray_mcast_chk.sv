// Spray multicast checker

module ats_fi_spray_mcast_chk #(
    parameter int NUM_PLANES  = 8,
    parameter int PLANE_WIDTH = $clog2(NUM_PLANES)
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic [ats_pkg::NUM_CLASSES-1:0]                                 open,
    input logic [ats_pkg::NUM_CLASSES-1:0][PLANE_WIDTH-1:0]                open_plane,
    input logic                                                            alloc_valid,
    input logic [ ats_pkg::CLASS_WIDTH-1:0]                                alloc_class,
    input logic                                                            alloc_start
);

  import ats_pkg::*;

  // Two open segments never share a plane, so their cells never mix on a link
  for (genvar first = 0; first < NUM_CLASSES; first++) begin : gen_first
    for (genvar second = first + 1; second < NUM_CLASSES; second++) begin : gen_second
      a_one_per_plane :
      assert property (@(posedge clk) disable iff (!rst_n)
          open[first] && open[second] |-> open_plane[first] != open_plane[second])
      else $error("spray multicast: classes %0d and %0d hold open segments on one plane", first,
                  second);
    end
  end

  // A class starts a segment only when its last one is complete, and continues only an open one
  a_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_start |-> !open[alloc_class])
  else $error("spray multicast: class %0d started a segment over an open one", alloc_class);

  a_continue_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_start |-> open[alloc_class])
  else $error("spray multicast: class %0d continued a segment that is not open", alloc_class);

endmodule
