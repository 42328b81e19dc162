// PE output and class statistics events

module ats_pe_class_stat
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int LANES = (NUM_LINKS + 7) / 8,
    parameter int PENDING_WIDTH = 10
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // unicast cells refused at their input's start, per input
    input  logic           [    NUM_LINKS-1:0] input_stat_refused,
    input  pe_cell_desc_t  [    NUM_LINKS-1:0] input_stat_refused_desc,
    // cells that found no row, per write lane
    input  logic           [        LANES-1:0] buffer_stat_full_drop,
    input  pe_cell_desc_t  [        LANES-1:0] buffer_stat_full_desc,
    // multicast copies refused, per output
    input  logic           [    NUM_LINKS-1:0] buffer_stat_refused,
    input  logic           [  CLASS_WIDTH-1:0] buffer_stat_refused_class,
    input  logic           [SEG_LEN_WIDTH-1:0] buffer_stat_refused_cells,
    // one class of each kind per output and cycle, with its cell count
    output pe_class_stat_t [    NUM_LINKS-1:0] class_stat
);

  localparam int PHASES = 8;
  localparam logic [PENDING_WIDTH-1:0] PENDING_MAX = '1;
  localparam logic [PE_STAT_AMOUNT_WIDTH-1:0] DRAIN_MAX = '1;
  localparam int SUM_WIDTH = PENDING_WIDTH + 2;

  logic [LANES-1:0] lane_refused;
  pe_cell_desc_t [LANES-1:0] lane_refused_desc;
  logic [LANES-1:0][NUM_LINKS-1:0] refused_out_q;
  logic [LANES-1:0][NUM_CLASSES-1:0] refused_class_q;
  logic [LANES-1:0][NUM_LINKS-1:0] full_out_q;
  logic [LANES-1:0][NUM_CLASSES-1:0] full_class_q;
  logic [NUM_LINKS-1:0] mcast_refused_q;
  logic [CLASS_WIDTH-1:0] mcast_refused_class_q;
  logic [SEG_LEN_WIDTH-1:0] mcast_refused_cells_q;

  // Refusals of one lane come from one input at a time, because the
  // inputs of a lane start in different phase slots
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_refused[lane] = 1'b0;
      lane_refused_desc[lane] = '0;
      for (int phase = 0; phase < PHASES; phase++) begin
        if (phase + PHASES * lane < NUM_LINKS && input_stat_refused[phase+PHASES*lane]) begin
          lane_refused[lane] = 1'b1;
          lane_refused_desc[lane] = lane_refused_desc[lane] |
              input_stat_refused_desc[phase+PHASES*lane];
        end
      end
    end
  end

  // Register the events, which keeps the lane choice off the count adders.
  // Each unicast event is decoded by output and class ahead of the register,
  // because every output's adders read every lane.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_out_q         <= '0;
      refused_class_q       <= '0;
      full_out_q            <= '0;
      full_class_q          <= '0;
      mcast_refused_q       <= '0;
      mcast_refused_class_q <= '0;
      mcast_refused_cells_q <= '0;
    end else begin
      mcast_refused_q <= buffer_stat_refused;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int out = 0; out < NUM_LINKS; out++) begin
          refused_out_q[lane][out] <= lane_refused[lane] && !lane_refused_desc[lane].mcast &&
              int'(lane_refused_desc[lane].out_link) == out;
          full_out_q[lane][out] <= buffer_stat_full_drop[lane] &&
              !buffer_stat_full_desc[lane].mcast &&
              int'(buffer_stat_full_desc[lane].out_link) == out;
        end
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          refused_class_q[lane][class_index] <=
              int'(lane_refused_desc[lane].traffic_class) == class_index;
          full_class_q[lane][class_index] <=
              int'(buffer_stat_full_desc[lane].traffic_class) == class_index;
        end
      end
      if (buffer_stat_refused != '0) begin
        mcast_refused_class_q <= buffer_stat_refused_class;
        mcast_refused_cells_q <= buffer_stat_refused_cells;
      end
    end
  end

  // Counts wait per output and class, and one class of each kind hands over
  // up to DRAIN_MAX of its count per cycle. Classes holding more than that
  // take turns ahead of the rest, so the drain runs at DRAIN_MAX per cycle
  // whenever a count grows. Arrivals toward one output stay below
  // NUM_LINKS / 8 per cycle because an input delivers one cell in eight
  // cycles, so no count saturates and none is lost.
  //
  // The choice is registered and taken off the count one cycle later, so the
  // arbiter and the adders sit in different cycles. A class chosen in the
  // cycle before still holds that drain in its count, so it may be chosen
  // again only while the count passes twice DRAIN_MAX, and then for a whole
  // DRAIN_MAX.
  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_output
    logic           [         NUM_CLASSES-1:0][       PENDING_WIDTH-1:0] refused_q;
    logic           [         NUM_CLASSES-1:0][       PENDING_WIDTH-1:0] full_q;
    logic           [         NUM_CLASSES-1:0]                           refused_waiting;
    logic           [         NUM_CLASSES-1:0]                           full_waiting;
    logic           [         NUM_CLASSES-1:0]                           refused_large;
    logic           [         NUM_CLASSES-1:0]                           full_large;
    logic           [         NUM_CLASSES-1:0]                           refused_request;
    logic           [         NUM_CLASSES-1:0]                           full_request;
    logic           [         NUM_CLASSES-1:0][PE_STAT_AMOUNT_WIDTH-1:0] refused_drain;
    logic           [         NUM_CLASSES-1:0][PE_STAT_AMOUNT_WIDTH-1:0] full_drain;
    logic           [         NUM_CLASSES-1:0][       PENDING_WIDTH-1:0] refused_next;
    logic           [         NUM_CLASSES-1:0][       PENDING_WIDTH-1:0] full_next;
    logic           [         NUM_CLASSES-1:0]                           refused_grant;
    logic           [         NUM_CLASSES-1:0]                           full_grant;
    logic           [         NUM_CLASSES-1:0]                           refused_grant_q;
    logic           [         NUM_CLASSES-1:0]                           full_grant_q;
    logic           [         CLASS_WIDTH-1:0]                           refused_pick;
    logic           [         CLASS_WIDTH-1:0]                           full_pick;
    logic                                                                refused_any;
    logic                                                                full_any;
    logic           [PE_STAT_AMOUNT_WIDTH-1:0]                           refused_amount;
    logic           [PE_STAT_AMOUNT_WIDTH-1:0]                           full_amount;
    pe_class_stat_t                                                      stat_q;

    // Find the amount each class could hand over
    always_comb begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        logic refused_double;
        logic full_double;
        refused_double = (refused_q[class_index] > PENDING_WIDTH'(2 * DRAIN_MAX));
        full_double = (full_q[class_index] > PENDING_WIDTH'(2 * DRAIN_MAX));
        if (refused_grant_q[class_index]) begin
          refused_large[class_index] = refused_double;
          refused_waiting[class_index] = refused_double;
          refused_drain[class_index] = DRAIN_MAX;
        end else begin
          refused_large[class_index] = (refused_q[class_index] > PENDING_WIDTH'(DRAIN_MAX));
          refused_waiting[class_index] = (refused_q[class_index] != '0);
          refused_drain[class_index] = refused_large[class_index] ?
              DRAIN_MAX : refused_q[class_index][PE_STAT_AMOUNT_WIDTH-1:0];
        end
        if (full_grant_q[class_index]) begin
          full_large[class_index] = full_double;
          full_waiting[class_index] = full_double;
          full_drain[class_index] = DRAIN_MAX;
        end else begin
          full_large[class_index] = (full_q[class_index] > PENDING_WIDTH'(DRAIN_MAX));
          full_waiting[class_index] = (full_q[class_index] != '0);
          full_drain[class_index] = full_large[class_index] ?
              DRAIN_MAX : full_q[class_index][PE_STAT_AMOUNT_WIDTH-1:0];
        end
      end
      refused_request = (refused_large != '0) ? refused_large : refused_waiting;
      full_request = (full_large != '0) ? full_large : full_waiting;
    end

    // Take turns, large counts first
    ats_arb_rr #(
        .N(NUM_CLASSES)
    ) u_refused_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (refused_request),
        .advance  (refused_any),
        .gnt      (refused_grant),
        .gnt_index(refused_pick),
        .gnt_valid(refused_any)
    );

    ats_arb_rr #(
        .N(NUM_CLASSES)
    ) u_full_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (full_request),
        .advance  (full_any),
        .gnt      (full_grant),
        .gnt_index(full_pick),
        .gnt_valid(full_any)
    );

    // Select the granted amounts
    always_comb begin
      refused_amount = '0;
      full_amount = '0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (refused_grant[class_index])
          refused_amount = refused_amount | refused_drain[class_index];
        if (full_grant[class_index]) full_amount = full_amount | full_drain[class_index];
      end
    end

    // Add this cycle's events and take off the drain chosen a cycle before
    always_comb begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        logic [SUM_WIDTH-1:0] refused_add;
        logic [SUM_WIDTH-1:0] full_add;
        logic [SUM_WIDTH-1:0] refused_take;
        logic [SUM_WIDTH-1:0] full_take;
        logic [SUM_WIDTH-1:0] refused_sum;
        logic [SUM_WIDTH-1:0] full_sum;
        refused_add = '0;
        full_add = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (refused_out_q[lane][out] && refused_class_q[lane][class_index]) begin
            refused_add = refused_add + 1'b1;
          end
          if (full_out_q[lane][out] && full_class_q[lane][class_index]) begin
            full_add = full_add + 1'b1;
          end
        end
        if (mcast_refused_q[out] && int'(mcast_refused_class_q) == class_index) begin
          refused_add = refused_add + SUM_WIDTH'(mcast_refused_cells_q);
        end
        refused_take = refused_grant_q[class_index] ? SUM_WIDTH'(stat_q.refused_cells) : '0;
        full_take = full_grant_q[class_index] ? SUM_WIDTH'(stat_q.full_drop_cells) : '0;
        refused_sum = SUM_WIDTH'(refused_q[class_index]) + refused_add - refused_take;
        full_sum = SUM_WIDTH'(full_q[class_index]) + full_add - full_take;
        refused_next[class_index] = (refused_sum > SUM_WIDTH'(PENDING_MAX)) ?
            PENDING_MAX : refused_sum[PENDING_WIDTH-1:0];
        full_next[class_index] = (full_sum > SUM_WIDTH'(PENDING_MAX)) ?
            PENDING_MAX : full_sum[PENDING_WIDTH-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        refused_q       <= '0;
        full_q          <= '0;
        refused_grant_q <= '0;
        full_grant_q    <= '0;
        stat_q          <= '0;
      end else begin
        refused_q       <= refused_next;
        full_q          <= full_next;
        refused_grant_q <= refused_any ? refused_grant : '0;
        full_grant_q    <= full_any ? full_grant : '0;
        stat_q <= '{
            sent_valid: 1'b0,
            sent_class: '0,
            refused_valid: refused_any,
            refused_class: refused_pick,
            refused_cells: refused_amount,
            full_drop_valid: full_any,
            full_drop_class: full_pick,
            full_drop_cells: full_amount
        };
      end
    end

    assign class_stat[out] = stat_q;
  end

endmodule
