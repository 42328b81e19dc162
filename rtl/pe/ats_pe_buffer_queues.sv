// PE buffer output queues

module ats_pe_buffer_queues
  import ats_pkg::*;
#(
    parameter int NUM_OUTPUTS = 4,
    parameter int LANES = 1,
    parameter int PTR_WIDTH = 8,
    parameter int COUNT_WIDTH = PTR_WIDTH + 1,
    parameter int QUEUES_PER_OUTPUT = 2 * NUM_CLASSES,
    parameter int QUEUE_INDEX_WIDTH = $clog2(QUEUES_PER_OUTPUT)
) (
    input logic clk,
    input logic rst_n,
    // cells written this cycle, per lane
    input logic [LANES-1:0] lane_queue_valid,
    input pe_cell_desc_t [LANES-1:0] lane_queue_desc,
    input logic [LANES-1:0][PTR_WIDTH-1:0] lane_queue_ptr,
    // head cells leaving, per output, with the next pointer read this cycle
    input logic [NUM_OUTPUTS-1:0] output_queue_deq_valid,
    input logic [NUM_OUTPUTS-1:0][QUEUE_INDEX_WIDTH-1:0] output_queue_deq_index,
    input logic [NUM_OUTPUTS-1:0][PTR_WIDTH-1:0] group_queue_deq_next,
    // next pointer writes
    output logic [LANES-1:0] queue_link_valid,
    output logic [LANES-1:0][PTR_WIDTH-1:0] queue_link_ptr,
    output logic [LANES-1:0][PTR_WIDTH-1:0] queue_link_next,
    // queue state per output (index: multicast flag, then class)
    output logic [NUM_OUTPUTS-1:0][QUEUES_PER_OUTPUT-1:0] queue_nonempty,
    // unicast queues that had a cell linked in the cycle before
    output logic [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0] queue_uc_linked,
    output logic [NUM_OUTPUTS-1:0][QUEUES_PER_OUTPUT-1:0][PTR_WIDTH-1:0] queue_head,
    output logic [NUM_OUTPUTS-1:0][QUEUES_PER_OUTPUT-1:0][COUNT_WIDTH-1:0] queue_count
);

  localparam int NUM_QUEUES = NUM_OUTPUTS * QUEUES_PER_OUTPUT;
  localparam int OUTPUT_INDEX_WIDTH = (NUM_OUTPUTS > 1) ? $clog2(NUM_OUTPUTS) : 1;
  localparam int QUEUE_ID_WIDTH = $clog2(NUM_QUEUES);
  localparam int ENQ_WIDTH = $clog2(LANES + 1);
  localparam int DELTA_WIDTH = ENQ_WIDTH + 1;

  if ((1 << QUEUE_ID_WIDTH) != NUM_QUEUES || (1 << QUEUE_INDEX_WIDTH) != QUEUES_PER_OUTPUT)
  begin : gen_size_check
    $error("ats_pe_buffer_queues: the queue count must be a power of two");
  end

  logic [PTR_WIDTH-1:0] head_q[NUM_QUEUES];
  logic [PTR_WIDTH-1:0] tail_q[NUM_QUEUES];
  // A count is held as the count of the cycle before and the change made
  // in that cycle, so that the lanes reach a small sum only and the long
  // carry runs between registers
  logic [COUNT_WIDTH-1:0] base_q[NUM_QUEUES];
  logic [DELTA_WIDTH-1:0] delta_q[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] queue_empty;

  logic [QUEUE_ID_WIDTH-1:0] lane_queue[LANES];
  logic [LANES-1:0] lane_first;
  logic [PTR_WIDTH-1:0] lane_pred[LANES];

  // Queue of each lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_queue[lane] = {
        lane_queue_desc[lane].out_link[OUTPUT_INDEX_WIDTH-1:0],
        lane_queue_desc[lane].mcast,
        lane_queue_desc[lane].traffic_class
      };
    end
  end

  // Chain lanes that share a queue in lane order; the first one follows the tail
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_first[lane] = 1'b1;
      lane_pred[lane]  = tail_q[lane_queue[lane]];
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (lane_queue_valid[earlier] && lane_queue[earlier] == lane_queue[lane]) begin
          lane_first[lane] = 1'b0;
          lane_pred[lane]  = lane_queue_ptr[earlier];
        end
      end
      queue_link_valid[lane] = lane_queue_valid[lane] &&
          (!lane_first[lane] || !queue_empty[lane_queue[lane]]);
      queue_link_ptr[lane] = lane_pred[lane];
      queue_link_next[lane] = lane_queue_ptr[lane];
    end
  end

  // Queue updates
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : gen_queue
    localparam int OUT = queue / QUEUES_PER_OUTPUT;
    localparam int INDEX = queue % QUEUES_PER_OUTPUT;

    logic deq;
    logic enq;
    logic [ENQ_WIDTH-1:0] enq_count;
    logic [PTR_WIDTH-1:0] enq_first;
    logic [PTR_WIDTH-1:0] enq_last;
    logic [COUNT_WIDTH-1:0] count;
    logic single;
    logic drained;

    assign deq = output_queue_deq_valid[OUT] && int'(output_queue_deq_index[OUT]) == INDEX;

    // The flag of any cell linked is an OR beside the count, so the head and
    // tail never wait for the sum
    always_comb begin
      enq = 1'b0;
      enq_count = '0;
      enq_first = '0;
      enq_last = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_queue_valid[lane] && int'(lane_queue[lane]) == queue) begin
          enq_count = enq_count + 1'b1;
          if (!enq) enq_first = lane_queue_ptr[lane];
          enq_last = lane_queue_ptr[lane];
          enq = 1'b1;
        end
      end
    end

    // Count now, and whether it is zero or one, told from the small change
    // without the sum
    assign count = base_q[queue] +
        {{(COUNT_WIDTH - DELTA_WIDTH){delta_q[queue][DELTA_WIDTH-1]}}, delta_q[queue]};
    assign queue_empty[queue] =
        (base_q[queue] == '0 && delta_q[queue] == '0) ||
        (base_q[queue] == COUNT_WIDTH'(1) && delta_q[queue] == '1);
    assign single =
        (base_q[queue] == '0 && delta_q[queue] == DELTA_WIDTH'(1)) ||
        (base_q[queue] == COUNT_WIDTH'(1) && delta_q[queue] == '0) ||
        (base_q[queue] == COUNT_WIDTH'(2) && delta_q[queue] == '1);
    assign drained = deq ? single : queue_empty[queue];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[queue]  <= '0;
        tail_q[queue]  <= '0;
        base_q[queue]  <= '0;
        delta_q[queue] <= '0;
      end else begin
        if (delta_q[queue] != '0) base_q[queue] <= count;
        if (deq || enq || delta_q[queue] != '0) begin
          delta_q[queue] <= DELTA_WIDTH'(enq_count) - DELTA_WIDTH'(deq);
        end
        if (enq) tail_q[queue] <= enq_last;
        if (drained && enq) begin
          head_q[queue] <= enq_first;
        end else if (deq) begin
          head_q[queue] <= group_queue_deq_next[OUT];
        end
      end
    end

    assign queue_nonempty[OUT][INDEX] = !queue_empty[queue];

    // Register the link of a unicast cell in a flop of its own, so that the
    // output's ready flag puts no load on the head and tail enables
    if (INDEX < NUM_CLASSES) begin : gen_linked
      logic linked_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) linked_q <= 1'b0;
        else linked_q <= enq;
      end

      assign queue_uc_linked[OUT][INDEX] = linked_q;
    end
    assign queue_head[OUT][INDEX] = head_q[queue];
    assign queue_count[OUT][INDEX] = count;
  end

endmodule
