// Prefix adder of the rooms against the plain sum

module ats_formal_sum_tree
  import ats_pkg::*;
  import ats_fi_credit_sched_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic        [NUM_CLASSES-1:0]                 decide_class,
    input logic signed [NUM_CLASSES-1:0][ROOM_WIDTH-1:0] class_room_base,
    input logic        [ ROOM_WIDTH-1:0]                 room_change,
    input logic signed [ ROOM_WIDTH-1:0]                 decided_room,
    input logic signed [ ROOM_WIDTH-1:0]                 pool_room_base,
    input logic signed [ ROOM_WIDTH-1:0]                 total_room_base,
    input logic signed [ ROOM_WIDTH-1:0]                 pool_room,
    input logic signed [ ROOM_WIDTH-1:0]                 total_room
);

  logic [ROOM_WIDTH-1:0] room_base;
  logic [ROOM_WIDTH-1:0] pool_sum_q;
  logic [ROOM_WIDTH-1:0] total_sum_q;
  logic                  sums_valid_q = 1'b0;

  // Select the decided class the way the unit does
  always_comb begin
    room_base = '0;
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++)
    if (decide_class[traffic_class]) room_base = room_base | class_room_base[traffic_class];
  end

  // Hold the plain sums for the registered rooms
  always_ff @(posedge clk) begin
    pool_sum_q   <= pool_room_base + room_change;
    total_sum_q  <= total_room_base + room_change;
    sums_valid_q <= rst_n;
  end

  always_comb begin
    a_decided : assert (decided_room == room_base + room_change);
    if (sums_valid_q && rst_n) begin
      a_pool : assert (pool_room == pool_sum_q);
      a_total : assert (total_room == total_sum_q);
    end
  end

endmodule

bind ats_fi_credit_sched_room ats_formal_sum_tree u_formal_sum_tree (
    .clk(clk),
    .rst_n(rst_n),
    .decide_class(decide_class),
    .class_room_base({
      class_room_base[7],
      class_room_base[6],
      class_room_base[5],
      class_room_base[4],
      class_room_base[3],
      class_room_base[2],
      class_room_base[1],
      class_room_base[0]
    }),
    .room_change(room_change),
    .decided_room(decided_room),
    .pool_room_base(pool_room_base),
    .total_room_base(total_room_base),
    .pool_room(pool_room_q),
    .total_room(total_room_q)
);
