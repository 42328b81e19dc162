// PE buffer write allocator checker

module ats_pe_buffer_alloc_chk #(
    parameter int CELL_GROUPS = 4,
    parameter int LANES = 1,
    parameter int GROUP_INDEX_WIDTH = 2,
    parameter int FREE_COUNT_WIDTH = 7,
    parameter int ROW_WIDTH = 6,
    parameter int STAGES = 1,
    parameter int CANDIDATES = 3,
    parameter bit AHEAD = 1'b0
) (
    input logic                                                                 clk,
    input logic                                                                 rst_n,
    input logic [CELL_GROUPS-1:0]                                               avail,
    input logic [ CANDIDATES-1:0]                                               next_valid,
    input logic [       STAGES:0][            LANES-1:0]                        hold_valid,
    input logic [       STAGES:0][            LANES-1:0][GROUP_INDEX_WIDTH-1:0] hold_group,
    input logic [      LANES-1:0]                                               return_valid,
    input logic [      LANES-1:0][GROUP_INDEX_WIDTH-1:0]                        return_group,
    input logic [CELL_GROUPS-1:0][ FREE_COUNT_WIDTH-1:0]                        open_count,
    input logic [CELL_GROUPS-1:0][ FREE_COUNT_WIDTH-1:0]                        free_count,
    input logic [      LANES-1:0]                                               lane_grant,
    input logic [      LANES-1:0][GROUP_INDEX_WIDTH-1:0]                        lane_group,
    input logic [      LANES-1:0][        ROW_WIDTH-1:0]                        lane_row,
    input logic [CELL_GROUPS-1:0]                                               write_mask,
    input logic [CELL_GROUPS-1:0][        ROW_WIDTH-1:0]                        group_row
);

  // Writes decoded by group, counted against the grants
  int granted;

  always_comb begin
    granted = 0;
    for (int lane = 0; lane < LANES; lane++) granted += int'(lane_grant[lane]);
  end

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(write_mask) == granted)
  else
    $error(
        "pe_buffer_alloc: %0d lanes granted and %0d groups written", granted, $countones(write_mask)
    );

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane_write
    // A granted lane writes the head row of its group, and its group is decoded
    a_lane_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_grant[lane] |-> write_mask[lane_group[lane]] && lane_row[lane] == group_row[lane_group[lane]])
    else
      $error(
          "pe_buffer_alloc: lane %0d took row %0d of group %0d, whose head row is %0d",
          lane,
          lane_row[lane],
          lane_group[lane],
          group_row[lane_group[lane]]
      );
  end

  if (AHEAD) begin : gen_ahead
    // Rows held by choices and returns, per group
    int held[CELL_GROUPS];

    always_comb begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        held[group] = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          for (int age = 1; age <= STAGES; age++) begin
            if (hold_valid[age][lane] && int'(hold_group[age][lane]) == group) held[group]++;
          end
          if (return_valid[lane] && int'(return_group[lane]) == group) held[group]++;
        end
      end
    end

    for (genvar group = 0; group < CELL_GROUPS; group++) begin : gen_group
      // Every free row is open or held by exactly one choice
      a_open_rows :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(free_count[group]) == int'(open_count[group]) + held[group])
      else
        $error(
            "pe_buffer_alloc: group %0d has %0d free rows, %0d open and %0d held",
            group,
            free_count[group],
            open_count[group],
            held[group]
        );
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
      // A lane goes without a group only when fewer groups than it needs were open
      a_search_complete :
      assert property (@(posedge clk) disable iff (!rst_n) !next_valid[lane] |-> $countones(
          avail
      ) <= lane)
      else
        $error("pe_buffer_alloc: lane %0d found no group with %0d open", lane, $countones(avail));

      // The lanes of one cycle hold different groups
      for (genvar other = lane + 1; other < LANES; other++) begin : gen_other
        a_groups_apart :
        assert property (@(posedge clk) disable iff (!rst_n)
            hold_valid[0][lane] && hold_valid[0][other] |-> hold_group[0][lane] != hold_group[0][other])
        else $error("pe_buffer_alloc: lanes %0d and %0d hold one group", lane, other);
      end
    end
  end

endmodule
