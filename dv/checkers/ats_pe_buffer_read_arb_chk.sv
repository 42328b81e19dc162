// PE buffer read arbiter checker

module ats_pe_buffer_read_arb_chk #(
    parameter int NUM_OUTPUTS = 4,
    parameter int LANES = 1,
    parameter int GROUP_INDEX_WIDTH = 2,
    parameter int ROW_WIDTH = 6,
    parameter int STAGE_LANES = 2,
    parameter int STAGES = 1
) (
    input logic                                                                 clk,
    input logic                                                                 rst_n,
    input logic [NUM_OUTPUTS-1:0]                                               request,
    input logic [NUM_OUTPUTS-1:0][GROUP_INDEX_WIDTH-1:0]                        group,
    input logic [NUM_OUTPUTS-1:0][        ROW_WIDTH-1:0]                        row,
    input logic [NUM_OUTPUTS-1:0]                                               grant,
    input logic [NUM_OUTPUTS-1:0]                                               chosen,
    input logic [     STAGES-1:0][            LANES-1:0]                        write_valid,
    input logic [     STAGES-1:0][            LANES-1:0][GROUP_INDEX_WIDTH-1:0] write_group,
    input logic [      LANES-1:0]                                               claim_valid,
    input logic [      LANES-1:0][GROUP_INDEX_WIDTH-1:0]                        claim_group,
    input logic [      LANES-1:0]                                               lane_valid,
    input logic [      LANES-1:0][GROUP_INDEX_WIDTH-1:0]                        lane_group,
    input logic [      LANES-1:0][        ROW_WIDTH-1:0]                        lane_row
);

  localparam int PER_LANE = NUM_OUTPUTS / LANES;
  localparam int ORDER_LANES = (LANES < STAGE_LANES) ? LANES : STAGE_LANES;

  // Lane l chooses in stage l / STAGE_LANES, and its read starts STAGES less
  // that stage cycles later. Keep the requests it saw until then, and
  // whether each one wanted a group held for a write of that read cycle or
  // claimed by a lane of a later stage.
  logic [NUM_OUTPUTS-1:0] seen_request;
  logic [NUM_OUTPUTS-1:0][GROUP_INDEX_WIDTH-1:0] seen_group;
  logic [NUM_OUTPUTS-1:0][ROW_WIDTH-1:0] seen_row;
  logic [NUM_OUTPUTS-1:0] seen_kept_off;
  logic [NUM_OUTPUTS-1:0] kept_off;

  always_comb begin
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      int stage;
      stage = (out / PER_LANE) / ORDER_LANES;
      kept_off[out] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (write_valid[stage][lane] && write_group[stage][lane] == group[out])
          kept_off[out] = 1'b1;
        if (lane / ORDER_LANES > stage && claim_valid[lane] && claim_group[lane] == group[out]) begin
          kept_off[out] = 1'b1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_delay
    localparam int DELAY = STAGES - lane / ORDER_LANES;

    logic [PER_LANE-1:0] request_q[DELAY];
    logic [PER_LANE-1:0][GROUP_INDEX_WIDTH-1:0] group_q[DELAY];
    logic [PER_LANE-1:0][ROW_WIDTH-1:0] row_q[DELAY];
    logic [PER_LANE-1:0] kept_off_q[DELAY];

    always_ff @(posedge clk) begin
      request_q[0]  <= rst_n ? request[lane*PER_LANE+:PER_LANE] : '0;
      group_q[0]    <= group[lane*PER_LANE+:PER_LANE];
      row_q[0]      <= row[lane*PER_LANE+:PER_LANE];
      kept_off_q[0] <= kept_off[lane*PER_LANE+:PER_LANE];
      for (int age = 1; age < DELAY; age++) begin
        request_q[age]  <= rst_n ? request_q[age-1] : '0;
        group_q[age]    <= group_q[age-1];
        row_q[age]      <= row_q[age-1];
        kept_off_q[age] <= kept_off_q[age-1];
      end
    end

    assign seen_request[lane*PER_LANE+:PER_LANE]  = request_q[DELAY-1];
    assign seen_group[lane*PER_LANE+:PER_LANE]    = group_q[DELAY-1];
    assign seen_row[lane*PER_LANE+:PER_LANE]      = row_q[DELAY-1];
    assign seen_kept_off[lane*PER_LANE+:PER_LANE] = kept_off_q[DELAY-1];
  end

  // A lane could start a read when one of its outputs wanted a group that no
  // other lane of the same read cycle takes and that it was not told to
  // keep off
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
        if (seen_request[out] && !clash && !seen_kept_off[out]) lane_could[lane] = 1'b1;
      end
    end
  end

  // A grant starts the cell that its output requested when it was chosen,
  // and the output is told of the choice a cycle after it
  for (genvar out = 0; out < NUM_OUTPUTS; out++) begin : gen_output
    localparam int LANE = out / PER_LANE;
    localparam int STAGE = LANE / ORDER_LANES;

    a_grant_cell :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[out] |-> lane_valid[LANE] && lane_group[LANE] == seen_group[out] &&
            lane_row[LANE] == seen_row[out])
    else $error("pe_buffer_read_arb: output %0d granted another cell than it was chosen for", out);

    a_chosen_before_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        chosen[out] |-> ##(STAGES - 1 - STAGE) grant[out])
    else $error("pe_buffer_read_arb: output %0d chosen and not granted", out);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    // No read lane idles while one of its outputs could read without a conflict
    a_lane_not_idle :
    assert property (@(posedge clk) disable iff (!rst_n) lane_could[lane] |-> lane_valid[lane])
    else $error("pe_buffer_read_arb: lane %0d idle with a request it could serve", lane);

    // A read never starts in a group held for a write of its cycle. The
    // held groups of the last stage's read cycle are those of the write
    // start a cycle later.
    logic [LANES-1:0] write_valid_q;
    logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] write_group_q;

    always_ff @(posedge clk) begin
      write_valid_q <= rst_n ? write_valid[STAGES-1] : '0;
      write_group_q <= write_group[STAGES-1];
    end

    for (genvar writer = 0; writer < LANES; writer++) begin : gen_writer
      a_read_off_writes :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_valid[lane] && write_valid_q[writer] |-> lane_group[lane] != write_group_q[writer])
      else
        $error(
            "pe_buffer_read_arb: lane %0d reads in the group held for write lane %0d", lane, writer
        );
    end

    // Two lanes never start in one group
    for (genvar other = lane + 1; other < LANES; other++) begin : gen_other
      a_lanes_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_valid[lane] && lane_valid[other] |-> lane_group[lane] != lane_group[other])
      else $error("pe_buffer_read_arb: lanes %0d and %0d start in one group", lane, other);
    end
  end

endmodule
