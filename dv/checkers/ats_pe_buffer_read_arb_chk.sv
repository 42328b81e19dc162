// PE buffer read arbiter checker

module ats_pe_buffer_read_arb_chk #(
    parameter int NUM_OUTPUTS = 4,
    parameter int LANES = 1,
    parameter int GROUP_INDEX_WIDTH = 2,
    parameter int STAGE_LANES = 2
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [NUM_OUTPUTS-1:0]                        request,
    input logic [NUM_OUTPUTS-1:0][GROUP_INDEX_WIDTH-1:0] group,
    input logic [      LANES-1:0]                        lane_valid,
    input logic [      LANES-1:0][GROUP_INDEX_WIDTH-1:0] lane_group
);

  localparam int PER_LANE = NUM_OUTPUTS / LANES;
  localparam int ORDER_LANES = (LANES < STAGE_LANES) ? LANES : STAGE_LANES;
  localparam int STAGES = LANES / ORDER_LANES;

  // Lane l chooses in stage l / STAGE_LANES, and its read starts STAGES less
  // that stage cycles later. Keep the requests it saw until then.
  logic [NUM_OUTPUTS-1:0] seen_request;
  logic [NUM_OUTPUTS-1:0][GROUP_INDEX_WIDTH-1:0] seen_group;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_delay
    localparam int DELAY = STAGES - lane / ORDER_LANES;

    logic [PER_LANE-1:0] request_q[DELAY];
    logic [PER_LANE-1:0][GROUP_INDEX_WIDTH-1:0] group_q[DELAY];

    always_ff @(posedge clk) begin
      request_q[0] <= rst_n ? request[lane*PER_LANE+:PER_LANE] : '0;
      group_q[0]   <= group[lane*PER_LANE+:PER_LANE];
      for (int age = 1; age < DELAY; age++) begin
        request_q[age] <= rst_n ? request_q[age-1] : '0;
        group_q[age]   <= group_q[age-1];
      end
    end

    assign seen_request[lane*PER_LANE+:PER_LANE] = request_q[DELAY-1];
    assign seen_group[lane*PER_LANE+:PER_LANE]   = group_q[DELAY-1];
  end

  // A lane could start a read when one of its outputs wanted a group that no
  // other lane of the same read cycle takes
  logic [LANES-1:0] lane_could;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_could[lane] = 1'b0;
      for (int step = 0; step < PER_LANE; step++) begin
        logic clash;
        int   out;
        out   = lane * PER_LANE + step;
        clash = 1'b0;
        for (int other = 0; other < LANES; other++) begin
          if (other != lane && lane_valid[other] && lane_group[other] == seen_group[out]) begin
            clash = 1'b1;
          end
        end
        if (seen_request[out] && !clash) lane_could[lane] = 1'b1;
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
