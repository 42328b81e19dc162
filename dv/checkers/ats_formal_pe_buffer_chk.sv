// PE shared buffer ownership and order checker

module ats_formal_pe_buffer_chk
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int PE_CELLS = 256,
    parameter int LANES = 1,
    parameter int CELL_GROUPS = 4,
    parameter int GROUP_INDEX_WIDTH = 2,
    parameter int ROW_WIDTH = 6,
    parameter int FREE_COUNT_WIDTH = 7
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic          [      LANES-1:0]                        lane_grant,
    input logic          [      LANES-1:0][GROUP_INDEX_WIDTH-1:0] lane_group,
    input logic          [      LANES-1:0][        ROW_WIDTH-1:0] lane_row,
    input pe_cell_desc_t [      LANES-1:0]                        lane_desc,
    input logic          [  NUM_LINKS-1:0]                        arb_grant,
    input logic          [  NUM_LINKS-1:0][GROUP_INDEX_WIDTH-1:0] arb_group,
    input logic          [  NUM_LINKS-1:0][        ROW_WIDTH-1:0] arb_row,
    input logic          [  NUM_LINKS-1:0]                        arb_mcast,
    input logic          [CELL_GROUPS-1:0]                        free_valid,
    input logic          [CELL_GROUPS-1:0][        ROW_WIDTH-1:0] free_row,
    input logic          [CELL_GROUPS-1:0][ FREE_COUNT_WIDTH-1:0] free_count
);

  localparam int ROWS = 1 << ROW_WIDTH;
  localparam int PTR_WIDTH = GROUP_INDEX_WIDTH + ROW_WIDTH;
  localparam int OUTPUT_INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int QUEUES = NUM_LINKS * 2 * NUM_CLASSES;

  typedef enum logic [1:0] {
    OWNER_FREE  = 2'd0,
    OWNER_QUEUE = 2'd1,
    OWNER_READ  = 2'd2
  } owner_e;

  function automatic int queue_of_desc(pe_cell_desc_t desc);
    return (int'(desc.out_link[OUTPUT_INDEX_WIDTH-1:0]) * 2 + int'(desc.mcast)) * NUM_CLASSES +
        int'(desc.traffic_class);
  endfunction

  // Ghost owners and queue contents
  owner_e owner_q[PE_CELLS];
  int queue_of_q[PE_CELLS];
  logic [PTR_WIDTH-1:0] queue_q[QUEUES][$];
  int free_owned[CELL_GROUPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < PE_CELLS; index++) owner_q[index] <= OWNER_FREE;
      for (int queue = 0; queue < QUEUES; queue++) queue_q[queue].delete();
    end else begin
      for (int group = 0; group < CELL_GROUPS; group++) begin
        if (free_valid[group]) owner_q[{GROUP_INDEX_WIDTH'(group), free_row[group]}] <= OWNER_FREE;
      end
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (arb_grant[out]) begin
          logic [PTR_WIDTH-1:0] row_ptr;
          row_ptr = {arb_group[out], arb_row[out]};
          owner_q[row_ptr] <= OWNER_READ;
          if (queue_q[queue_of_q[row_ptr]].size() != 0 && queue_q[queue_of_q[row_ptr]][0] == row_ptr) begin
            void'(queue_q[queue_of_q[row_ptr]].pop_front());
          end
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_grant[lane]) begin
          logic [PTR_WIDTH-1:0] row_ptr;
          row_ptr = {lane_group[lane], lane_row[lane]};
          owner_q[row_ptr] <= OWNER_QUEUE;
          queue_of_q[row_ptr] <= queue_of_desc(lane_desc[lane]);
          queue_q[queue_of_desc(lane_desc[lane])].push_back(row_ptr);
        end
      end
    end
  end

  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      free_owned[group] = 0;
      for (int row = 0; row < ROWS; row++) begin
        if (owner_q[group*ROWS+row] == OWNER_FREE) free_owned[group]++;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    a_write_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_grant[lane] |-> owner_q[{lane_group[lane], lane_row[lane]}] == OWNER_FREE)
    else
      $error(
          "pe_buffer ownership: lane %0d writes row %0d:%0d, which is not free",
          lane,
          lane_group[lane],
          lane_row[lane]
      );
  end

  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_out
    logic [PTR_WIDTH-1:0] row_ptr;
    logic [1:0][PTR_WIDTH-1:0] grant_ptr_q;
    logic head_match;

    assign row_ptr = {arb_group[out], arb_row[out]};

    always_comb begin
      head_match = queue_q[queue_of_q[row_ptr]].size() != 0 &&
          queue_q[queue_of_q[row_ptr]][0] == row_ptr;
    end

    a_read_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_grant[out] |-> owner_q[row_ptr] == OWNER_QUEUE &&
        queue_of_q[row_ptr] / (2 * NUM_CLASSES) == out)
    else
      $error("pe_buffer ownership: output %0d reads row %0d, which it does not hold", out, row_ptr);

    // Hold each grant's row until its free is due
    always_ff @(posedge clk) grant_ptr_q <= {grant_ptr_q[0], row_ptr};

    // A unicast read is its row's last reference, so the row is freed two
    // cycles after the read grant, once slice 0 has compared the count
    a_read_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_grant[out] && !arb_mcast[out] |-> ##2
        free_valid[grant_ptr_q[1][PTR_WIDTH-1:ROW_WIDTH]] &&
        free_row[grant_ptr_q[1][PTR_WIDTH-1:ROW_WIDTH]] == grant_ptr_q[1][ROW_WIDTH-1:0])
    else $error("pe_buffer ownership: row read by output %0d was not freed", out);

    a_read_order :
    assert property (@(posedge clk) disable iff (!rst_n) arb_grant[out] |-> head_match)
    else $error("pe_buffer order: output %0d reads row %0d ahead of an older row", out, row_ptr);
  end

  for (genvar group = 0; group < CELL_GROUPS; group++) begin : gen_group
    a_free_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[group] |-> owner_q[{GROUP_INDEX_WIDTH'(group), free_row[group]}] == OWNER_READ)
    else $error("pe_buffer ownership: row %0d:%0d freed without a read", group, free_row[group]);

    a_free_count :
    assert property (@(posedge clk) disable iff (!rst_n) int'(free_count[group]) == free_owned[group])
    else
      $error(
          "pe_buffer ownership: group %0d counts %0d free rows, %0d are free",
          group,
          free_count[group],
          free_owned[group]
      );
  end

endmodule
