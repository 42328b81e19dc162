// Credit scheduler holds on shared room

module ats_fi_credit_sched_hold
  import ats_pkg::*;
  import ats_fi_credit_sched_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_FLOWS = NUM_FI * NUM_CLASSES,
    parameter int FLOW_WIDTH = $clog2(NUM_FLOWS)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // decision of the check stage, with its class one-hot
    input  logic                                   decide_set_dest,
    input  logic                                   decide_set_class,
    input  logic                                   decide_drop,
    input  logic                                   decide_grant,
    input  logic [ FLOW_WIDTH-1:0]                 decide_flow,
    input  logic [NUM_CLASSES-1:0]                 decide_class,
    input  logic [        CNT-1:0]                 decide_amount,
    input  logic [NUM_CLASSES-1:0][ROOM_WIDTH-1:0] class_room,
    // holds, and the holder that was granted last
    output logic                                   dest_hold_valid,
    output logic [ FLOW_WIDTH-1:0]                 dest_hold_flow,
    output logic [NUM_CLASSES-1:0]                 class_hold_valid,
    output logic [NUM_CLASSES-1:0][FLOW_WIDTH-1:0] class_hold_flow,
    output logic [NUM_CLASSES-1:0]                 class_wake,
    output logic                                   recent_holder_valid,
    output logic [ FLOW_WIDTH-1:0]                 recent_holder_flow
);

  logic dest_hold_valid_q;
  logic [FLOW_WIDTH-1:0] dest_hold_flow_q;
  logic [NUM_CLASSES-1:0] class_hold_valid_q;
  logic [NUM_CLASSES-1:0][FLOW_WIDTH-1:0] class_hold_flow_q;
  logic [NUM_CLASSES-1:0][CNT-1:0] class_hold_amount_q;
  logic [NUM_CLASSES-1:0] class_wake_q;
  logic [FLOW_WIDTH-1:0] recent_holder_flow_q;
  logic [3:0] recent_holder_count_q;

  // Select the hold of the decided class
  logic class_hold_valid_now;
  logic [FLOW_WIDTH-1:0] class_hold_flow_now;

  always_comb begin
    class_hold_valid_now = 1'b0;
    class_hold_flow_now  = '0;
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      if (decide_class[traffic_class]) begin
        class_hold_valid_now = class_hold_valid_now | class_hold_valid_q[traffic_class];
        class_hold_flow_now  = class_hold_flow_now | class_hold_flow_q[traffic_class];
      end
    end
  end

  // Holders, for the release of their holds
  logic dest_holder;
  logic class_holder;

  assign dest_holder  = dest_hold_valid_q && dest_hold_flow_q == decide_flow;
  assign class_holder = class_hold_valid_now && class_hold_flow_now == decide_flow;

  // Hold the shared room for a flow that waits on it. A flow short of the
  // pool or the total limit holds the destination, one short of its class
  // room holds its class. The amount it waits for wakes it once it fits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dest_hold_valid_q   <= 1'b0;
      dest_hold_flow_q    <= '0;
      class_hold_valid_q  <= '0;
      class_hold_flow_q   <= '0;
      class_hold_amount_q <= '0;
    end else begin
      if (decide_set_dest) begin
        dest_hold_valid_q <= 1'b1;
        dest_hold_flow_q  <= decide_flow;
      end else if (dest_holder && decide_drop) begin
        dest_hold_valid_q <= 1'b0;
      end
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        if (decide_class[traffic_class]) begin
          if (decide_set_class) begin
            class_hold_valid_q[traffic_class]  <= 1'b1;
            class_hold_flow_q[traffic_class]   <= decide_flow;
            class_hold_amount_q[traffic_class] <= decide_amount;
          end else if (class_holder && decide_drop) begin
            class_hold_valid_q[traffic_class] <= 1'b0;
          end
        end
      end
    end
  end

  // Keep a holder that has just been granted from taking a hold again for a
  // few cycles. Its own checks picked before the grant reach the decision
  // ahead of the other flows, which the holds kept out of the pick, and
  // would otherwise take every hold in turn.
  localparam int RECENT_HOLDER_CYCLES = 8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_holder_flow_q  <= '0;
      recent_holder_count_q <= '0;
    end else begin
      if (decide_grant && (dest_holder || class_holder)) begin
        recent_holder_flow_q  <= decide_flow;
        recent_holder_count_q <= 4'(RECENT_HOLDER_CYCLES);
      end else if (recent_holder_count_q != '0) begin
        recent_holder_count_q <= recent_holder_count_q - 1'b1;
      end
    end
  end

  // Wake the holder of a class once its amount fits the class room
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_wake_q <= '0;
    end else begin
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        class_wake_q[traffic_class] <= class_hold_valid_q[traffic_class] &&
            fits_room(class_hold_amount_q[traffic_class], class_room[traffic_class]);
      end
    end
  end

  assign dest_hold_valid = dest_hold_valid_q;
  assign dest_hold_flow = dest_hold_flow_q;
  assign class_hold_valid = class_hold_valid_q;
  assign class_hold_flow = class_hold_flow_q;
  assign class_wake = class_wake_q;
  assign recent_holder_valid = recent_holder_count_q != '0;
  assign recent_holder_flow = recent_holder_flow_q;

endmodule
