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
    // rows released by reads
    input  logic [CELL_GROUPS-1:0]                        group_alloc_free_valid,
    input  logic [CELL_GROUPS-1:0][        ROW_WIDTH-1:0] group_alloc_free_row,
    output logic [CELL_GROUPS-1:0][ FREE_COUNT_WIDTH-1:0] alloc_free_count
);

  localparam int SEGMENT = CELL_GROUPS / LANES;
  localparam int OFFSET_WIDTH = (SEGMENT > 1) ? $clog2(SEGMENT) : 1;
  localparam int LANE_INDEX_WIDTH = (LANES > 1) ? $clog2(LANES) : 1;
  localparam logic [FREE_COUNT_WIDTH-1:0] FULL_COUNT = FREE_COUNT_WIDTH'(ROWS);

  if (CELL_GROUPS % LANES != 0 || SEGMENT > 16 || (1 << OFFSET_WIDTH) != SEGMENT ||
      (1 << ROW_WIDTH) != ROWS) begin : gen_size_check
    $error("ats_pe_buffer_alloc: groups must split into lane segments of 2 to 16");
  end

  // Free rings, one per group
  logic [ROW_WIDTH-1:0] ring_q[CELL_GROUPS][ROWS];
  logic [ROW_WIDTH-1:0] ring_head_q[CELL_GROUPS];
  logic [ROW_WIDTH-1:0] ring_tail_q[CELL_GROUPS];
  logic [FREE_COUNT_WIDTH-1:0] count_q[CELL_GROUPS];

  // Candidate per segment for the next cycle
  logic [LANES-1:0] cand_valid_q;
  logic [OFFSET_WIDTH-1:0] cand_offset_q[LANES];
  logic [LANE_INDEX_WIDTH-1:0] rotate_q;

  logic [LANES-1:0] segment_used;
  logic [LANES-1:0] segment_lane_valid;
  logic [LANE_INDEX_WIDTH-1:0] lane_segment[LANES];
  logic [CELL_GROUPS-1:0] group_pop;
  logic [ROW_WIDTH-1:0] head_row[CELL_GROUPS];
  logic [LANES-1:0] next_valid;
  logic [OFFSET_WIDTH-1:0] next_offset[LANES];

  // Map lanes to segments, rotating every cycle; the lane count is a power of two
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_segment[lane] = rotate_q + LANE_INDEX_WIDTH'(lane);
    end
  end

  always_comb begin
    segment_lane_valid = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int segment = 0; segment < LANES; segment++) begin
        if (int'(lane_segment[lane]) == segment) segment_lane_valid[segment] = lane_alloc_req[lane];
      end
    end
  end

  assign segment_used = segment_lane_valid & cand_valid_q;

  // Head row of every ring
  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      head_row[group] = ring_q[group][ring_head_q[group]];
    end
  end

  // Grants
  always_comb begin
    alloc_write_mask = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [GROUP_INDEX_WIDTH-1:0] group;
      logic valid;
      group = '0;
      valid = 1'b0;
      for (int segment = 0; segment < LANES; segment++) begin
        if (int'(lane_segment[lane]) == segment) begin
          group = GROUP_INDEX_WIDTH'(segment * SEGMENT + int'(cand_offset_q[segment]));
          valid = cand_valid_q[segment];
        end
      end
      alloc_lane_grant[lane] = lane_alloc_req[lane] && valid;
      alloc_lane_drop[lane]  = lane_alloc_req[lane] && !valid;
      alloc_lane_group[lane] = group;
      alloc_lane_row[lane]   = head_row[group];
      if (alloc_lane_grant[lane]) alloc_write_mask[group] = 1'b1;
    end
  end

  assign group_pop = alloc_write_mask;

  // Next candidate of each segment, searched from the one after the current.
  // A group allocated now keeps its candidacy only with a second free row,
  // because its count register does not show this pop until next cycle.
  always_comb begin
    for (int segment = 0; segment < LANES; segment++) begin
      logic [SEGMENT-1:0] avail;
      next_valid[segment]  = 1'b0;
      next_offset[segment] = cand_offset_q[segment];
      for (int offset = 0; offset < SEGMENT; offset++) begin
        logic popped;
        popped = segment_used[segment] && (int'(cand_offset_q[segment]) == offset);
        avail[offset] = (count_q[segment*SEGMENT+offset] > FREE_COUNT_WIDTH'(popped));
      end
      for (int step = SEGMENT - 1; step >= 0; step--) begin
        logic [OFFSET_WIDTH-1:0] offset;
        offset = cand_offset_q[segment] + OFFSET_WIDTH'(step + 1);
        if (avail[offset]) begin
          next_valid[segment]  = 1'b1;
          next_offset[segment] = offset;
        end
      end
    end
  end

  // Candidate registers, refreshed every cycle so they follow the free counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= '0;
      rotate_q <= '0;
      for (int segment = 0; segment < LANES; segment++) cand_offset_q[segment] <= '0;
    end else begin
      cand_valid_q <= next_valid;
      rotate_q <= (int'(rotate_q) == LANES - 1) ? '0 : rotate_q + 1'b1;
      for (int segment = 0; segment < LANES; segment++) begin
        cand_offset_q[segment] <= next_offset[segment];
      end
    end
  end

  // Ring pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        ring_head_q[group] <= '0;
        ring_tail_q[group] <= '0;
        count_q[group] <= FULL_COUNT;
      end
    end else begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        if (group_pop[group]) ring_head_q[group] <= ring_head_q[group] + 1'b1;
        if (group_alloc_free_valid[group]) ring_tail_q[group] <= ring_tail_q[group] + 1'b1;
        if (group_pop[group] != group_alloc_free_valid[group]) begin
          count_q[group] <= group_pop[group] ? count_q[group] - 1'b1 : count_q[group] + 1'b1;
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
      end
    end
  end

  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) alloc_free_count[group] = count_q[group];
  end

endmodule
