// Spray allocator checker

module ats_fi_spray_alloc_chk #(
    parameter int NUM_DST = 4,
    parameter int NUM_PLANES = 4,
    parameter int PLANE_WIDTH = 2,
    parameter int DST_WIDTH = 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [    NUM_DST-1:0][NUM_PLANES-1:0] healthy_mask,
    input logic                                   alloc_valid,
    input logic [  DST_WIDTH-1:0]                 alloc_dst,
    input logic [PLANE_WIDTH-1:0]                 alloc_plane,
    input logic                                   alloc_ok
);

  logic [    NUM_DST-1:0]                  seen_q;
  logic [    NUM_DST-1:0][PLANE_WIDTH-1:0] last_q;
  logic [    NUM_DST-1:0][ NUM_PLANES-1:0] mask_q;
  logic                                    granted;
  logic [ NUM_PLANES-1:0]                  mask;
  logic [PLANE_WIDTH-1:0]                  expect_plane;
  logic                                    rotating;

  assign granted = alloc_valid && alloc_ok;
  assign mask = healthy_mask[alloc_dst];

  // Next healthy plane after the last one given to this destination
  always_comb begin
    expect_plane = '0;
    for (int k = NUM_PLANES; k >= 1; k--) begin
      logic [PLANE_WIDTH-1:0] index;
      index = PLANE_WIDTH'((int'(last_q[alloc_dst]) + k) % NUM_PLANES);
      if (mask[index]) expect_plane = index;
    end
  end

  assign rotating = seen_q[alloc_dst] && (mask_q[alloc_dst] == mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= '0;
      last_q <= '0;
      mask_q <= '0;
    end else if (granted) begin
      seen_q[alloc_dst] <= 1'b1;
      last_q[alloc_dst] <= alloc_plane;
      mask_q[alloc_dst] <= mask;
    end
  end

  // Under one mask each grant takes the next healthy plane, so any run of
  // popcount(mask) grants gives every healthy plane exactly one
  a_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) granted && rotating |-> alloc_plane == expect_plane)
  else $error("spray allocator: destination %0d skipped a plane", alloc_dst);

  a_healthy :
  assert property (@(posedge clk) disable iff (!rst_n) granted |-> mask[alloc_plane])
  else $error("spray allocator: plane given outside the healthy mask");

  a_refused :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_ok == (mask != '0))
  else $error("spray allocator: refusal disagrees with the mask");

endmodule
