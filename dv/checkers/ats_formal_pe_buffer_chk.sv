// PE shared buffer ownership, order and reference checker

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
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic          [      LANES-1:0]                            lane_grant,
    input logic          [      LANES-1:0][    GROUP_INDEX_WIDTH-1:0] lane_group,
    input logic          [      LANES-1:0][            ROW_WIDTH-1:0] lane_row,
    input pe_cell_desc_t [      LANES-1:0]                            lane_desc,
    input logic          [      LANES-1:0]                            commit_link,
    input pe_cell_desc_t [      LANES-1:0]                            commit_desc,
    input logic          [      LANES-1:0][GROUP_INDEX_WIDTH+ROW_WIDTH-1:0] commit_ptr,
    input logic          [CELL_GROUPS-1:0]                            release_valid,
    input logic          [CELL_GROUPS-1:0][            ROW_WIDTH-1:0] release_row,
    input logic          [  NUM_LINKS-1:0]                            arb_grant,
    input logic          [  NUM_LINKS-1:0][    GROUP_INDEX_WIDTH-1:0] arb_group,
    input logic          [  NUM_LINKS-1:0][            ROW_WIDTH-1:0] arb_row,
    input logic          [  NUM_LINKS-1:0]                            arb_mcast,
    input logic          [  NUM_LINKS-1:0][      PE_COPIES_WIDTH-1:0] arb_copies,
    input logic          [CELL_GROUPS-1:0]                            free_valid,
    input logic          [CELL_GROUPS-1:0]                            free_mcast,
    input logic          [CELL_GROUPS-1:0][            ROW_WIDTH-1:0] free_row,
    input logic          [CELL_GROUPS-1:0][     FREE_COUNT_WIDTH-1:0] free_count
);

  localparam int ROWS = 1 << ROW_WIDTH;
  localparam int PTR_WIDTH = GROUP_INDEX_WIDTH + ROW_WIDTH;
  localparam int OUTPUT_INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int UC_QUEUES = NUM_LINKS * NUM_CLASSES;
  localparam int NO_QUEUE = -1;

  typedef enum logic [1:0] {
    OWNER_FREE    = 2'd0,
    OWNER_WRITE   = 2'd1,
    OWNER_QUEUE   = 2'd2,
    OWNER_SEGMENT = 2'd3
  } owner_e;

  function automatic int uc_queue_of(logic [LINK_ID_WIDTH-1:0] out_link,
                                     logic [CLASS_WIDTH-1:0] traffic_class);
    return int'(out_link[OUTPUT_INDEX_WIDTH-1:0]) * NUM_CLASSES + int'(traffic_class);
  endfunction

  // Ghost state of every row: its owner, its unicast queue, the outputs
  // that have read it and the copies its reads were granted for
  owner_e owner_q[PE_CELLS];
  int queue_of_q[PE_CELLS];
  logic [NUM_LINKS-1:0] readers_q[PE_CELLS];
  int reads_q[PE_CELLS];
  int copies_q[PE_CELLS];
  logic [PTR_WIDTH-1:0] uc_queue_q[UC_QUEUES][$];
  int free_rows_q[CELL_GROUPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < PE_CELLS; index++) begin
        owner_q[index] <= OWNER_FREE;
        queue_of_q[index] <= NO_QUEUE;
        readers_q[index] <= '0;
        reads_q[index] <= 0;
        copies_q[index] <= 0;
      end
      for (int queue = 0; queue < UC_QUEUES; queue++) uc_queue_q[queue].delete();
      for (int group = 0; group < CELL_GROUPS; group++) free_rows_q[group] <= ROWS;
    end else begin
      // Free rows back to the ring
      for (int group = 0; group < CELL_GROUPS; group++) begin
        int taken;
        taken = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_grant[lane] && int'(lane_group[lane]) == group) taken++;
        end
        free_rows_q[group] <= free_rows_q[group] + int'(free_valid[group]) +
            int'(release_valid[group]) - taken;
        if (free_valid[group]) begin
          owner_q[{GROUP_INDEX_WIDTH'(group), free_row[group]}] <= OWNER_FREE;
        end
        if (release_valid[group]) begin
          owner_q[{GROUP_INDEX_WIDTH'(group), release_row[group]}] <= OWNER_FREE;
        end
      end

      // Count reads, and take a unicast read off its queue
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (arb_grant[out]) begin
          logic [PTR_WIDTH-1:0] row_ptr;
          int queue;
          row_ptr = {arb_group[out], arb_row[out]};
          queue = queue_of_q[row_ptr];
          readers_q[row_ptr][out] <= 1'b1;
          reads_q[row_ptr] <= reads_q[row_ptr] + 1;
          copies_q[row_ptr] <= int'(arb_copies[out]);
          if (!arb_mcast[out] && queue != NO_QUEUE && uc_queue_q[queue].size() != 0 &&
              uc_queue_q[queue][0] == row_ptr) begin
            void'(uc_queue_q[queue].pop_front());
          end
        end
      end

      // Queue good unicast cells
      for (int lane = 0; lane < LANES; lane++) begin
        if (commit_link[lane]) begin
          int queue;
          queue = uc_queue_of(commit_desc[lane].out_link, commit_desc[lane].traffic_class);
          owner_q[commit_ptr[lane]] <= OWNER_QUEUE;
          queue_of_q[commit_ptr[lane]] <= queue;
          uc_queue_q[queue].push_back(commit_ptr[lane]);
        end
      end

      // Take rows for new writes
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_grant[lane]) begin
          logic [PTR_WIDTH-1:0] row_ptr;
          row_ptr = {lane_group[lane], lane_row[lane]};
          owner_q[row_ptr] <= lane_desc[lane].mcast ? OWNER_SEGMENT : OWNER_WRITE;
          queue_of_q[row_ptr] <= NO_QUEUE;
          readers_q[row_ptr] <= '0;
          reads_q[row_ptr] <= 0;
          copies_q[row_ptr] <= 0;
        end
      end
    end
  end

  // Writes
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

    a_link_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_link[lane] |-> owner_q[commit_ptr[lane]] == OWNER_WRITE)
    else $error("pe_buffer ownership: lane %0d links row %0d, which it did not write", lane,
                commit_ptr[lane]);
  end

  // Reads
  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_out
    logic [PTR_WIDTH-1:0] row_ptr;
    logic [1:0][PTR_WIDTH-1:0] grant_ptr_q;
    logic head_match;
    logic last_copy;

    assign row_ptr = {arb_group[out], arb_row[out]};
    assign last_copy = reads_q[row_ptr] + 1 == int'(arb_copies[out]);

    always_comb begin
      head_match = queue_of_q[row_ptr] != NO_QUEUE &&
          uc_queue_q[queue_of_q[row_ptr]].size() != 0 &&
          uc_queue_q[queue_of_q[row_ptr]][0] == row_ptr;
    end

    // Hold each grant's row until its free is due
    always_ff @(posedge clk) grant_ptr_q <= {grant_ptr_q[0], row_ptr};

    a_read_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_grant[out] && !arb_mcast[out] |-> owner_q[row_ptr] == OWNER_QUEUE &&
        queue_of_q[row_ptr] / NUM_CLASSES == out)
    else
      $error("pe_buffer ownership: output %0d reads row %0d, which it does not hold", out, row_ptr);

    a_read_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_grant[out] && !arb_mcast[out] |-> head_match)
    else $error("pe_buffer order: output %0d reads row %0d ahead of an older row", out, row_ptr);

    a_read_single :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_grant[out] && !arb_mcast[out] |-> arb_copies[out] == PE_COPIES_WIDTH'(1))
    else $error("pe_buffer references: output %0d reads unicast row %0d for %0d copies", out,
                row_ptr, arb_copies[out]);

    // A multicast row is read once by each output it is replicated to, and
    // every read of it carries the same number of copies
    a_mcast_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_grant[out] && arb_mcast[out] |-> owner_q[row_ptr] == OWNER_SEGMENT)
    else $error("pe_buffer ownership: output %0d reads row %0d, which holds no multicast cell",
                out, row_ptr);

    a_mcast_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_grant[out] && arb_mcast[out] |-> !readers_q[row_ptr][out])
    else $error("pe_buffer references: output %0d reads multicast row %0d twice", out, row_ptr);

    a_mcast_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_grant[out] && arb_mcast[out] |-> arb_copies[out] != '0 &&
        int'(arb_copies[out]) > reads_q[row_ptr] &&
        (reads_q[row_ptr] == 0 || int'(arb_copies[out]) == copies_q[row_ptr]))
    else
      $error(
          "pe_buffer references: output %0d reads multicast row %0d for %0d copies after %0d reads",
          out,
          row_ptr,
          arb_copies[out],
          reads_q[row_ptr]
      );

    // The read of the last reference frees the row two cycles after its
    // grant, once slice 0 has compared the count
    a_read_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_grant[out] && (!arb_mcast[out] || last_copy) |-> ##2
        free_valid[grant_ptr_q[1][PTR_WIDTH-1:ROW_WIDTH]] &&
        free_row[grant_ptr_q[1][PTR_WIDTH-1:ROW_WIDTH]] == grant_ptr_q[1][ROW_WIDTH-1:0])
    else $error("pe_buffer ownership: row read by output %0d was not freed", out);
  end

  // Frees and the free count
  for (genvar group = 0; group < CELL_GROUPS; group++) begin : gen_group
    logic [PTR_WIDTH-1:0] free_ptr;
    logic [PTR_WIDTH-1:0] release_ptr;

    assign free_ptr = {GROUP_INDEX_WIDTH'(group), free_row[group]};
    assign release_ptr = {GROUP_INDEX_WIDTH'(group), release_row[group]};

    a_free_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[group] |-> reads_q[free_ptr] != 0 && reads_q[free_ptr] == copies_q[free_ptr] &&
        owner_q[free_ptr] == (free_mcast[group] ? OWNER_SEGMENT : OWNER_QUEUE))
    else
      $error(
          "pe_buffer references: row %0d:%0d freed after %0d of %0d reads",
          group,
          free_row[group],
          reads_q[free_ptr],
          copies_q[free_ptr]
      );

    // A bad cell's row and the rows of a segment that no output takes go
    // back unread
    a_release_unread :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[group] |-> reads_q[release_ptr] == 0 &&
        (owner_q[release_ptr] == OWNER_WRITE || owner_q[release_ptr] == OWNER_SEGMENT))
    else $error("pe_buffer ownership: row %0d:%0d released after a read or while free", group,
                release_row[group]);

    a_free_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(free_valid[group] && release_valid[group] && free_row[group] == release_row[group]))
    else $error("pe_buffer ownership: row %0d:%0d freed and released in one cycle", group,
                free_row[group]);

    a_free_count :
    assert property (@(posedge clk) disable iff (!rst_n) int'(free_count[group]) == free_rows_q[group])
    else
      $error(
          "pe_buffer ownership: group %0d counts %0d free rows, %0d are free",
          group,
          free_count[group],
          free_rows_q[group]
      );
  end

endmodule
