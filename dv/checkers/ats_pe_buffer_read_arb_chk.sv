// PE buffer read arbiter checker

module ats_pe_buffer_read_arb_chk #(
    parameter int NUM_OUTPUTS = 4,
    parameter int LANES = 1,
    parameter int GROUP_INDEX_WIDTH = 2
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [NUM_OUTPUTS-1:0]                        request,
    input logic [NUM_OUTPUTS-1:0][GROUP_INDEX_WIDTH-1:0] group,
    input logic [      LANES-1:0]                        lane_valid,
    input logic [      LANES-1:0][GROUP_INDEX_WIDTH-1:0] lane_group
);

  localparam int PER_LANE = NUM_OUTPUTS / LANES;

  logic [LANES-1:0] lane_could;

  // A lane could start a read when one of its outputs wants a group that no other lane takes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_could[lane] = 1'b0;
      for (int step = 0; step < PER_LANE; step++) begin
        logic clash;
        int out;
        out = lane * PER_LANE + step;
        clash = 1'b0;
        for (int other = 0; other < LANES; other++) begin
          if (other != lane && lane_valid[other] && lane_group[other] == group[out]) clash = 1'b1;
        end
        if (request[out] && !clash) lane_could[lane] = 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    // No read lane idles while one of its outputs could read without a conflict
    a_lane_not_idle :
    assert property (@(posedge clk) disable iff (!rst_n) lane_could[lane] |-> lane_valid[lane])
    else $error("pe_buffer_read_arb: lane %0d idle with a request it could serve", lane);

    // Two lanes never start in one group
    for (genvar other = lane + 1; other < LANES; other++) begin : gen_other
      a_lanes_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_valid[lane] && lane_valid[other] |-> lane_group[lane] != lane_group[other])
      else $error("pe_buffer_read_arb: lanes %0d and %0d start in one group", lane, other);
    end
  end

endmodule
