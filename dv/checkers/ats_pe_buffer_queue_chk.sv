// PE buffer unicast queue scoreboard

module ats_pe_buffer_queue_chk
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int CELL_GROUPS = 4,
    parameter int LANES = 1,
    parameter int ROW_WIDTH = 6,
    parameter int GROUP_INDEX_WIDTH = 2,
    parameter int PTR_WIDTH = GROUP_INDEX_WIDTH + ROW_WIDTH,
    parameter int COUNT_WIDTH = 9,
    parameter int QUEUES_PER_OUTPUT = 16,
    parameter int QUEUE_INDEX_WIDTH = 4
) (
    input logic                                                                    clk,
    input logic                                                                    rst_n,
    input logic          [      LANES-1:0]                                         commit_link,
    input pe_cell_desc_t [      LANES-1:0]                                         commit_desc,
    input logic          [      LANES-1:0][        PTR_WIDTH-1:0]                  commit_ptr,
    input logic          [      LANES-1:0]                                         lane_read_valid,
    input logic          [      LANES-1:0][GROUP_INDEX_WIDTH-1:0]                  lane_read_group,
    input logic          [CELL_GROUPS-1:0][        ROW_WIDTH-1:0]                  read_row,
    input logic          [  NUM_LINKS-1:0]                                         grant,
    input logic          [  NUM_LINKS-1:0]                                         deq_valid,
    input logic          [  NUM_LINKS-1:0][QUEUE_INDEX_WIDTH-1:0]                  deq_index,
    input logic          [  NUM_LINKS-1:0][QUEUES_PER_OUTPUT-1:0][        PTR_WIDTH-1:0] queue_head,
    input logic          [  NUM_LINKS-1:0][QUEUES_PER_OUTPUT-1:0][      COUNT_WIDTH-1:0] queue_count,
    input logic          [  NUM_LINKS-1:0]                                         pick_valid,
    input pe_pick_t      [  NUM_LINKS-1:0]                                         pick,
    input logic          [  NUM_LINKS-1:0]                                         pick_ready
);

  localparam int PER_LANE = NUM_LINKS / LANES;
  localparam int CELLS = CELL_GROUPS << ROW_WIDTH;
  localparam int UC_QUEUES = NUM_LINKS * NUM_CLASSES;

  // Model of every unicast queue: its cells in the order they were linked,
  // the picks taken of it and not yet dequeued, and the rows on some queue
  int unsigned cells_q[UC_QUEUES][$];
  int picks_q[UC_QUEUES];
  logic [CELLS-1:0] queued_q;

  // Cell each output read in the cycle before, which its dequeue names
  logic [NUM_LINKS-1:0] read_seen_q;
  logic [NUM_LINKS-1:0][PTR_WIDTH-1:0] read_cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < UC_QUEUES; queue++) begin
        cells_q[queue].delete();
        picks_q[queue] <= 0;
      end
      queued_q <= '0;
      read_seen_q <= '0;
      read_cell_q <= '0;
    end else begin
      // Compare the counts that the scheduler sees
      for (int out = 0; out < NUM_LINKS; out++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          int queue;
          queue = out * NUM_CLASSES + class_index;
          assert (int'(queue_count[out][class_index]) == cells_q[queue].size())
          else
            $error("pe_buffer_queue: output %0d class %0d counts %0d cells, model %0d", out,
                   class_index, queue_count[out][class_index], cells_q[queue].size());
        end
      end

      // Check each unicast pick against the cells that no pick holds
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (pick_valid[out] && pick_ready[out] && !pick[out].mcast) begin
          int queue;
          queue = out * NUM_CLASSES + int'(pick[out].traffic_class);
          assert (cells_q[queue].size() > picks_q[queue])
          else
            $error("pe_buffer_queue: output %0d picked class %0d with %0d cells and %0d picks held",
                   out, pick[out].traffic_class, cells_q[queue].size(), picks_q[queue]);
        end
      end

      // Check each dequeue against the read before it and the model's head
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (deq_valid[out]) begin
          assert (read_seen_q[out])
          else $error("pe_buffer_queue: output %0d dequeued without a read", out);
        end
        if (deq_valid[out] && !deq_index[out][QUEUE_INDEX_WIDTH-1]) begin
          int queue;
          int class_index;
          class_index = int'(deq_index[out][CLASS_WIDTH-1:0]);
          queue = out * NUM_CLASSES + class_index;
          if (cells_q[queue].size() == 0) begin
            $error("pe_buffer_queue: output %0d dequeued class %0d, which the model holds empty",
                   out, class_index);
          end else begin
            int unsigned head;
            head = cells_q[queue].pop_front();
            assert (int'(read_cell_q[out]) == head)
            else
              $error("pe_buffer_queue: output %0d read cell %0d of class %0d, the model's head is %0d",
                     out, read_cell_q[out], class_index, head);
            assert (int'(queue_head[out][class_index]) == head)
            else
              $error("pe_buffer_queue: output %0d class %0d has head %0d, the model's head is %0d",
                     out, class_index, queue_head[out][class_index], head);
            assert (queued_q[head])
            else $error("pe_buffer_queue: output %0d dequeued cell %0d twice", out, head);
            queued_q[head] <= 1'b0;
          end
          assert (picks_q[queue] > 0)
          else $error("pe_buffer_queue: output %0d dequeued class %0d with no pick", out, class_index);
        end
      end

      // Record the picks and the reads of this cycle
      for (int out = 0; out < NUM_LINKS; out++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          logic add;
          logic sub;
          add = pick_valid[out] && pick_ready[out] && !pick[out].mcast &&
              int'(pick[out].traffic_class) == class_index;
          sub = deq_valid[out] && deq_index[out] == QUEUE_INDEX_WIDTH'(class_index) &&
              picks_q[out*NUM_CLASSES+class_index] > 0;
          picks_q[out*NUM_CLASSES+class_index] <= picks_q[out*NUM_CLASSES+class_index] + int'(add) -
              int'(sub);
        end
        read_seen_q[out] <= grant[out];
        if (grant[out]) begin
          logic [GROUP_INDEX_WIDTH-1:0] group;
          group = lane_read_group[out/PER_LANE];
          assert (lane_read_valid[out/PER_LANE])
          else $error("pe_buffer_queue: output %0d granted with no read in its lane", out);
          read_cell_q[out] <= {group, read_row[group]};
        end
      end

      // Link the cells written this cycle, in lane order
      for (int lane = 0; lane < LANES; lane++) begin
        if (commit_link[lane]) begin
          int queue;
          queue = int'(commit_desc[lane].out_link) * NUM_CLASSES +
              int'(commit_desc[lane].traffic_class);
          assert (!queued_q[commit_ptr[lane]])
          else $error("pe_buffer_queue: cell %0d linked while still queued", commit_ptr[lane]);
          queued_q[commit_ptr[lane]] <= 1'b1;
          cells_q[queue].push_back(int'(commit_ptr[lane]));
        end
      end
    end
  end

endmodule
