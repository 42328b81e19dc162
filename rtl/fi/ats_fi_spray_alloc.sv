// Spray plane allocators

module ats_fi_spray_alloc #(
    parameter int NUM_DST = 4,
    parameter int NUM_PLANES = 4,
    parameter int PLANE_WIDTH = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1,
    parameter int DST_WIDTH = (NUM_DST > 1) ? $clog2(NUM_DST) : 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [    NUM_DST-1:0][ NUM_PLANES-1:0] healthy_mask,
    input  logic                                    alloc_valid,
    input  logic [  DST_WIDTH-1:0]                  alloc_dst,
    output logic [PLANE_WIDTH-1:0]                  alloc_plane,
    output logic                                    alloc_ok,
    output logic [    NUM_DST-1:0][PLANE_WIDTH-1:0] next_plane,
    output logic [    NUM_DST-1:0]                  next_valid
);

  if ((NUM_PLANES & (NUM_PLANES - 1)) != 0 || NUM_PLANES < 2) begin : gen_planes_check
    $error("ats_fi_spray_alloc needs a power of two of at least 2 planes");
  end

  logic [NUM_DST-1:0][PLANE_WIDTH-1:0] pointer_q;

  // Find the first healthy plane at or after each pointer
  for (genvar dst = 0; dst < NUM_DST; dst++) begin : gen_dst
    logic [NUM_PLANES-1:0] rotated;
    logic [PLANE_WIDTH-1:0] offset;
    logic found;

    assign rotated = NUM_PLANES'({healthy_mask[dst], healthy_mask[dst]} >> pointer_q[dst]);

    always_comb begin
      offset = '0;
      found  = 1'b0;
      for (int i = NUM_PLANES - 1; i >= 0; i--) begin
        if (rotated[i]) begin
          offset = PLANE_WIDTH'(i);
          found  = 1'b1;
        end
      end
    end

    assign next_plane[dst] = pointer_q[dst] + offset;
    assign next_valid[dst] = found;
  end

  assign alloc_plane = next_plane[alloc_dst];
  assign alloc_ok = next_valid[alloc_dst];

  // Step the pointer past the plane just given
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else begin
      if (alloc_valid && alloc_ok) pointer_q[alloc_dst] <= alloc_plane + 1'b1;
    end
  end

endmodule
