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
    // one event of each kind per output and cycle
    output pe_class_stat_t [    NUM_LINKS-1:0] class_stat
);

  localparam int PHASES = 8;
  localparam logic [PENDING_WIDTH-1:0] PENDING_MAX = '1;

  logic [LANES-1:0] lane_refused;
  pe_cell_desc_t [LANES-1:0] lane_refused_desc;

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

  // Counts waiting per output and class, drained one per kind and cycle.
  // They saturate, so a count is lost only while refusals toward one output
  // run above one per cycle for hundreds of cycles.
  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_output
    logic [PENDING_WIDTH-1:0] refused_q[NUM_CLASSES];
    logic [PENDING_WIDTH-1:0] full_q[NUM_CLASSES];
    logic [NUM_CLASSES-1:0] refused_waiting;
    logic [NUM_CLASSES-1:0] full_waiting;
    logic [CLASS_WIDTH-1:0] refused_pick;
    logic [CLASS_WIDTH-1:0] full_pick;
    pe_class_stat_t stat_q;

    always_comb begin
      refused_pick = '0;
      full_pick = '0;
      for (int class_index = NUM_CLASSES - 1; class_index >= 0; class_index--) begin
        refused_waiting[class_index] = (refused_q[class_index] != '0);
        full_waiting[class_index] = (full_q[class_index] != '0);
        if (refused_waiting[class_index]) refused_pick = CLASS_WIDTH'(class_index);
        if (full_waiting[class_index]) full_pick = CLASS_WIDTH'(class_index);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          refused_q[class_index] <= '0;
          full_q[class_index] <= '0;
        end
        stat_q <= '0;
      end else begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          logic [PENDING_WIDTH+1:0] refused_sum;
          logic [PENDING_WIDTH+1:0] full_sum;
          refused_sum = (PENDING_WIDTH + 2)'(refused_q[class_index]);
          full_sum = (PENDING_WIDTH + 2)'(full_q[class_index]);
          for (int lane = 0; lane < LANES; lane++) begin
            if (lane_refused[lane] && !lane_refused_desc[lane].mcast &&
                int'(lane_refused_desc[lane].out_link) == out &&
                int'(lane_refused_desc[lane].traffic_class) == class_index) begin
              refused_sum = refused_sum + 1'b1;
            end
            if (buffer_stat_full_drop[lane] && !buffer_stat_full_desc[lane].mcast &&
                int'(buffer_stat_full_desc[lane].out_link) == out &&
                int'(buffer_stat_full_desc[lane].traffic_class) == class_index) begin
              full_sum = full_sum + 1'b1;
            end
          end
          if (buffer_stat_refused[out] && int'(buffer_stat_refused_class) == class_index) begin
            refused_sum = refused_sum + (PENDING_WIDTH + 2)'(buffer_stat_refused_cells);
          end
          if (refused_waiting[class_index] && refused_pick == CLASS_WIDTH'(class_index)) begin
            refused_sum = refused_sum - 1'b1;
          end
          if (full_waiting[class_index] && full_pick == CLASS_WIDTH'(class_index)) begin
            full_sum = full_sum - 1'b1;
          end
          refused_q[class_index] <= (refused_sum > (PENDING_WIDTH + 2)'(PENDING_MAX)) ?
              PENDING_MAX : refused_sum[PENDING_WIDTH-1:0];
          full_q[class_index] <= (full_sum > (PENDING_WIDTH + 2)'(PENDING_MAX)) ?
              PENDING_MAX : full_sum[PENDING_WIDTH-1:0];
        end
        stat_q <= '{
            sent_valid: 1'b0,
            sent_class: '0,
            refused_valid: (refused_waiting != '0),
            refused_class: refused_pick,
            full_drop_valid: (full_waiting != '0),
            full_drop_class: full_pick
        };
      end
    end

    assign class_stat[out] = stat_q;
  end

endmodule
