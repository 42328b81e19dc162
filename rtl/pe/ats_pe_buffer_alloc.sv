// PE buffer write allocator

module ats_pe_buffer_alloc #(
    parameter int CELL_GROUPS = 4,
    parameter int LANES = 1,
    parameter int ROWS = 64,
    parameter int GROUP_INDEX_WIDTH = (CELL_GROUPS > 1) ? $clog2(CELL_GROUPS) : 1,
    parameter int ROW_WIDTH = $clog2(ROWS),
    parameter int FREE_COUNT_WIDTH = $clog2(ROWS + 1),
    parameter int STAGES = 1,
    parameter bit AHEAD = 1'b0,
    parameter int PORT_WIDTH = (LANES > 1) ? $clog2(LANES) : 1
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
    // groups that may take a write this cycle, known before the requests
    output logic [CELL_GROUPS-1:0] alloc_write_held,
    // write starts decoded by group
    output logic [CELL_GROUPS-1:0][PORT_WIDTH-1:0] alloc_group_lane,
    output logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] alloc_group_row,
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
  localparam logic [GROUP_INDEX_WIDTH-1:0] POINTER_MASK = ~GROUP_INDEX_WIDTH'(AHEAD ? LANES - 1 : 0);
  localparam int RANK_WIDTH = $clog2(CANDIDATES + 2);
  localparam int LIMIT = CANDIDATES + 1;
  localparam int LEVELS = (CELL_GROUPS > 1) ? $clog2(CELL_GROUPS) : 1;
  localparam int LANE_RANK_WIDTH = $clog2(LANES + 1);
  localparam logic [FREE_COUNT_WIDTH-1:0] FULL_COUNT = FREE_COUNT_WIDTH'(ROWS);

  if ((1 << ROW_WIDTH) != ROWS || (1 << GROUP_INDEX_WIDTH) != CELL_GROUPS || CELL_GROUPS < LANES ||
      (AHEAD && (LANES & (LANES - 1)) != 0)) begin : gen_size_check
    $error(
        "ats_pe_buffer_alloc: groups, rows and lanes ahead must be powers of two, one group per lane"
    );
  end

  // Free rings, one per group
  logic [ROW_WIDTH-1:0] ring_q[CELL_GROUPS][ROWS];
  logic [ROW_WIDTH-1:0] ring_head_q[CELL_GROUPS];
  logic [ROW_WIDTH-1:0] ring_tail_q[CELL_GROUPS];
  logic [FREE_COUNT_WIDTH-1:0] count_q[CELL_GROUPS];
  // Only the writes given their group in the start cycle read the flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CELL_GROUPS-1:0] avail_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Candidates for the next cycle, in rotating group order
  logic [CANDIDATES-1:0] cand_valid_q;
  logic [GROUP_INDEX_WIDTH-1:0] cand_group_q[CANDIDATES];
  logic [GROUP_INDEX_WIDTH-1:0] pointer_q;
  logic [GROUP_INDEX_WIDTH-1:0] search_pointer;

  logic [CELL_GROUPS-1:0] group_pop;
  logic [ROW_WIDTH-1:0] head_row[CELL_GROUPS];
  // Only the writes chosen ahead take the row after the head
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROW_WIDTH-1:0] second_row[CELL_GROUPS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CELL_GROUPS-1:0] rotated;
  logic [LIMIT:1] reach[LEVELS+1][CELL_GROUPS];
  logic [CANDIDATES-1:0] next_valid;
  logic [GROUP_INDEX_WIDTH-1:0] next_group[CANDIDATES];

  // Groups chosen ahead: held for the writes of each coming cycle, chosen
  // in the last search, given back unused, and the free rows no choice
  // holds. They stay zero where writes take their groups in the start
  // cycle, and only the bound checker reads them there.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAGES:0][LANES-1:0] hold_valid;
  logic [STAGES:0][LANES-1:0][GROUP_INDEX_WIDTH-1:0] hold_group;
  logic [LANES-1:0] return_valid_q;
  logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] return_group_q;
  logic [CELL_GROUPS-1:0][FREE_COUNT_WIDTH-1:0] open_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Head row of every ring and the row after it. The two always lie in
  // rows of the ring of opposite parity, so each takes half of a read.
  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      logic [ROW_WIDTH-1:0] even_row;
      logic [ROW_WIDTH-1:0] odd_row;
      logic [ROW_WIDTH-2:0] even_index;
      even_index = ring_head_q[group][ROW_WIDTH-1:1] + (ROW_WIDTH - 1)'(ring_head_q[group][0]);
      even_row = ring_q[group][{even_index, 1'b0}];
      odd_row = ring_q[group][{ring_head_q[group][ROW_WIDTH-1:1], 1'b1}];
      head_row[group] = ring_head_q[group][0] ? odd_row : even_row;
      second_row[group] = ring_head_q[group][0] ? even_row : odd_row;
      alloc_group_row[group] = head_row[group];
    end
  end

  // Chosen ahead, the pointer stays on a multiple of the lanes
  assign search_pointer = pointer_q & POINTER_MASK;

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
    logic [CELL_GROUPS-1:0] chosen;
    logic [CELL_GROUPS-1:0] chosen_rotated;
    logic [CELL_GROUPS-1:0] open_one;
    logic [CELL_GROUPS-1:0] open_two;
    logic [CELL_GROUPS-1:0] open_one_q;
    logic [CELL_GROUPS-1:0] open_two_q;
    logic [CELL_GROUPS-1:0] last_rotated_q;
    logic [GROUP_INDEX_WIDTH-1:0] next_pointer;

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

    // Decode the groups of the last search from the candidates
    always_comb begin
      chosen = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (cand_valid_q[lane]) chosen[cand_group_q[lane]] = 1'b1;
      end
    end

    // The search runs a cycle after the open counts it reads, so it uses
    // two flags per group: an open row after the last search's choice, and
    // two of them. A group with only one is left out if the search between
    // took it. The flags are rotated to the next pointer when registered.
    always_comb begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        open_one[group] = open_q[group] > FREE_COUNT_WIDTH'(chosen[group]);
        open_two[group] = open_q[group] > FREE_COUNT_WIDTH'(chosen[group]) + 1'b1;
      end
    end

    assign next_pointer = search_pointer + POINTER_STEP;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_one_q <= '1;
        open_two_q <= '1;
        last_rotated_q <= CELL_GROUPS'(((1 << LANES) - 1) << LANES);
      end else begin
        for (int step = 0; step < CELL_GROUPS; step++) begin
          open_one_q[step] <= open_one[GROUP_INDEX_WIDTH'(next_pointer+GROUP_INDEX_WIDTH'(step))];
          open_two_q[step] <= open_two[GROUP_INDEX_WIDTH'(next_pointer+GROUP_INDEX_WIDTH'(step))];
        end
        last_rotated_q <= chosen_rotated;
      end
    end

    // Offer the groups from the pointer; the last search's pointer was one
    // step of the lanes behind
    always_comb begin
      for (int step = 0; step < CELL_GROUPS; step++) begin
        rotated[step] = open_two_q[step] ||
            (open_one_q[step] && !last_rotated_q[(step+LANES)%CELL_GROUPS]);
      end
    end

    // Mark the groups of this search
    always_comb begin
      for (int step = 0; step < CELL_GROUPS; step++) begin
        chosen_rotated[step] = rotated[step] && !reach[LEVELS][step][LIMIT];
      end
    end

    logic [LANE_RANK_WIDTH-1:0] lane_rank[LANES];
    logic [LANE_RANK_WIDTH-1:0] requests;
    logic [LANES-1:0] rank_taken;
    logic [PORT_WIDTH-1:0] rank_lane[LANES];
    logic [LANES-1:0][CELL_GROUPS-1:0] hold_onehot_q;
    logic [LANES-1:0] repeat_q;
    logic [ROW_WIDTH-1:0] rank_row_q[LANES];
    logic [ROW_WIDTH-1:0] rank_next_row_q[LANES];

    // Rank of every requesting lane. Every read keeps off all the groups of
    // the cycle, so the k-th requesting lane can take the k-th group, and
    // the valid groups come first.
    always_comb begin
      requests = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_rank[lane] = requests;
        requests = requests + LANE_RANK_WIDTH'(lane_alloc_req[lane]);
      end
      for (int rank = 0; rank < LANES; rank++) begin
        rank_taken[rank] = int'(requests) > rank;
        rank_lane[rank]  = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_alloc_req[lane] && int'(lane_rank[lane]) == rank)
            rank_lane[rank] = PORT_WIDTH'(lane);
        end
      end
    end

    // Decode the groups of the next write cycle, and take the rows they
    // will start with. A group held in two cycles in a row had two open
    // rows, so its second row is already in the ring when the first is
    // taken.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int rank = 0; rank < LANES; rank++) begin
          hold_onehot_q[rank] <= CELL_GROUPS'(1) << (STAGES * LANES + rank);
          repeat_q[rank] <= 1'b0;
          rank_row_q[rank] <= '0;
          rank_next_row_q[rank] <= ROW_WIDTH'(1);
        end
      end else begin
        for (int rank = 0; rank < LANES; rank++) begin
          logic [GROUP_INDEX_WIDTH-1:0] group;
          group = hold_group[STAGES-1][rank];
          hold_onehot_q[rank] <= hold_valid[STAGES-1][rank] ? CELL_GROUPS'(1) << group : '0;
          repeat_q[rank] <= group_pop[group];
          rank_row_q[rank] <= head_row[group];
          rank_next_row_q[rank] <= second_row[group];
        end
      end
    end

    // Writes of this cycle, decoded by group from the registered groups
    always_comb begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        alloc_write_mask[group] = 1'b0;
        alloc_write_held[group] = 1'b0;
        alloc_group_lane[group] = '0;
        for (int rank = 0; rank < LANES; rank++) begin
          if (hold_onehot_q[rank][group]) alloc_write_held[group] = 1'b1;
          if (hold_onehot_q[rank][group] && rank_taken[rank]) begin
            alloc_write_mask[group] = 1'b1;
            alloc_group_lane[group] = rank_lane[rank];
          end
        end
      end
    end

    // Writes of this cycle, by lane
    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [GROUP_INDEX_WIDTH-1:0] group;
        logic [ROW_WIDTH-1:0] row;
        logic valid;
        group = '0;
        row   = '0;
        valid = 1'b0;
        for (int rank = 0; rank < LANES; rank++) begin
          if (int'(lane_rank[lane]) == rank) begin
            group = hold_group[STAGES][rank];
            valid = hold_valid[STAGES][rank];
            row   = repeat_q[rank] ? rank_next_row_q[rank] : rank_row_q[rank];
          end
        end
        alloc_lane_grant[lane] = lane_alloc_req[lane] && valid;
        alloc_lane_drop[lane]  = lane_alloc_req[lane] && !valid;
        alloc_lane_group[lane] = group;
        alloc_lane_row[lane]   = row;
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
          unused = hold_valid[STAGES][rank] && !rank_taken[rank];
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
          if (pushes != '0 || returned || chosen[group]) begin
            open_q[group] <= open_q[group] + FREE_COUNT_WIDTH'(pushes) +
                FREE_COUNT_WIDTH'(returned) - FREE_COUNT_WIDTH'(chosen[group]);
          end
        end
      end
    end
  end else begin : gen_same_cycle
    logic [CANDIDATES-1:0] usable;
    logic [RANK_WIDTH-1:0] usable_rank[CANDIDATES];
    logic [LANE_RANK_WIDTH-1:0] lane_rank[LANES];
    logic [CELL_GROUPS-1:0] avail;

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
        usable[cand] = cand_valid_q[cand] && avail_q[cand_group_q[cand]] && !read_here;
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
      alloc_group_lane = '0;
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
        if (alloc_lane_grant[lane]) begin
          alloc_write_mask[group] = 1'b1;
          alloc_group_lane[group] = PORT_WIDTH'(lane);
        end
      end
    end

    assign alloc_write_held = alloc_write_mask;
    assign alloc_arb_write_valid = '0;
    assign alloc_arb_write_group = '0;
    assign hold_valid = '0;
    assign hold_group = '0;
    assign return_valid_q = '0;
    assign return_group_q = '0;
    assign open_q = '0;

    // Groups with a free row, rotated to the search pointer
    always_comb begin
      for (int group = 0; group < CELL_GROUPS; group++) avail[group] = avail_q[group];
      for (int step = 0; step < CELL_GROUPS; step++) begin
        rotated[step] = avail[GROUP_INDEX_WIDTH'(search_pointer+GROUP_INDEX_WIDTH'(step))];
      end
    end
  end

  assign group_pop = alloc_write_mask;

  // Inclusive prefix counts in log depth, each held as a thermometer code
  // (bit k set for a count of at least k), so that a level is one AND-OR
  // rather than an adder. They saturate one above the candidate count, so
  // that only the k-th available group matches rank k.
  always_comb begin
    logic sum;
    sum = 1'b0;
    for (int step = 0; step < CELL_GROUPS; step++) begin
      reach[0][step] = '0;
      reach[0][step][1] = rotated[step];
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int step = 0; step < CELL_GROUPS; step++) begin
        if (step >= (1 << level)) begin
          for (int count = 1; count <= LIMIT; count++) begin
            sum = reach[level][step][count] || reach[level][step-(1<<level)][count];
            for (int low = 1; low < count; low++) begin
              sum = sum || (reach[level][step][low] && reach[level][step-(1<<level)][count-low]);
            end
            reach[level+1][step][count] = sum;
          end
        end else begin
          reach[level+1][step] = reach[level][step];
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
        if (rotated[step] && reach[LEVELS][step][cand+1] && !reach[LEVELS][step][cand+2]) begin
          next_valid[cand] = 1'b1;
          next_group[cand] = next_group[cand] |
              GROUP_INDEX_WIDTH'(search_pointer + GROUP_INDEX_WIDTH'(step));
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

  // Ring pointers and counts; a group can take a read free and a release in
  // one cycle. The pop comes late from the lane choice, so it only selects
  // between flags summed ahead of it. Chosen ahead, the counts take each
  // pop a cycle late from a register, and the count shown subtracts it.
  logic [CELL_GROUPS-1:0] pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        ring_head_q[group] <= '0;
        ring_tail_q[group] <= '0;
        count_q[group] <= FULL_COUNT;
      end
      avail_q <= '1;
      pop_q <= '0;
    end else begin
      pop_q <= AHEAD ? group_pop : '0;
      for (int group = 0; group < CELL_GROUPS; group++) begin
        logic [1:0] pushes;
        logic [FREE_COUNT_WIDTH-1:0] pushed;
        logic [FREE_COUNT_WIDTH-1:0] popped;
        pushes = 2'(group_alloc_free_valid[group]) + 2'(commit_alloc_release_valid[group]);
        pushed = count_q[group] + FREE_COUNT_WIDTH'(pushes);
        popped = pushed - 1'b1;
        if (group_pop[group]) ring_head_q[group] <= ring_head_q[group] + 1'b1;
        if (pushes != '0) ring_tail_q[group] <= ring_tail_q[group] + ROW_WIDTH'(pushes);
        if (AHEAD) begin
          if (pop_q[group] || pushes != '0) begin
            count_q[group] <= pop_q[group] ? popped : pushed;
          end
        end else if (group_pop[group] || pushes != '0) begin
          count_q[group] <= group_pop[group] ? popped : pushed;
          avail_q[group] <= group_pop[group] ? (popped != '0) : (pushed != '0);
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
    for (int group = 0; group < CELL_GROUPS; group++) begin
      alloc_free_count[group] = count_q[group] - FREE_COUNT_WIDTH'(pop_q[group]);
    end
  end

endmodule
