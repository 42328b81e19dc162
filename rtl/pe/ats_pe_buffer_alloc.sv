// PE buffer write allocator

module ats_pe_buffer_alloc #(
    parameter int CELL_GROUPS = 4,
    parameter int LANES = 1,
    parameter int ROWS = 64,
    parameter int GROUP_INDEX_WIDTH = (CELL_GROUPS > 1) ? $clog2(CELL_GROUPS) : 1,
    parameter int ROW_WIDTH = $clog2(ROWS),
    parameter int FREE_COUNT_WIDTH = $clog2(ROWS + 1)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // write requests and grants, per lane
    input  logic [      LANES-1:0]                        lane_alloc_req,
    output logic [      LANES-1:0]                        alloc_lane_grant,
    output logic [      LANES-1:0][GROUP_INDEX_WIDTH-1:0] alloc_lane_group,
    output logic [      LANES-1:0][        ROW_WIDTH-1:0] alloc_lane_row,
    output logic [      LANES-1:0]                        alloc_lane_drop,
    output logic [CELL_GROUPS-1:0]                        alloc_write_mask,
    // group in which each read lane starts a read this cycle
    input  logic [      LANES-1:0]                        arb_alloc_read_valid,
    input  logic [      LANES-1:0][GROUP_INDEX_WIDTH-1:0] arb_alloc_read_group,
    // rows released by reads and by cells that failed their CRC
    input  logic [CELL_GROUPS-1:0]                        group_alloc_free_valid,
    input  logic [CELL_GROUPS-1:0][        ROW_WIDTH-1:0] group_alloc_free_row,
    input  logic [CELL_GROUPS-1:0]                        commit_alloc_release_valid,
    input  logic [CELL_GROUPS-1:0][        ROW_WIDTH-1:0] commit_alloc_release_row,
    output logic [CELL_GROUPS-1:0][ FREE_COUNT_WIDTH-1:0] alloc_free_count
);

  // The search runs on registers only, so a candidate may have lost its last
  // row to a write in the cycle of the search. Reads take at most LANES
  // candidates, such emptied ones LANES and earlier writes LANES - 1, so
  // three times LANES candidates always leave one for every write.
  localparam int CANDIDATES = (3 * LANES < CELL_GROUPS) ? 3 * LANES : CELL_GROUPS;
  localparam int RANK_WIDTH = $clog2(CANDIDATES + 1);
  localparam int RANK_LEVELS = (CANDIDATES > 1) ? $clog2(CANDIDATES) : 1;
  localparam int LEVELS = (CELL_GROUPS > 1) ? $clog2(CELL_GROUPS) : 1;
  localparam int SEARCH_WIDTH = $clog2(CELL_GROUPS + 1);
  localparam int PLACE_WIDTH = (SEARCH_WIDTH > 4) ? SEARCH_WIDTH : 4;
  localparam int PLACE_HIGHS = (CANDIDATES + 1) / 8 + 1;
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
  logic [CELL_GROUPS-1:0] avail_q;
  // A copy of the free flags for the search, so that neither copy drives
  // both the search and the start
  logic [CELL_GROUPS-1:0] search_avail_q;

  // Candidates for the next cycle, in rotating group order
  logic [CANDIDATES-1:0] cand_valid_q;
  logic [GROUP_INDEX_WIDTH-1:0] cand_group_q[CANDIDATES];
  logic [CELL_GROUPS-1:0] cand_hot[CANDIDATES];
  logic [GROUP_INDEX_WIDTH-1:0] pointer_q;

  logic [CANDIDATES-1:0] usable;
  logic [CANDIDATES-1:0] taken;
  logic [RANK_WIDTH-1:0] usable_rank[RANK_LEVELS+1][CANDIDATES];
  logic [ROW_WIDTH-1:0] cand_row[CANDIDATES];
  logic [LANE_RANK_WIDTH-1:0] lane_rank[LANES];
  logic [CELL_GROUPS-1:0] group_pop;
  logic [ROW_WIDTH-1:0] head_row[CELL_GROUPS];
  logic [CELL_GROUPS-1:0] from_pointer_q;
  logic [CELL_GROUPS-1:0] below_pointer_q;
  logic [GROUP_INDEX_WIDTH-1:0] pointer_next;
  logic [CELL_GROUPS-1:0] upper;
  logic [CELL_GROUPS-1:0] lower;
  logic [SEARCH_WIDTH-1:0] upper_prefix[LEVELS+1][CELL_GROUPS];
  logic [SEARCH_WIDTH-1:0] lower_prefix[LEVELS+1][CELL_GROUPS];
  logic [7:0] upper_low[CELL_GROUPS];
  logic [PLACE_HIGHS-1:0] upper_high[CELL_GROUPS];
  logic [7:0] lower_low[CELL_GROUPS];
  logic [PLACE_HIGHS-1:0] lower_high[CELL_GROUPS];
  logic [CELL_GROUPS-1:0] upper_hot[CANDIDATES];
  logic [CELL_GROUPS-1:0] lower_hot[CANDIDATES];
  logic [CANDIDATES-1:0] upper_valid;
  logic [GROUP_INDEX_WIDTH-1:0] upper_group[CANDIDATES];
  logic [CANDIDATES-1:0] lower_valid;
  logic [GROUP_INDEX_WIDTH-1:0] lower_group[CANDIDATES];
  logic [SEARCH_WIDTH-1:0] upper_total;
  logic [CANDIDATES-1:0] next_valid;
  logic [GROUP_INDEX_WIDTH-1:0] next_group[CANDIDATES];

  // Candidate groups one-hot, decoded straight from their registers
  always_comb begin
    for (int cand = 0; cand < CANDIDATES; cand++) begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        cand_hot[cand][group] = (cand_group_q[cand] == GROUP_INDEX_WIDTH'(group));
      end
    end
  end

  // Candidates that still have a row and that no read takes
  always_comb begin
    for (int cand = 0; cand < CANDIDATES; cand++) begin
      logic read_here;
      read_here = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (arb_alloc_read_valid[lane] && arb_alloc_read_group[lane] == cand_group_q[cand]) begin
          read_here = 1'b1;
        end
      end
      usable[cand] = cand_valid_q[cand] && ((cand_hot[cand] & avail_q) != '0) && !read_here;
    end
  end

  // Rank the usable candidates in log depth, counting each one itself
  always_comb begin
    for (int cand = 0; cand < CANDIDATES; cand++) usable_rank[0][cand] = RANK_WIDTH'(usable[cand]);
    for (int level = 0; level < RANK_LEVELS; level++) begin
      for (int cand = 0; cand < CANDIDATES; cand++) begin
        if (cand >= (1 << level)) begin
          usable_rank[level+1][cand] = usable_rank[level][cand] + usable_rank[level][cand-(1<<level)];
        end else begin
          usable_rank[level+1][cand] = usable_rank[level][cand];
        end
      end
    end
  end

  // Rank of every lane among the requesters, counting the lane itself
  always_comb begin
    logic [LANE_RANK_WIDTH-1:0] count;
    count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count = count + LANE_RANK_WIDTH'(lane_alloc_req[lane]);
      lane_rank[lane] = count;
    end
  end

  // Head row of every ring
  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      head_row[group] = ring_q[group][ring_head_q[group]];
    end
  end

  // Head row of every candidate, ready before the candidates are ranked
  always_comb begin
    for (int cand = 0; cand < CANDIDATES; cand++) cand_row[cand] = head_row[cand_group_q[cand]];
  end

  // Lane k among the requesters takes usable candidate k
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [GROUP_INDEX_WIDTH-1:0] group;
      logic [ROW_WIDTH-1:0] row;
      logic valid;
      group = '0;
      row = '0;
      valid = 1'b0;
      for (int cand = 0; cand < CANDIDATES; cand++) begin
        if (usable[cand] && usable_rank[RANK_LEVELS][cand] == RANK_WIDTH'(lane_rank[lane])) begin
          group = group | cand_group_q[cand];
          row = row | cand_row[cand];
          valid = 1'b1;
        end
      end
      alloc_lane_grant[lane] = lane_alloc_req[lane] && valid;
      alloc_lane_drop[lane]  = lane_alloc_req[lane] && !valid;
      alloc_lane_group[lane] = group;
      alloc_lane_row[lane]   = row;
    end
  end

  // A usable candidate is taken when its rank is within the number of
  // requesting lanes. The groups that start a write come from the one-hot
  // candidates, so no lane's group is decoded on the way to the pop.
  always_comb begin
    group_pop = '0;
    for (int cand = 0; cand < CANDIDATES; cand++) begin
      taken[cand] = usable[cand] &&
          (usable_rank[RANK_LEVELS][cand] <= RANK_WIDTH'(lane_rank[LANES-1]));
      if (taken[cand]) group_pop = group_pop | cand_hot[cand];
    end
  end

  assign alloc_write_mask = group_pop;

  // Split the free flags at the search pointer: the groups from the pointer
  // up come first, then the groups below it. Splitting with masks that are
  // kept beside the pointer costs far less than rotating the flags.
  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      upper[group] = search_avail_q[group] && from_pointer_q[group];
      lower[group] = search_avail_q[group] && below_pointer_q[group];
    end
  end

  // Inclusive prefix counts of both parts in log depth
  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      upper_prefix[0][group] = SEARCH_WIDTH'(upper[group]);
      lower_prefix[0][group] = SEARCH_WIDTH'(lower[group]);
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        if (group >= (1 << level)) begin
          upper_prefix[level+1][group] = upper_prefix[level][group] +
              upper_prefix[level][group-(1<<level)];
          lower_prefix[level+1][group] = lower_prefix[level][group] +
              lower_prefix[level][group-(1<<level)];
        end else begin
          upper_prefix[level+1][group] = upper_prefix[level][group];
          lower_prefix[level+1][group] = lower_prefix[level][group];
        end
      end
    end
  end

  // Decode every count in two small parts, so that a count bit drives a few
  // gates rather than one compare per candidate
  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      logic [PLACE_WIDTH-1:0] upper_place;
      logic [PLACE_WIDTH-1:0] lower_place;
      upper_place = PLACE_WIDTH'(upper_prefix[LEVELS][group]);
      lower_place = PLACE_WIDTH'(lower_prefix[LEVELS][group]);
      for (int value = 0; value < 8; value++) begin
        upper_low[group][value] = (upper_place[2:0] == 3'(value));
        lower_low[group][value] = (lower_place[2:0] == 3'(value));
      end
      for (int value = 0; value < PLACE_HIGHS; value++) begin
        upper_high[group][value] = (upper_place[PLACE_WIDTH-1:3] == (PLACE_WIDTH - 3)'(value));
        lower_high[group][value] = (lower_place[PLACE_WIDTH-1:3] == (PLACE_WIDTH - 3)'(value));
      end
    end
  end

  // The first CANDIDATES free groups of each part, in group order
  always_comb begin
    for (int cand = 0; cand < CANDIDATES; cand++) begin
      upper_valid[cand] = 1'b0;
      upper_group[cand] = '0;
      lower_valid[cand] = 1'b0;
      lower_group[cand] = '0;
      for (int group = 0; group < CELL_GROUPS; group++) begin
        upper_hot[cand][group] = upper[group] && upper_low[group][(cand+1)%8] &&
            upper_high[group][(cand+1)/8];
        lower_hot[cand][group] = lower[group] && lower_low[group][(cand+1)%8] &&
            lower_high[group][(cand+1)/8];
        if (upper_hot[cand][group]) begin
          upper_valid[cand] = 1'b1;
          upper_group[cand] = upper_group[cand] | GROUP_INDEX_WIDTH'(group);
        end
        if (lower_hot[cand][group]) begin
          lower_valid[cand] = 1'b1;
          lower_group[cand] = lower_group[cand] | GROUP_INDEX_WIDTH'(group);
        end
      end
    end
  end

  // The upper part goes first and the lower part fills the places behind
  // it. Each place takes its lower group by the decoded upper count rather
  // than by adding the count to every rank.
  always_comb begin
    upper_total = upper_prefix[LEVELS][CELL_GROUPS-1];
    for (int cand = 0; cand < CANDIDATES; cand++) begin
      next_valid[cand] = 1'b0;
      next_group[cand] = '0;
      if (upper_total > SEARCH_WIDTH'(cand)) begin
        next_valid[cand] = upper_valid[cand];
        next_group[cand] = upper_group[cand];
      end
      for (int ahead = 0; ahead <= cand; ahead++) begin
        if (upper_total == SEARCH_WIDTH'(ahead)) begin
          next_valid[cand] = lower_valid[cand-ahead];
          next_group[cand] = lower_group[cand-ahead];
        end
      end
    end
  end

  // Candidates follow the free counts every cycle, and the pointer steps by
  // one so that writes spread over the groups
  assign pointer_next = pointer_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= '0;
      pointer_q <= '0;
      from_pointer_q <= '1;
      below_pointer_q <= '0;
      for (int cand = 0; cand < CANDIDATES; cand++) cand_group_q[cand] <= '0;
    end else begin
      cand_valid_q <= next_valid;
      pointer_q <= pointer_next;
      for (int group = 0; group < CELL_GROUPS; group++) begin
        from_pointer_q[group]  <= (GROUP_INDEX_WIDTH'(group) >= pointer_next);
        below_pointer_q[group] <= (GROUP_INDEX_WIDTH'(group) < pointer_next);
      end
      for (int cand = 0; cand < CANDIDATES; cand++) cand_group_q[cand] <= next_group[cand];
    end
  end

  // Ring pointers, counts and free flags; a group can take a read free and a
  // release in one cycle. Both results of a pop are formed from the old count
  // and the pop, which comes late, only selects one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= '1;
      search_avail_q <= '1;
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
          logic [FREE_COUNT_WIDTH-1:0] pushed;
          logic still_free;
          pushed = count_q[group] + FREE_COUNT_WIDTH'(pushes);
          still_free = (pushes != '0) || (count_q[group] > FREE_COUNT_WIDTH'(1));
          count_q[group] <= group_pop[group] ? pushed - 1'b1 : pushed;
          avail_q[group] <= still_free || !group_pop[group];
          search_avail_q[group] <= still_free || !group_pop[group];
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
