// PE buffer read arbiter

module ats_pe_buffer_read_arb #(
    parameter int NUM_OUTPUTS = 4,
    parameter int LANES = 1,
    parameter int CELL_GROUPS = 4,
    parameter int ROW_WIDTH = 6,
    parameter int GROUP_INDEX_WIDTH = (CELL_GROUPS > 1) ? $clog2(CELL_GROUPS) : 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic [NUM_OUTPUTS-1:0]                        output_arb_req,
    input  logic [NUM_OUTPUTS-1:0]                        output_arb_urgent,
    input  logic [NUM_OUTPUTS-1:0][GROUP_INDEX_WIDTH-1:0] output_arb_group,
    input  logic [NUM_OUTPUTS-1:0][        ROW_WIDTH-1:0] output_arb_row,
    output logic [NUM_OUTPUTS-1:0]                        arb_output_grant,
    // read starts per group, and the group each read lane starts in
    output logic [CELL_GROUPS-1:0]                        arb_group_valid,
    output logic [CELL_GROUPS-1:0][        ROW_WIDTH-1:0] arb_group_row,
    output logic [      LANES-1:0]                        arb_lane_valid,
    output logic [      LANES-1:0][GROUP_INDEX_WIDTH-1:0] arb_lane_group
);

  localparam int PHASES = 8;
  localparam int PHASE_WIDTH = $clog2(PHASES);
  localparam int PER_LANE = (NUM_OUTPUTS < PHASES) ? NUM_OUTPUTS : PHASES;
  localparam int LANE_INDEX_WIDTH = (LANES > 1) ? $clog2(LANES) : 1;

  if (LANES * PER_LANE != NUM_OUTPUTS) begin : gen_size_check
    $error("ats_pe_buffer_read_arb: outputs must fill whole lanes");
  end

  // Output p + 8j reads through lane j. Each lane starts at most one read
  // per cycle, so the read data crosses a lane-wide network only.
  logic [PHASE_WIDTH-1:0] pointer_q;
  logic [LANE_INDEX_WIDTH-1:0] lane_first_q;
  logic [CELL_GROUPS-1:0] claimed[LANES+1];
  logic [LANES-1:0] lane_pick_valid;
  logic [LANES-1:0][PHASE_WIDTH-1:0] lane_pick;
  logic [NUM_OUTPUTS-1:0] request;
  logic [NUM_OUTPUTS-1:0] grant;
  logic [CELL_GROUPS-1:0] group_valid;
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] group_row;
  logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] lane_group;

  // Registered choice
  logic [NUM_OUTPUTS-1:0] grant_q;
  logic [CELL_GROUPS-1:0] group_valid_q;
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] group_row_q;
  logic [LANES-1:0] lane_valid_q;
  logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] lane_group_q;

  // The choice is registered and the read starts a cycle later, so an
  // output granted now may not be chosen again
  assign request = output_arb_req & ~grant_q;

  // Lanes choose in rotating order, each among its outputs whose group no
  // earlier lane took: an output about to run dry first, then from a
  // pointer that moves every cycle
  always_comb begin
    claimed[0] = '0;
    lane_pick_valid = '0;
    lane_pick = '0;
    for (int order = 0; order < LANES; order++) begin
      int lane;
      logic found;
      logic [PHASE_WIDTH-1:0] choice;
      lane = int'(LANE_INDEX_WIDTH'(lane_first_q + LANE_INDEX_WIDTH'(order)));
      if (LANES == 1) lane = 0;
      found = 1'b0;
      choice = '0;
      for (int pass = 1; pass >= 0; pass--) begin
        for (int step = PER_LANE - 1; step >= 0; step--) begin
          int out;
          out = lane * PER_LANE + int'(PHASE_WIDTH'(pointer_q + PHASE_WIDTH'(step))) % PER_LANE;
          if (request[out] && !claimed[order][output_arb_group[out]] &&
              (pass == 1 || output_arb_urgent[out])) begin
            found  = 1'b1;
            choice = PHASE_WIDTH'(out - lane * PER_LANE);
          end
        end
      end
      lane_pick_valid[lane] = found;
      lane_pick[lane] = choice;
      claimed[order+1] = claimed[order];
      if (found) claimed[order+1][output_arb_group[lane*PER_LANE+int'(choice)]] = 1'b1;
    end
  end

  // Grants and group starts
  always_comb begin
    grant = '0;
    group_valid = '0;
    for (int group = 0; group < CELL_GROUPS; group++) group_row[group] = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      int out;
      out = lane * PER_LANE + int'(lane_pick[lane]);
      lane_group[lane] = output_arb_group[out];
      if (lane_pick_valid[lane]) begin
        grant[out] = 1'b1;
        group_valid[output_arb_group[out]] = 1'b1;
        group_row[output_arb_group[out]] = output_arb_row[out];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
      group_valid_q <= '0;
      lane_valid_q <= '0;
      for (int group = 0; group < CELL_GROUPS; group++) group_row_q[group] <= '0;
      for (int lane = 0; lane < LANES; lane++) lane_group_q[lane] <= '0;
    end else begin
      if (grant != '0 || grant_q != '0) grant_q <= grant;
      if (group_valid != '0 || group_valid_q != '0) group_valid_q <= group_valid;
      if (lane_pick_valid != '0 || lane_valid_q != '0) lane_valid_q <= lane_pick_valid;
      for (int group = 0; group < CELL_GROUPS; group++) begin
        if (group_valid[group]) group_row_q[group] <= group_row[group];
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_pick_valid[lane]) lane_group_q[lane] <= lane_group[lane];
      end
    end
  end

  assign arb_output_grant = grant_q;
  assign arb_group_valid = group_valid_q;
  assign arb_group_row = group_row_q;
  assign arb_lane_valid = lane_valid_q;
  assign arb_lane_group = lane_group_q;

  // Pointer and lane order move every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
      lane_first_q <= '0;
    end else begin
      pointer_q <= pointer_q + 1'b1;
      lane_first_q <= (LANES > 1) ? lane_first_q + 1'b1 : '0;
    end
  end

endmodule
