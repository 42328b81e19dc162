// PE buffer write allocator

module ats_pe_buffer_alloc #(
    parameter int CELL_GROUPS = 4,
    parameter int LANES = 1,
    parameter int ROWS = 64,
    parameter int GROUP_INDEX_WIDTH = (CELL_GROUPS > 1) ? $clog2(CELL_GROUPS) : 1,
    parameter int ROW_WIDTH = $clog2(ROWS),
    parameter int FREE_COUNT_WIDTH = $clog2(ROWS + 1),
    parameter int STAGES = 1,
    parameter bit AHEAD = 1'b0
) (
    input logic clk,
    input logic rst_n,
    // write requests and grants, per lane
    input logic [LANES-1:0] lane_alloc_req,
    output logic [LANES-1:0] alloc_lane_grant,
    output logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] alloc_lane_group,
    output logic [LANES-1:0][ROW_WIDTH-1:0] alloc_lane_row,
    output logic [LANES-1:0] alloc_lane_drop,
    output logic [CELL_GROUPS-1:0] alloc_write_mask,
    // group in which each read lane starts a read this cycle, used when
    // writes are given their groups in the start cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LANES-1:0] arb_alloc_read_valid,
    input logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] arb_alloc_read_group,
    /* verilator lint_on UNUSEDSIGNAL */
    // groups held for the writes of the read cycle of each read stage
    output logic [STAGES-1:0][LANES-1:0] alloc_arb_write_valid,
    output logic [STAGES-1:0][LANES-1:0][GROUP_INDEX_WIDTH-1:0] alloc_arb_write_group,
    // rows released by reads and by cells that failed their CRC
    input logic [CELL_GROUPS-1:0] group_alloc_free_valid,
    input logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] group_alloc_free_row,
    input logic [CELL_GROUPS-1:0] commit_alloc_release_valid,
    input logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] commit_alloc_release_row,
    output logic [CELL_GROUPS-1:0][FREE_COUNT_WIDTH-1:0] alloc_free_count
);

  // The search runs on registers only, so a candidate may have lost its last
  // row to a write in the cycle of the search. Reads take at most LANES
  // candidates, such emptied ones LANES and earlier writes LANES - 1, so
  // three times LANES candidates always leave one for every write. Chosen
  // ahead, every lane has its own candidate.
  localparam int CANDIDATES = AHEAD ? LANES : (3 * LANES < CELL_GROUPS) ? 3 * LANES : CELL_GROUPS;
  localparam logic [GROUP_INDEX_WIDTH-1:0] POINTER_STEP = GROUP_INDEX_WIDTH'(AHEAD ? LANES : 1);
  localparam int RANK_WIDTH = $clog2(CANDIDATES + 2);
  localparam int LEVELS = (CELL_GROUPS > 1) ? $clog2(CELL_GROUPS) : 1;
  localparam int LANE_RANK_WIDTH = $clog2(LANES + 1);
  localparam logic [FREE_COUNT_WIDTH-1:0] FULL_COUNT = FREE_COUNT_WIDTH'(ROWS);

  if ((1 << ROW_WIDTH) != ROWS || (1 << GROUP_INDEX_WIDTH) != CELL_GROUPS || CELL_GROUPS < LANES)
  begin : gen_size_check
    $error("ats_pe_buffer_alloc: groups and rows must be powers of two, one group per lane");
  end

  // Free rings, one per group
  logic [ROW_WIDTH-1:0] ring_q[CELL_GROUPS][ROWS];
  logic [ROW_WIDTH-1:0] ring_head_q[CELL_GROUPS];
  logic [ROW_WIDTH-1:0] ring_tail_q[CELL_GROUPS];
  logic [FREE_COUNT_WIDTH-1:0] count_q[CELL_GROUPS];

  // Candidates for the next cycle, in rotating group order
  logic [CANDIDATES-1:0] cand_valid_q;
  logic [GROUP_INDEX_WIDTH-1:0] cand_group_q[CANDIDATES];
  logic [GROUP_INDEX_WIDTH-1:0] pointer_q;

  logic [CELL_GROUPS-1:0] group_pop;
  logic [ROW_WIDTH-1:0] head_row[CELL_GROUPS];
  logic [CELL_GROUPS-1:0] avail;
  logic [CELL_GROUPS-1:0] rotated;
  logic [RANK_WIDTH-1:0] prefix[LEVELS+1][CELL_GROUPS];
  logic [CANDIDATES-1:0] next_valid;
  logic [GROUP_INDEX_WIDTH-1:0] next_group[CANDIDATES];

  // Groups chosen ahead: held for the writes of each coming cycle, chosen
  // in the last search, given back unused, and the free rows no choice
  // holds. They stay zero where writes take their groups in the start
  // cycle, and only the bound checker reads them there.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAGES:0][LANES-1:0] hold_valid;
  logic [STAGES:0][LANES-1:0][GROUP_INDEX_WIDTH-1:0] hold_group;
  logic [CELL_GROUPS-1:0] chosen_q;
  logic [LANES-1:0] return_valid_q;
  logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] return_group_q;
  logic [CELL_GROUPS-1:0][FREE_COUNT_WIDTH-1:0] open_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Head row of every ring
  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      head_row[group] = ring_q[group][ring_head_q[group]];
    end
  end

  if (AHEAD) begin : gen_ahead
    // Leave reset with a group held for every lane and coming cycle, so
    // that writes need not wait for the pipeline to fill
    localparam int RESET_HELD = LANES * (STAGES + 1);

    if (RESET_HELD > CELL_GROUPS) begin : gen_held_check
      $error("ats_pe_buffer_alloc: too few groups to hold one per lane and read stage");
    end

    // Groups chosen ahead. The candidates of a search become the writes of
    // the cycle STAGES + 1 later, and until then every read stage keeps off
    // them. A chosen group's row is promised at once, so a group is offered
    // only while it has a row that no choice holds, and an unused choice
    // gives its row back a cycle after its start cycle.
    logic [STAGES:1][LANES-1:0] hold_valid_q;
    logic [STAGES:1][LANES-1:0][GROUP_INDEX_WIDTH-1:0] hold_group_q;
    logic [CELL_GROUPS-1:0] chosen_rotated;

    // The candidates are the first held groups
    always_comb begin
      hold_valid[0] = cand_valid_q;
      for (int lane = 0; lane < LANES; lane++) hold_group[0][lane] = cand_group_q[lane];
      for (int age = 1; age <= STAGES; age++) begin
        hold_valid[age] = hold_valid_q[age];
        hold_group[age] = hold_group_q[age];
      end
    end

    // Move the held groups down; they shift every cycle, so the shift has no enable
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int age = 1; age <= STAGES; age++) begin
          hold_valid_q[age] <= '1;
          for (int lane = 0; lane < LANES; lane++) begin
            hold_group_q[age][lane] <= GROUP_INDEX_WIDTH'(age * LANES + lane);
          end
        end
      end else begin
        for (int age = 1; age <= STAGES; age++) begin
          hold_valid_q[age] <= hold_valid[age-1];
          hold_group_q[age] <= hold_group[age-1];
        end
      end
    end

    // Each read stage keeps off the groups of its read cycle
    always_comb begin
      for (int stage = 0; stage < STAGES; stage++) begin
        alloc_arb_write_valid[stage] = hold_valid[stage];
        alloc_arb_write_group[stage] = hold_group[stage];
      end
    end

    // Mark the groups of this search, back in group order
    always_comb begin
      for (int step = 0; step < CELL_GROUPS; step++) begin
        chosen_rotated[step] = rotated[step] && int'(prefix[LEVELS][step]) <= CANDIDATES;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chosen_q <= CELL_GROUPS'((1 << LANES) - 1);
      end else begin
        for (int group = 0; group < CELL_GROUPS; group++) begin
          logic [GROUP_INDEX_WIDTH-1:0] step;
          step = GROUP_INDEX_WIDTH'(group) - pointer_q;
          chosen_q[group] <= chosen_rotated[step];
        end
      end
    end

    logic [LANE_RANK_WIDTH-1:0] lane_rank[LANES];
    logic [LANE_RANK_WIDTH-1:0] requests;

    // Rank of every requesting lane. Every read keeps off all the groups of
    // the cycle, so the k-th requesting lane can take the k-th group, and
    // the valid groups come first.
    always_comb begin
      requests = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_rank[lane] = requests;
        requests = requests + LANE_RANK_WIDTH'(lane_alloc_req[lane]);
      end
    end

    // Writes of this cycle
    always_comb begin
      alloc_write_mask = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [GROUP_INDEX_WIDTH-1:0] group;
        logic valid;
        group = '0;
        valid = 1'b0;
        for (int rank = 0; rank < LANES; rank++) begin
          if (int'(lane_rank[lane]) == rank) begin
            group = hold_group[STAGES][rank];
            valid = hold_valid[STAGES][rank];
          end
        end
        alloc_lane_grant[lane] = lane_alloc_req[lane] && valid;
        alloc_lane_drop[lane]  = lane_alloc_req[lane] && !valid;
        alloc_lane_group[lane] = group;
        alloc_lane_row[lane]   = head_row[group];
        if (alloc_lane_grant[lane]) alloc_write_mask[group] = 1'b1;
      end
    end

    // Register the groups that went unused
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        return_valid_q <= '0;
        return_group_q <= '0;
      end else begin
        for (int rank = 0; rank < LANES; rank++) begin
          logic unused;
          unused = hold_valid[STAGES][rank] && int'(requests) <= rank;
          if (unused || return_valid_q[rank]) return_valid_q[rank] <= unused;
          if (unused) return_group_q[rank] <= hold_group[STAGES][rank];
        end
      end
    end

    // Free rows that no choice holds
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int group = 0; group < CELL_GROUPS; group++) begin
          open_q[group] <= (group >= LANES && group < RESET_HELD) ? FULL_COUNT - 1'b1 : FULL_COUNT;
        end
      end else begin
        for (int group = 0; group < CELL_GROUPS; group++) begin
          logic [1:0] pushes;
          logic returned;
          pushes   = 2'(group_alloc_free_valid[group]) + 2'(commit_alloc_release_valid[group]);
          returned = 1'b0;
          for (int lane = 0; lane < LANES; lane++) begin
            if (return_valid_q[lane] && int'(return_group_q[lane]) == group) returned = 1'b1;
          end
          if (pushes != '0 || returned || chosen_q[group]) begin
            open_q[group] <= open_q[group] + FREE_COUNT_WIDTH'(pushes) +
                FREE_COUNT_WIDTH'(returned) - FREE_COUNT_WIDTH'(chosen_q[group]);
          end
        end
      end
    end

    // A group chosen in the last search has one row fewer than its count shows
    always_comb begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        avail[group] = open_q[group] > FREE_COUNT_WIDTH'(chosen_q[group]);
      end
    end
  end else begin : gen_same_cycle
    logic [CANDIDATES-1:0] usable;
    logic [RANK_WIDTH-1:0] usable_rank[CANDIDATES];
    logic [LANE_RANK_WIDTH-1:0] lane_rank[LANES];

    // Candidates that still have a row and that no read takes, ranked in order
    always_comb begin
      logic [RANK_WIDTH-1:0] count;
      count = '0;
      for (int cand = 0; cand < CANDIDATES; cand++) begin
        logic read_here;
        read_here = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (arb_alloc_read_valid[lane] && arb_alloc_read_group[lane] == cand_group_q[cand]) begin
            read_here = 1'b1;
          end
        end
        usable[cand] = cand_valid_q[cand] && (count_q[cand_group_q[cand]] != '0) && !read_here;
        usable_rank[cand] = count;
        count = count + RANK_WIDTH'(usable[cand]);
      end
    end

    // Rank of every requesting lane
    always_comb begin
      logic [LANE_RANK_WIDTH-1:0] count;
      count = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_rank[lane] = count;
        count = count + LANE_RANK_WIDTH'(lane_alloc_req[lane]);
      end
    end

    // Lane k among the requesters takes usable candidate k
    always_comb begin
      alloc_write_mask = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [GROUP_INDEX_WIDTH-1:0] group;
        logic valid;
        group = '0;
        valid = 1'b0;
        for (int cand = 0; cand < CANDIDATES; cand++) begin
          if (usable[cand] && int'(usable_rank[cand]) == int'(lane_rank[lane])) begin
            group = cand_group_q[cand];
            valid = 1'b1;
          end
        end
        alloc_lane_grant[lane] = lane_alloc_req[lane] && valid;
        alloc_lane_drop[lane]  = lane_alloc_req[lane] && !valid;
        alloc_lane_group[lane] = group;
        alloc_lane_row[lane]   = head_row[group];
        if (alloc_lane_grant[lane]) alloc_write_mask[group] = 1'b1;
      end
    end

    assign alloc_arb_write_valid = '0;
    assign alloc_arb_write_group = '0;
    assign hold_valid = '0;
    assign hold_group = '0;
    assign chosen_q = '0;
    assign return_valid_q = '0;
    assign return_group_q = '0;
    assign open_q = '0;

    // Groups with a free row
    always_comb begin
      for (int group = 0; group < CELL_GROUPS; group++) avail[group] = (count_q[group] != '0);
    end
  end

  assign group_pop = alloc_write_mask;

  // Rotate to the search pointer
  always_comb begin
    for (int step = 0; step < CELL_GROUPS; step++) begin
      rotated[step] = avail[GROUP_INDEX_WIDTH'(pointer_q+GROUP_INDEX_WIDTH'(step))];
    end
  end

  // Inclusive prefix counts in log depth. They saturate one above the
  // candidate count, so that only the k-th available group matches rank k.
  always_comb begin
    for (int step = 0; step < CELL_GROUPS; step++) prefix[0][step] = RANK_WIDTH'(rotated[step]);
    for (int level = 0; level < LEVELS; level++) begin
      for (int step = 0; step < CELL_GROUPS; step++) begin
        if (step >= (1 << level)) begin
          logic [RANK_WIDTH:0] sum;
          sum = {1'b0, prefix[level][step]} + {1'b0, prefix[level][step-(1<<level)]};
          prefix[level+1][step] = (sum > (RANK_WIDTH + 1)'(CANDIDATES + 1)) ?
              RANK_WIDTH'(CANDIDATES + 1) : sum[RANK_WIDTH-1:0];
        end else begin
          prefix[level+1][step] = prefix[level][step];
        end
      end
    end
  end

  // The first CANDIDATES available groups from the pointer
  always_comb begin
    for (int cand = 0; cand < CANDIDATES; cand++) begin
      next_valid[cand] = 1'b0;
      next_group[cand] = '0;
      for (int step = 0; step < CELL_GROUPS; step++) begin
        if (rotated[step] && int'(prefix[LEVELS][step]) == cand + 1) begin
          next_valid[cand] = 1'b1;
          next_group[cand] = next_group[cand] | GROUP_INDEX_WIDTH'(pointer_q + GROUP_INDEX_WIDTH'(step));
        end
      end
    end
  end

  // Candidates follow the free counts every cycle, and the pointer steps so
  // that writes spread over the groups. Chosen ahead, it steps by the lanes,
  // so a group is held for writes in one cycle of every CELL_GROUPS / LANES.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= AHEAD ? '1 : '0;
      pointer_q <= '0;
      for (int cand = 0; cand < CANDIDATES; cand++) begin
        cand_group_q[cand] <= AHEAD ? GROUP_INDEX_WIDTH'(cand) : '0;
      end
    end else begin
      cand_valid_q <= next_valid;
      pointer_q <= pointer_q + POINTER_STEP;
      for (int cand = 0; cand < CANDIDATES; cand++) cand_group_q[cand] <= next_group[cand];
    end
  end

  // Ring pointers and counts; a group can take a read free and a release in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        ring_head_q[group] <= '0;
        ring_tail_q[group] <= '0;
        count_q[group] <= FULL_COUNT;
      end
    end else begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        logic [1:0] pushes;
        pushes = 2'(group_alloc_free_valid[group]) + 2'(commit_alloc_release_valid[group]);
        if (group_pop[group]) ring_head_q[group] <= ring_head_q[group] + 1'b1;
        if (pushes != '0) ring_tail_q[group] <= ring_tail_q[group] + ROW_WIDTH'(pushes);
        if (group_pop[group] || pushes != '0) begin
          count_q[group] <= count_q[group] + FREE_COUNT_WIDTH'(pushes) -
              FREE_COUNT_WIDTH'(group_pop[group]);
        end
      end
    end
  end

  // Ring storage starts with every row free, in row order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        for (int row = 0; row < ROWS; row++) ring_q[group][row] <= ROW_WIDTH'(row);
      end
    end else begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        if (group_alloc_free_valid[group]) begin
          ring_q[group][ring_tail_q[group]] <= group_alloc_free_row[group];
        end
        if (commit_alloc_release_valid[group]) begin
          ring_q[group][ring_tail_q[group]+ROW_WIDTH'(group_alloc_free_valid[group])] <=
              commit_alloc_release_row[group];
        end
      end
    end
  end

  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) alloc_free_count[group] = count_q[group];
  end

endmodule
