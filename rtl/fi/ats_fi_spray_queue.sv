// Spray plane queue

module ats_fi_spray_queue #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push_valid,
    input  logic [      WIDTH-1:0] push_data,
    output logic                   push_ready,
    input  logic                   pop_slot,
    output logic                   pop_valid,
    output logic [      WIDTH-1:0] pop_data,
    output logic                   avail,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_WIDTH-1:0] LAST_PTR = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_WIDTH-1:0] wr_ptr_q;
  logic [PTR_WIDTH-1:0] rd_ptr_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic stored;
  logic bypass;
  logic write;
  logic read;
  logic [WIDTH-1:0] head;

  // An arrival into an empty queue leaves in the same slot when the plane
  // drains then, as the bound assumes
  assign stored = (count_q != '0);
  assign bypass = pop_slot && push_valid && !stored;
  assign read = pop_slot && stored;
  assign write = push_valid && !bypass;

  // A full queue takes an arrival in a slot where it also drains
  assign push_ready = (count_q != FULL_COUNT) || read || bypass;

  assign avail = stored || push_valid;
  assign pop_valid = pop_slot && avail;
  assign pop_data = stored ? head : push_data;
  assign count = count_q;

  // Select the head by a one-hot compare, since the depth need not be a power of two
  always_comb begin
    head = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (rd_ptr_q == PTR_WIDTH'(i)) head = head | mem_q[i];
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (write && push_ready) mem_q[wr_ptr_q] <= push_data;
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (write && push_ready) wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;
      if (read) rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
      if ((write && push_ready) != read) count_q <= read ? count_q - 1'b1 : count_q + 1'b1;
    end
  end

endmodule
