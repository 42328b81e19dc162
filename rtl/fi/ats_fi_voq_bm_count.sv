// VOQ occupancy and host stop

module ats_fi_voq_bm_count #(
    parameter int NUM_QUEUES  = 520,
    parameter int QUEUE_WIDTH = $clog2(NUM_QUEUES)
) (
    input logic clk,
    input logic rst_n,
    input ats_pkg::packer_bm_count_t [ats_pkg::NUM_HOST_PORTS-1:0] count_event,
    input logic [NUM_QUEUES-1:0] deq_hit,
    input logic deq_valid,
    input logic [ats_pkg::CLASS_WIDTH-1:0] deq_class,
    input logic [ats_pkg::CELL_COUNT_WIDTH-1:0] queue_limit,
    input logic [ats_pkg::NUM_CLASSES-1:0][ats_pkg::CELL_COUNT_WIDTH-1:0] class_limit,
    input logic [ats_pkg::CELL_COUNT_WIDTH-1:0] stop_margin,
    input logic [ats_pkg::CELL_COUNT_WIDTH-1:0] stop_hysteresis,
    output logic [NUM_QUEUES-1:0] queue_over,
    output logic [NUM_QUEUES-1:0] host_stop,
    output logic [ats_pkg::NUM_CLASSES-1:0] class_over,
    output logic [ats_pkg::NUM_CLASSES-1:0][ats_pkg::CELL_COUNT_WIDTH-1:0] class_count,
    input logic [QUEUE_WIDTH-1:0] stat_queue_index,
    output logic [ats_pkg::CELL_COUNT_WIDTH-1:0] stat_queue_count
);

  import ats_pkg::*;

  localparam int LANES = NUM_HOST_PORTS;
  localparam int QUEUE_SLOTS = 1 << QUEUE_WIDTH;

  // Occupancy counts every cell taken for a queue, open and pending cells
  // included, and sets the limits and the stop. Every event is decoded a
  // cycle early and each queue adds its own change, so no count passes a
  // 520-way multiplexer. A dequeue comes decoded already.
  logic [LANES-1:0][NUM_QUEUES-1:0] take_hit_q;
  logic [LANES-1:0][NUM_QUEUES-1:0] release_hit_q;
  logic [CELL_COUNT_WIDTH-1:0] occupancy_q[NUM_QUEUES];
  packer_bm_count_t [LANES-1:0] count_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_event_q <= '0;
    end else begin
      count_event_q <= count_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_hit_q    <= '0;
      release_hit_q <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        for (int port = 0; port < LANES; port++) begin
          take_hit_q[port][queue] <= count_event[port].take_valid &&
              count_event[port].take_queue == FI_QUEUE_WIDTH'(queue);
          release_hit_q[port][queue] <= count_event[port].release_valid &&
              count_event[port].release_queue == FI_QUEUE_WIDTH'(queue);
        end
      end
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : gen_count
    logic [2:0] taken;
    logic [2:0] given_back;

    always_comb begin
      taken = '0;
      given_back = 3'(deq_hit[queue]);
      for (int port = 0; port < LANES; port++) begin
        taken = taken + 3'(take_hit_q[port][queue]);
        given_back = given_back + 3'(release_hit_q[port][queue]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occupancy_q[queue] <= '0;
        queue_over[queue]  <= 1'b0;
      end else begin
        if (taken != given_back) begin
          occupancy_q[queue] <= occupancy_q[queue] + CELL_COUNT_WIDTH'(taken) -
              CELL_COUNT_WIDTH'(given_back);
        end
        queue_over[queue] <= (occupancy_q[queue] >= queue_limit);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stop the hosts short of the limits
  // ---------------------------------------------------------------------------
  // A level is the limit less the margin, and a stop is lowered below the
  // level less the hysteresis. Both levels hold at zero, and the lower one is
  // taken from the registered upper one to keep one subtraction per cycle.
  function automatic logic [CELL_COUNT_WIDTH-1:0] level_below(logic [CELL_COUNT_WIDTH-1:0] limit,
                                                              logic [CELL_COUNT_WIDTH-1:0] amount);
    return (limit > amount) ? limit - amount : '0;
  endfunction

  logic [CELL_COUNT_WIDTH-1:0] queue_raise_q;
  logic [CELL_COUNT_WIDTH-1:0] queue_lower_q;
  logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] class_raise_q;
  logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] class_lower_q;
  logic [NUM_QUEUES-1:0] queue_stop_q;
  logic [NUM_CLASSES-1:0] class_stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_raise_q <= '1;
      queue_lower_q <= '1;
      class_raise_q <= '1;
      class_lower_q <= '1;
    end else begin
      queue_raise_q <= level_below(queue_limit, stop_margin);
      queue_lower_q <= level_below(queue_raise_q, stop_hysteresis);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_raise_q[c] <= level_below(class_limit[c], stop_margin);
        class_lower_q[c] <= level_below(class_raise_q[c], stop_hysteresis);
      end
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : gen_stop
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_stop_q[queue] <= 1'b0;
      end else if (occupancy_q[queue] >= queue_raise_q) begin
        queue_stop_q[queue] <= 1'b1;
      end else if (occupancy_q[queue] < queue_lower_q) begin
        queue_stop_q[queue] <= 1'b0;
      end
    end

    assign host_stop[queue] = queue_stop_q[queue] || class_stop_q[queue%NUM_CLASSES];
  end

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : gen_class_stop
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_stop_q[class_index] <= 1'b0;
      end else if (class_count[class_index] >= class_raise_q[class_index]) begin
        class_stop_q[class_index] <= 1'b1;
      end else if (class_count[class_index] < class_lower_q[class_index]) begin
        class_stop_q[class_index] <= 1'b0;
      end
    end
  end

  // Count classes the same way
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : gen_class
    logic [2:0] taken;
    logic [2:0] given_back;

    always_comb begin
      taken = '0;
      given_back = 3'(deq_valid && deq_class == CLASS_WIDTH'(class_index));
      for (int port = 0; port < LANES; port++) begin
        taken = taken + 3'(count_event_q[port].take_valid &&
            count_event_q[port].take_queue[CLASS_WIDTH-1:0] == CLASS_WIDTH'(class_index));
        given_back = given_back + 3'(count_event_q[port].release_valid &&
            count_event_q[port].release_queue[CLASS_WIDTH-1:0] == CLASS_WIDTH'(class_index));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_count[class_index] <= '0;
        class_over[class_index]  <= 1'b0;
      end else begin
        class_count[class_index] <= class_count[class_index] + CELL_COUNT_WIDTH'(taken) -
            CELL_COUNT_WIDTH'(given_back);
        class_over[class_index] <= (class_count[class_index] >= class_limit[class_index]);
      end
    end
  end

  // Read one count for statistics
  logic [QUEUE_SLOTS-1:0][CELL_COUNT_WIDTH-1:0] count_slots;
  logic [CELL_COUNT_WIDTH-1:0] stat_count;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) count_slots[queue] = occupancy_q[queue];
    for (int queue = NUM_QUEUES; queue < QUEUE_SLOTS; queue++) count_slots[queue] = '0;
  end

  assign stat_count = count_slots[stat_queue_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_queue_count <= '0;
    end else begin
      stat_queue_count <= stat_count;
    end
  end

endmodule
