// Shared free cell pool

module ats_fi_voq_bm_pool #(
    parameter int VOQ_CELLS   = 1024,
    parameter int PTR_WIDTH   = $clog2(VOQ_CELLS),
    parameter int COUNT_WIDTH = $clog2(VOQ_CELLS / ats_pkg::NUM_HOST_PORTS + 1)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                free_valid,
    input  logic [              PTR_WIDTH-1:0]                  free_cell,
    input  logic [ats_pkg::NUM_HOST_PORTS-1:0]                  pop,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0]                  cell_valid,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0][  PTR_WIDTH-1:0] cell_ptr,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0][COUNT_WIDTH-1:0] count,
    output logic                                                init_done
);

  import ats_pkg::*;

  localparam int LANES = NUM_HOST_PORTS;
  localparam int LANE_BITS = $clog2(LANES);
  localparam int LANE_CELLS = VOQ_CELLS / LANES;
  localparam int INDEX_WIDTH = PTR_WIDTH - LANE_BITS;
  localparam logic [INDEX_WIDTH-1:0] LAST_INDEX = INDEX_WIDTH'(LANE_CELLS - 1);
  // A large lane is split into banks of 1,024 cells, eight macros each, whose
  // address registers are their own, because one pointer across all of a
  // lane's macros missed the clock on fan-out alone
  localparam int BANK_CELLS = 1024;
  localparam int LANE_BANKS = (LANE_CELLS > BANK_CELLS) ? LANE_CELLS / BANK_CELLS : 1;

  // Build every lane from its own cells in order
  logic sweep_active_q;
  logic [INDEX_WIDTH-1:0] sweep_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q  <= sweep_index_q + 1'b1;
      sweep_active_q <= (sweep_index_q != LAST_INDEX);
    end
  end

  assign init_done = !sweep_active_q;

  // Rotate the lanes over the ports every cycle. Each port meets every lane
  // once in four cycles, so any port can take any free cell, and no lane is
  // popped twice in a cycle.
  logic [LANE_BITS-1:0] turn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else begin
      turn_q <= turn_q + 1'b1;
    end
  end

  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0][INDEX_WIDTH-1:0] lane_index;
  logic [LANES-1:0] lane_pop;

  always_comb begin
    for (int port = 0; port < LANES; port++) begin
      logic [LANE_BITS-1:0] lane;
      lane = LANE_BITS'(port) + turn_q;
      cell_valid[port] = lane_valid[lane];
      cell_ptr[port] = {lane_index[lane], lane};
    end
  end

  always_comb begin
    lane_pop = '0;
    for (int port = 0; port < LANES; port++) begin
      if (pop[port]) lane_pop[LANE_BITS'(port)+turn_q] = 1'b1;
    end
  end

  // Keep one FIFO per lane, a freed cell going back to the lane of its number
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_pool
    logic push;
    logic [INDEX_WIDTH-1:0] push_index;
    // A lane holds at most its own cells, so it is never full
    /* verilator lint_off UNUSEDSIGNAL */
    logic in_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    assign push = sweep_active_q || (free_valid && free_cell[LANE_BITS-1:0] == LANE_BITS'(lane));
    assign push_index = sweep_active_q ? sweep_index_q : free_cell[PTR_WIDTH-1:LANE_BITS];

    ats_fifo_ram #(
        .WIDTH      (INDEX_WIDTH),
        .DEPTH      (LANE_CELLS),
        .COUNT_WIDTH(COUNT_WIDTH),
        .BANKS      (LANE_BANKS)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push),
        .in_ready (in_ready),
        .in_data  (push_index),
        .out_valid(lane_valid[lane]),
        .out_ready(lane_pop[lane]),
        .out_data (lane_index[lane]),
        .count    (count[lane])
    );
  end

endmodule
