// Flop FIFO

module ats_fifo_flop #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter bit WRITE_WHILE_ROOM = 1'b0,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [      WIDTH-1:0] in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [      WIDTH-1:0] out_data,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_WIDTH-1:0] LAST_PTR = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_WIDTH-1:0] wr_ptr_q;
  logic [PTR_WIDTH-1:0] rd_ptr_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic push;
  logic pop;

  // Handshakes
  assign in_ready = (count_q != FULL_COUNT);
  assign out_valid = (count_q != '0);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Storage
  // With WRITE_WHILE_ROOM the free entry at the write pointer takes in_data
  // in every cycle with room, which keeps a late in_valid off the entries'
  // enables. That entry is not read before the push that fills it.
  logic store;

  assign store = WRITE_WHILE_ROOM ? in_ready : push;

  always_ff @(posedge clk) begin
    if (store) mem_q[wr_ptr_q] <= in_data;
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
      if (push != pop) count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Read mux with no entry past the end, for depths that are not a power of two
  always_comb begin
    out_data = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (rd_ptr_q == PTR_WIDTH'(i)) out_data = mem_q[i];
    end
  end
  assign count = count_q;

endmodule
