// PE buffer read arbiter

module ats_pe_buffer_read_arb #(
    parameter int NUM_OUTPUTS = 4,
    parameter int LANES = 1,
    parameter int CELL_GROUPS = 4,
    parameter int ROW_WIDTH = 6,
    parameter int GROUP_INDEX_WIDTH = (CELL_GROUPS > 1) ? $clog2(CELL_GROUPS) : 1,
    parameter int STAGE_LANES = 2,
    parameter int STAGES = 1,
    parameter int PHASE_WIDTH = 3
) (
    input logic clk,
    input logic rst_n,
    // phase of the links that take a cell in the data slot after the next cycle
    input logic [PHASE_WIDTH-1:0] link_arb_ready_phase,
    input logic [NUM_OUTPUTS-1:0] output_arb_req,
    input logic [NUM_OUTPUTS-1:0] output_arb_urgent,
    input logic [NUM_OUTPUTS-1:0][GROUP_INDEX_WIDTH-1:0] output_arb_group,
    // a registered copy of the same group, for the compares within a stage
    input logic [NUM_OUTPUTS-1:0][GROUP_INDEX_WIDTH-1:0] output_arb_peer_group,
    input logic [NUM_OUTPUTS-1:0][ROW_WIDTH-1:0] output_arb_row,
    output logic [NUM_OUTPUTS-1:0] arb_output_chosen,
    output logic [NUM_OUTPUTS-1:0] arb_output_grant,
    // groups held for writes in the read cycle that each stage chooses for
    input logic [STAGES-1:0][LANES-1:0] alloc_arb_write_valid,
    input logic [STAGES-1:0][LANES-1:0][GROUP_INDEX_WIDTH-1:0] alloc_arb_write_group,
    // read starts per group, and the group each read lane starts in
    output logic [CELL_GROUPS-1:0] arb_group_valid,
    output logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] arb_group_row,
    output logic [LANES-1:0] arb_lane_valid,
    output logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] arb_lane_group
);

  localparam int PHASES = 8;
  localparam int PER_LANE = (NUM_OUTPUTS < PHASES) ? NUM_OUTPUTS : PHASES;
  localparam int POINTER_WIDTH = (PER_LANE > 1) ? $clog2(PER_LANE) : 1;
  localparam int ORDER_LANES = (LANES < STAGE_LANES) ? LANES : STAGE_LANES;
  localparam int ORDER_WIDTH = (ORDER_LANES > 1) ? $clog2(ORDER_LANES) : 1;
  localparam int CLAIM_WAIT = 3;
  localparam int WAIT_WIDTH = $clog2(CLAIM_WAIT + 1);
  localparam int STAGE_OUTPUTS = ORDER_LANES * PER_LANE;
  localparam int BOUNDARIES = (STAGES > 1) ? STAGES - 1 : 1;
  localparam logic [ORDER_WIDTH-1:0] LAST_ORDER = ORDER_WIDTH'(ORDER_LANES - 1);

  if (LANES * PER_LANE != NUM_OUTPUTS) begin : gen_size_check
    $error("ats_pe_buffer_read_arb: outputs must fill whole lanes");
  end

  if (STAGE_LANES < 1 || STAGE_LANES > 2 || STAGES * ORDER_LANES != LANES) begin : gen_stage_check
    $error("ats_pe_buffer_read_arb: stages hold one or two lanes and lanes fill whole stages");
  end

  // Lowest set bit
  function automatic logic [PER_LANE-1:0] lowest_one(logic [PER_LANE-1:0] candidates);
    logic [PER_LANE-1:0] chosen;
    logic found;
    chosen = '0;
    found  = 1'b0;
    for (int step = 0; step < PER_LANE; step++) begin
      chosen[step] = candidates[step] && !found;
      found = found || candidates[step];
    end
    return chosen;
  endfunction

  // An output about to run dry first, then any, each the first at or after
  // the pointer, wrapping round. The four searches run side by side.
  function automatic logic [PER_LANE-1:0] lane_pick(
      logic [PER_LANE-1:0] available, logic [PER_LANE-1:0] urgent, logic [PER_LANE-1:0] above);
    logic [PER_LANE-1:0] pressing;
    pressing = available & urgent;
    if ((pressing & above) != '0) return lowest_one(pressing & above);
    if (pressing != '0) return lowest_one(pressing);
    if ((available & above) != '0) return lowest_one(available & above);
    return lowest_one(available);
  endfunction

  // Output p + 8j reads through lane j, and each lane starts at most one read
  // per cycle, so the read data crosses a lane-wide network only. The lanes
  // choose in stages of STAGE_LANES lanes, one stage per cycle, and a stage
  // skips the groups that the earlier stages took for the same read cycle and
  // the groups held for its writes. Within a stage the lane order rotates
  // every cycle.
  logic [PER_LANE-1:0] above_pointer_q;
  logic [POINTER_WIDTH-1:0] pointer_next;
  logic [ORDER_WIDTH-1:0] order_first_q;
  logic [NUM_OUTPUTS-1:0] request;
  logic [NUM_OUTPUTS-1:0] pending;

  // Between two stages: the outputs chosen so far and the group that each
  // lane of the earlier stages took. A later stage compares its outputs'
  // groups with these few lanes rather than looking them up in a set of all
  // groups, which a choice would have to fan out to. A build with one stage
  // reads none of them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BOUNDARIES-1:0][NUM_OUTPUTS-1:0] pick_q;
  logic [BOUNDARIES-1:0][LANES-1:0] taken_valid_q;
  logic [BOUNDARIES-1:0][LANES-1:0][GROUP_INDEX_WIDTH-1:0] taken_group_q;
  logic [BOUNDARIES-1:0][LANES-1:0][ROW_WIDTH-1:0] taken_row_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Choice of the last stage, complete for the next read cycle, and the
  // cell that each of its lanes takes
  logic [NUM_OUTPUTS-1:0] final_pick;
  logic [ORDER_LANES-1:0] last_valid;
  logic [ORDER_LANES-1:0][GROUP_INDEX_WIDTH-1:0] last_group;
  logic [ORDER_LANES-1:0][ROW_WIDTH-1:0] last_row;

  // Claims. An output that keeps finding its group taken by another lane
  // claims it: the lanes that choose ahead of its own lane for a read cycle
  // leave that group alone, and its own lane takes it first. An earlier
  // stage would otherwise win every conflict.
  logic [NUM_OUTPUTS-1:0] blocked_all;
  logic [WAIT_WIDTH-1:0] wait_q[NUM_OUTPUTS];
  logic [LANES-1:0] claim_valid_q;
  logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] claim_group_q;
  logic [LANES-1:0][PER_LANE-1:0] claim_pick_q;

  // Registered choice, and the read starts decoded from it
  logic [NUM_OUTPUTS-1:0] grant_q;
  logic [LANES-1:0] lane_valid_q;
  logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] lane_group_q;
  logic [LANES-1:0][ROW_WIDTH-1:0] lane_row_q;
  logic [CELL_GROUPS-1:0] group_valid;
  logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] group_row;

  // An output learns a cycle after the choice that its request was taken,
  // and offers its next request the cycle after. The request it still
  // offers in between is held out.
  always_comb begin
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      int stage;
      stage = out / STAGE_OUTPUTS;
      if (stage == STAGES - 1) pending[out] = grant_q[out];
      else pending[out] = pick_q[stage][out];
    end
  end

  assign request = output_arb_req & ~pending;


  for (genvar stage = 0; stage < STAGES; stage++) begin : gen_stage
    localparam int FIRST = stage * STAGE_OUTPUTS;
    localparam int FIRST_LANE = stage * ORDER_LANES;

    logic [LANES-1:0] earlier_valid;
    logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] earlier_group;
    // Read by the boundaries only
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LANES-1:0][ROW_WIDTH-1:0] earlier_row;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NUM_OUTPUTS-1:0] pick_in;
    logic [STAGE_OUTPUTS-1:0] blocked;
    logic [STAGE_OUTPUTS-1:0][STAGE_OUTPUTS-1:0] same_group;
    logic [ORDER_LANES-1:0][PER_LANE-1:0] alone_pick;
    logic [ORDER_LANES-1:0][PER_LANE-1:0][PER_LANE-1:0] after_pick;
    logic [STAGE_OUTPUTS-1:0] stage_pick;
    logic [ORDER_LANES-1:0] stage_valid;
    logic [ORDER_LANES-1:0][GROUP_INDEX_WIDTH-1:0] stage_group;
    logic [ORDER_LANES-1:0][ROW_WIDTH-1:0] stage_row;

    if (stage == 0) begin : gen_first
      assign earlier_valid = '0;
      assign earlier_group = '0;
      assign earlier_row = '0;
      assign pick_in = '0;
    end else begin : gen_later
      assign earlier_valid = taken_valid_q[stage-1];
      assign earlier_group = taken_group_q[stage-1];
      assign earlier_row = taken_row_q[stage-1];
      assign pick_in = pick_q[stage-1];
    end

    // Compare the groups of the stage's outputs with the lanes of the
    // earlier stages, the writes of the read cycle, the claims of the later
    // stages and each other
    always_comb begin
      for (int out = 0; out < STAGE_OUTPUTS; out++) begin
        blocked[out] = 1'b0;
        for (int lane = 0; lane < FIRST_LANE; lane++) begin
          if (earlier_valid[lane] && earlier_group[lane] == output_arb_group[FIRST+out]) begin
            blocked[out] = 1'b1;
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (alloc_arb_write_valid[stage][lane] &&
              alloc_arb_write_group[stage][lane] == output_arb_group[FIRST+out]) begin
            blocked[out] = 1'b1;
          end
          if (lane >= FIRST_LANE + ORDER_LANES && claim_valid_q[lane] &&
              claim_group_q[lane] == output_arb_group[FIRST+out]) begin
            blocked[out] = 1'b1;
          end
        end
        for (int other = 0; other < STAGE_OUTPUTS; other++) begin
          same_group[out][other] =
              (output_arb_peer_group[FIRST+out] == output_arb_peer_group[FIRST+other]);
        end
      end
    end

    // Choose for each lane alone, and again for every output that the other
    // lane of the stage may take, then keep the order of this cycle. This
    // keeps a stage one lane choice and one selection deep.
    always_comb begin
      for (int lane = 0; lane < ORDER_LANES; lane++) begin
        int other;
        logic [PER_LANE-1:0] available;
        logic [PER_LANE-1:0] urgent;
        other = ORDER_LANES - 1 - lane;
        for (int step = 0; step < PER_LANE; step++) begin
          available[step] = request[FIRST+lane*PER_LANE+step] && !blocked[lane*PER_LANE+step];
          urgent[step] = output_arb_urgent[FIRST+lane*PER_LANE+step];
        end
        // A claimed output goes ahead of the outputs about to run dry
        if (claim_valid_q[FIRST_LANE+lane]) urgent = claim_pick_q[FIRST_LANE+lane];
        alone_pick[lane] = lane_pick(available, urgent, above_pointer_q);
        for (int taken = 0; taken < PER_LANE; taken++) begin
          logic [PER_LANE-1:0] clear;
          for (int step = 0; step < PER_LANE; step++) begin
            clear[step] = available[step] && !same_group[lane*PER_LANE+step][other*PER_LANE+taken];
          end
          after_pick[lane][taken] = lane_pick(clear, urgent, above_pointer_q);
        end
      end
    end

    always_comb begin
      stage_pick = '0;
      for (int lane = 0; lane < ORDER_LANES; lane++) begin
        int other;
        logic [PER_LANE-1:0] second;
        other  = ORDER_LANES - 1 - lane;
        second = (alone_pick[other] == '0) ? alone_pick[lane] : '0;
        for (int taken = 0; taken < PER_LANE; taken++) begin
          if (alone_pick[other][taken]) second = second | after_pick[lane][taken];
        end
        if (ORDER_LANES == 1 || order_first_q == ORDER_WIDTH'(lane)) begin
          stage_pick[lane*PER_LANE+:PER_LANE] = alone_pick[lane];
        end else begin
          stage_pick[lane*PER_LANE+:PER_LANE] = second;
        end
      end
    end

    // Find the cell that each lane takes beside its choice, from the cells of
    // every candidate choice, which keeps a selection off the end of the stage
    always_comb begin
      for (int lane = 0; lane < ORDER_LANES; lane++) begin
        int other;
        logic [GROUP_INDEX_WIDTH-1:0] alone_group;
        logic [ROW_WIDTH-1:0] alone_row;
        logic second_valid;
        logic [GROUP_INDEX_WIDTH-1:0] second_group;
        logic [ROW_WIDTH-1:0] second_row;
        other = ORDER_LANES - 1 - lane;
        alone_group = '0;
        alone_row = '0;
        for (int step = 0; step < PER_LANE; step++) begin
          if (alone_pick[lane][step]) begin
            alone_group = alone_group | output_arb_peer_group[FIRST+lane*PER_LANE+step];
            alone_row   = alone_row | output_arb_row[FIRST+lane*PER_LANE+step];
          end
        end
        if (alone_pick[other] == '0) begin
          second_valid = (alone_pick[lane] != '0);
          second_group = alone_group;
          second_row   = alone_row;
        end else begin
          second_valid = 1'b0;
          second_group = '0;
          second_row   = '0;
        end
        for (int taken = 0; taken < PER_LANE; taken++) begin
          logic [GROUP_INDEX_WIDTH-1:0] after_group;
          logic [ROW_WIDTH-1:0] after_row;
          after_group = '0;
          after_row   = '0;
          for (int step = 0; step < PER_LANE; step++) begin
            if (after_pick[lane][taken][step]) begin
              after_group = after_group | output_arb_peer_group[FIRST+lane*PER_LANE+step];
              after_row   = after_row | output_arb_row[FIRST+lane*PER_LANE+step];
            end
          end
          if (alone_pick[other][taken]) begin
            second_valid = second_valid || (after_pick[lane][taken] != '0);
            second_group = second_group | after_group;
            second_row   = second_row | after_row;
          end
        end
        if (ORDER_LANES == 1 || order_first_q == ORDER_WIDTH'(lane)) begin
          stage_valid[lane] = (alone_pick[lane] != '0);
          stage_group[lane] = alone_group;
          stage_row[lane]   = alone_row;
        end else begin
          stage_valid[lane] = second_valid;
          stage_group[lane] = second_group;
          stage_row[lane]   = second_row;
        end
      end
    end

    assign blocked_all[FIRST+:STAGE_OUTPUTS] = blocked;

    if (stage < STAGES - 1) begin : gen_boundary
      logic [NUM_OUTPUTS-1:0] pick_out;
      logic [LANES-1:0] taken_valid;
      logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] taken_group;
      logic [LANES-1:0][ROW_WIDTH-1:0] taken_row;

      // Add the cell that each lane of the stage took. The chosen output
      // offers another request before the read starts, so the row travels
      // with the group.
      always_comb begin
        taken_valid = earlier_valid;
        taken_group = earlier_group;
        taken_row = earlier_row;
        for (int lane = 0; lane < ORDER_LANES; lane++) begin
          taken_valid[FIRST_LANE+lane] = stage_valid[lane];
          taken_group[FIRST_LANE+lane] = stage_group[lane];
          taken_row[FIRST_LANE+lane]   = stage_row[lane];
        end
      end

      always_comb begin
        pick_out = pick_in;
        pick_out[FIRST+:STAGE_OUTPUTS] = stage_pick;
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pick_q[stage] <= '0;
          taken_valid_q[stage] <= '0;
          taken_group_q[stage] <= '0;
          taken_row_q[stage] <= '0;
        end else begin
          pick_q[stage] <= pick_out;
          taken_valid_q[stage] <= taken_valid;
          taken_group_q[stage] <= taken_group;
          taken_row_q[stage] <= taken_row;
        end
      end
    end else begin : gen_last
      always_comb begin
        final_pick = pick_in;
        final_pick[FIRST+:STAGE_OUTPUTS] = stage_pick;
      end

      assign last_valid = stage_valid;
      assign last_group = stage_group;
      assign last_row   = stage_row;
    end
  end

  if (STAGES == 1) begin : gen_no_boundary
    assign pick_q = '0;
    assign taken_valid_q = '0;
    assign taken_group_q = '0;
    assign taken_row_q = '0;
  end

  // Register the complete choice as one record per lane; the read starts a
  // cycle later. The lanes of the earlier stages take their cell from the
  // stage boundary, and the last stage from its outputs. The groups and rows
  // of the starts are decoded from these registers, so the last stage never
  // fans out to every group. The last stage's records load whenever one of
  // its outputs requests, because an enable that waits for the whole choice
  // to be known lengthened the choice path.
  localparam int LAST_LANE = (STAGES - 1) * ORDER_LANES;

  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] lane_group;
  logic [LANES-1:0][ROW_WIDTH-1:0] lane_row;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_valid[lane] = 1'b0;
      lane_group[lane] = '0;
      lane_row[lane]   = '0;
      if (lane < LAST_LANE) begin
        lane_valid[lane] = taken_valid_q[BOUNDARIES-1][lane];
        lane_group[lane] = taken_group_q[BOUNDARIES-1][lane];
        lane_row[lane]   = taken_row_q[BOUNDARIES-1][lane];
      end else begin
        lane_valid[lane] = last_valid[lane%ORDER_LANES];
        lane_group[lane] = last_group[lane%ORDER_LANES];
        lane_row[lane]   = last_row[lane%ORDER_LANES];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
      lane_valid_q <= '0;
      lane_group_q <= '0;
      lane_row_q <= '0;
    end else begin
      grant_q <= final_pick;
      lane_valid_q <= lane_valid;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane < LAST_LANE ? lane_valid[lane] : output_arb_req[lane*PER_LANE+:PER_LANE] != '0) begin
          lane_group_q[lane] <= lane_group[lane];
          lane_row_q[lane]   <= lane_row[lane];
        end
      end
    end
  end

  // Read starts per group
  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      group_valid[group] = 1'b0;
      group_row[group]   = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_valid_q[lane] && lane_group_q[lane] == GROUP_INDEX_WIDTH'(group)) begin
          group_valid[group] = 1'b1;
          group_row[group]   = group_row[group] | lane_row_q[lane];
        end
      end
    end
  end

  assign arb_output_chosen = pending;
  assign arb_output_grant = grant_q;
  assign arb_group_valid = group_valid;
  assign arb_group_row = group_row;
  assign arb_lane_valid = lane_valid_q;
  assign arb_lane_group = lane_group_q;

  // Count the cycles each request has found its group taken. The count
  // restarts when the output stops requesting, which it does in the cycle
  // after its choice. A chosen request was not blocked, so its count holds
  // in the cycle of the choice, and the choice stays off this path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int out = 0; out < NUM_OUTPUTS; out++) wait_q[out] <= '0;
    end else begin
      for (int out = 0; out < NUM_OUTPUTS; out++) begin
        if (!request[out]) begin
          wait_q[out] <= '0;
        end else if (blocked_all[out] && wait_q[out] != WAIT_WIDTH'(CLAIM_WAIT)) begin
          wait_q[out] <= wait_q[out] + 1'b1;
        end
      end
    end
  end

  // Register one claim per lane, its lowest output that has waited long enough
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_q <= '0;
      claim_group_q <= '0;
      claim_pick_q  <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic found;
        logic [GROUP_INDEX_WIDTH-1:0] group;
        logic [PER_LANE-1:0] chosen;
        found  = 1'b0;
        group  = '0;
        chosen = '0;
        for (int step = PER_LANE - 1; step >= 0; step--) begin
          if (request[lane*PER_LANE+step] && wait_q[lane*PER_LANE+step] == WAIT_WIDTH'(CLAIM_WAIT))
          begin
            found  = 1'b1;
            group  = output_arb_group[lane*PER_LANE+step];
            chosen = PER_LANE'(1) << step;
          end
        end
        if (found || claim_valid_q[lane]) claim_valid_q[lane] <= found;
        if (found) begin
          claim_group_q[lane] <= group;
          claim_pick_q[lane]  <= chosen;
        end
      end
    end
  end

  // The pointer names the output whose link takes a cell next, so the
  // outputs come in the order their cells are due and the one whose turn
  // has just passed comes last. A phase with no output of the lane points
  // at its first output. The outputs at or after the pointer are kept as a
  // mask, and the lane order moves every cycle.
  assign pointer_next = (int'(link_arb_ready_phase) < PER_LANE) ?
      POINTER_WIDTH'(link_arb_ready_phase) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_pointer_q <= '1;
      order_first_q <= '0;
    end else begin
      for (int step = 0; step < PER_LANE; step++) begin
        above_pointer_q[step] <= (POINTER_WIDTH'(step) >= pointer_next);
      end
      order_first_q <= (order_first_q == LAST_ORDER) ? '0 : order_first_q + 1'b1;
    end
  end

endmodule
