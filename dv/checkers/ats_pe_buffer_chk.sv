// PE shared buffer checker

module ats_pe_buffer_chk
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int PE_CELLS = 256,
    parameter int CELL_GROUPS = 4,
    parameter int LANES = 1,
    parameter int ROW_WIDTH = 6,
    parameter int GROUP_INDEX_WIDTH = 2,
    parameter int FREE_COUNT_WIDTH = 7,
    parameter int COUNT_WIDTH = 9,
    parameter int QUEUES_PER_OUTPUT = 16,
    parameter int QUEUE_INDEX_WIDTH = 4
) (
    input logic                                                                    clk,
    // The shadow registers reset with the unit, and the assertions sample the same reset
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the slot flag and phase are used
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_t                                                                  frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [  NUM_LINKS-1:0]                                         start_valid,
    input pe_cell_desc_t [  NUM_LINKS-1:0]                                         start,
    input logic          [      LANES-1:0]                                         lane_grant,
    input logic          [      LANES-1:0][GROUP_INDEX_WIDTH-1:0]                  lane_group,
    input logic          [      LANES-1:0][        ROW_WIDTH-1:0]                  lane_row,
    input logic          [CELL_GROUPS-1:0]                                         write_mask,
    input logic          [CELL_GROUPS-1:0][ FREE_COUNT_WIDTH-1:0]                  free_count,
    input logic          [CELL_GROUPS-1:0]                                         group_free_valid,
    input logic          [CELL_GROUPS-1:0][        ROW_WIDTH-1:0]                  group_free_row,
    input logic          [CELL_GROUPS-1:0]                                         release_valid,
    input logic          [CELL_GROUPS-1:0][        ROW_WIDTH-1:0]                  release_row,
    input logic          [      LANES-1:0][   BEATS_PER_CELL-1:0]                  write_valid,
    input logic          [      LANES-1:0]                                         lane_drop,
    input logic          [CELL_GROUPS-1:0]                                         read_valid,
    input logic          [  NUM_LINKS-1:0]                                         arb_req,
    input logic          [  NUM_LINKS-1:0]                                         arb_chosen,
    input logic          [  NUM_LINKS-1:0]                                         arb_grant,
    input logic          [  NUM_LINKS-1:0]                                         deq_valid,
    input logic          [  NUM_LINKS-1:0][QUEUE_INDEX_WIDTH-1:0]                  deq_index,
    input logic          [  NUM_LINKS-1:0][QUEUES_PER_OUTPUT-1:0][COUNT_WIDTH-1:0] queue_count,
    input logic          [  NUM_LINKS-1:0]                                         pick_valid,
    input pe_pick_t      [  NUM_LINKS-1:0]                                         pick,
    input logic          [  NUM_LINKS-1:0][      NUM_CLASSES-1:0]                  uc_ready,
    input logic          [  NUM_LINKS-1:0][      NUM_CLASSES-1:0]                  mc_ready
);

  localparam int ROWS = 1 << ROW_WIDTH;
  localparam int PTR_WIDTH = GROUP_INDEX_WIDTH + ROW_WIDTH;

  // Shadow of every row: set from its write until it is freed
  logic [PE_CELLS-1:0] held_q;
  int free_total;
  int queued_total;
  int writing_total;
  logic [LANES-1:0][BEATS_PER_CELL-1:0] grant_hist_q;
  logic [CELL_GROUPS-1:0][3:0] starts_per_group;
  logic [CELL_GROUPS-1:0][1:0] pushed_q;
  logic [CELL_GROUPS-1:0] spare;

  always_comb begin
    free_total = 0;
    queued_total = 0;
    writing_total = 0;
    for (int group = 0; group < CELL_GROUPS; group++) free_total += int'(free_count[group]);
    for (int lane = 0; lane < LANES; lane++) writing_total += $countones(grant_hist_q[lane]);
    for (int out = 0; out < NUM_LINKS; out++) begin
      for (int queue = 0; queue < QUEUES_PER_OUTPUT; queue++) begin
        queued_total += int'(queue_count[out][queue]);
      end
    end
  end

  // Writes that hold a row; close markers go down the write pipeline too
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_hist_q <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        grant_hist_q[lane] <= {grant_hist_q[lane][BEATS_PER_CELL-2:0], lane_grant[lane]};
      end
    end
  end

  logic unused_write_valid;
  assign unused_write_valid = ^write_valid;

  // Access starts in each group: writes and the read start
  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      starts_per_group[group] = 4'(read_valid[group]);
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_grant[lane] && int'(lane_group[lane]) == group) starts_per_group[group]++;
      end
    end
  end

  // Rows pushed back last cycle are not yet offered to writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
    end else begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        pushed_q[group] <= 2'(group_free_valid[group]) + 2'(release_valid[group]);
      end
    end
  end

  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      spare[group] = (int'(free_count[group]) > int'(pushed_q[group])) && !read_valid[group] &&
          !write_mask[group];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        if (group_free_valid[group]) held_q[group*ROWS+int'(group_free_row[group])] <= 1'b0;
        if (release_valid[group]) held_q[group*ROWS+int'(release_row[group])] <= 1'b0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_grant[lane]) held_q[int'({lane_group[lane], lane_row[lane]})] <= 1'b1;
      end
    end
  end

  // No leak: every row is free or held, and a held row is being written, on
  // a unicast queue, or held by multicast (a segment, a replication or a
  // segment entry)
  a_no_leak :
  assert property (@(posedge clk) disable iff (!rst_n) free_total + $countones(held_q) == PE_CELLS)
  else $error("pe_buffer: %0d free + %0d held != %0d", free_total, $countones(held_q), PE_CELLS);

  a_held_covers_queued :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      held_q
  ) >= queued_total + writing_total)
  else
    $error(
        "pe_buffer: %0d rows held, %0d queued or writing",
        $countones(
            held_q
        ),
        queued_total + writing_total
    );

  // A unicast cell is dropped only when every group with a row free since
  // the cycle before is taken by a read or a write in its start cycle. Where
  // writes take groups chosen ahead, the allocator's checker holds the rule.
  if (LANES <= 2) begin : gen_drop
    a_drop_only_when_full :
    assert property (@(posedge clk) disable iff (!rst_n) lane_drop != '0 |-> spare == '0)
    else $error("pe_buffer: cell dropped while groups %b had a free row", spare);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    logic [PTR_WIDTH-1:0] ptr;
    assign ptr = {lane_group[lane], lane_row[lane]};

    // No row both free and queued
    a_write_free_row :
    assert property (@(posedge clk) disable iff (!rst_n) lane_grant[lane] |-> !held_q[ptr])
    else $error("pe_buffer: lane %0d wrote row %0d that is still queued", lane, ptr);

    a_write_has_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_grant[lane] |-> free_count[lane_group[lane]] != '0)
    else $error("pe_buffer: lane %0d wrote group %0d with no free row", lane, lane_group[lane]);

    a_write_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_grant[lane] |-> write_mask[lane_group[lane]])
    else $error("pe_buffer: write mask misses lane %0d", lane);
  end

  for (genvar group = 0; group < CELL_GROUPS; group++) begin : gen_group
    // One access start per group per cycle
    a_one_start :
    assert property (@(posedge clk) disable iff (!rst_n) starts_per_group[group] <= 4'd1)
    else $error("pe_buffer: %0d accesses start in group %0d", starts_per_group[group], group);

    a_free_of_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_free_valid[group] |-> held_q[group*ROWS+int'(group_free_row[group])])
    else
      $error("pe_buffer: group %0d freed row %0d that was not held", group, group_free_row[group]);

    a_release_of_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[group] |-> held_q[group*ROWS+int'(release_row[group])])
    else
      $error("pe_buffer: group %0d released row %0d that was not held", group, release_row[group]);

    a_read_only_free_group :
    assert property (@(posedge clk) disable iff (!rst_n) read_valid[group] |-> !write_mask[group])
    else $error("pe_buffer: read and write start in group %0d", group);
  end

  for (genvar link = 0; link < NUM_LINKS; link++) begin : gen_link
    // Writes start only in this input's phase slot, to a real output
    a_start_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_valid[link] |-> frame.data_slot && int'(frame.data_slot_index) % 8 == link % 8)
    else $error("pe_buffer: input %0d started outside its phase slot", link);

    a_start_output :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_valid[link] |-> int'(start[link].out_link) < NUM_LINKS)
    else $error("pe_buffer: input %0d names output %0d", link, start[link].out_link);

    a_chosen_requested :
    assert property (@(posedge clk) disable iff (!rst_n) arb_chosen[link] |-> arb_req[link])
    else $error("pe_buffer: output %0d chosen without a request", link);

    a_deq_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n)
        deq_valid[link] |-> (deq_index[link][QUEUE_INDEX_WIDTH-1] ?
                             mc_ready[link][deq_index[link][CLASS_WIDTH-1:0]] :
                             queue_count[link][deq_index[link]] != '0))
    else $error("pe_buffer: output %0d dequeued an empty queue", link);

    a_pick_ready_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick_valid[link] |-> (pick[link].mcast ? mc_ready[link][pick[link].traffic_class] :
                                                 uc_ready[link][pick[link].traffic_class]))
    else $error("pe_buffer: output %0d picked an empty queue", link);
  end

endmodule
