// Packer close queue, two pushes per cycle

module ats_fi_packer_close_fifo #(
    parameter int DEPTH = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                   [1:0] push,
    input  ats_pkg::packer_close_t [1:0] push_data,
    input  logic                         commit,
    output logic                         room,
    output logic                         out_valid,
    output ats_pkg::packer_close_t       out_data,
    input  logic                         pop
);

  import ats_pkg::*;

  localparam int INDEX_WIDTH = $clog2(DEPTH);
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  if ((1 << INDEX_WIDTH) != DEPTH || DEPTH < 2) begin : gen_depth_check
    $error("ats_fi_packer_close_fifo needs DEPTH a power of two, at least 2");
  end

  packer_close_t mem_q[DEPTH];
  packer_close_t head_data_q;
  logic [INDEX_WIDTH-1:0] head_q;
  logic [INDEX_WIDTH-1:0] tail_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic [1:0] push_count;
  logic do_pop;

  // Register the pushes before they enter, so the late commit and close
  // decisions reach two flops and no wide multiplexer. Only the valid bits
  // wait on the commit.
  logic [1:0] pending_q;
  packer_close_t [1:0] pending_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= commit ? push : 2'b00;
    end
  end

  always_ff @(posedge clk) begin
    pending_data_q <= push_data;
  end

  assign push_count = 2'(pending_q[0]) + 2'(pending_q[1]);
  assign do_pop = pop && out_valid;
  assign out_valid = (count_q != '0);
  assign out_data = head_data_q;
  assign room = (count_q + COUNT_WIDTH'(push_count) <= COUNT_WIDTH'(DEPTH - 2));

  // Move the pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (do_pop) head_q <= head_q + 1'b1;
      tail_q  <= tail_q + INDEX_WIDTH'(push_count);
      count_q <= count_q + COUNT_WIDTH'(push_count) - COUNT_WIDTH'(do_pop);
    end
  end

  // Storage, the second push behind the first when both are present
  always_ff @(posedge clk) begin
    if (pending_q[0]) mem_q[tail_q] <= pending_data_q[0];
    if (pending_q[1]) mem_q[tail_q+INDEX_WIDTH'(pending_q[0])] <= pending_data_q[1];
  end

  // Keep the head entry in a register of its own, because the head pointer
  // fed the close sums through a multiplexer as wide as the entry. The entry
  // after the head, with this cycle's pushes written in, is chosen late by
  // the pop alone.
  logic [INDEX_WIDTH-1:0] second_slot;
  logic [INDEX_WIDTH-1:0] push_slot[2];
  packer_close_t stay_data;
  packer_close_t move_data;

  assign second_slot = head_q + 1'b1;
  assign push_slot[0] = tail_q;
  assign push_slot[1] = tail_q + INDEX_WIDTH'(pending_q[0]);

  always_comb begin
    stay_data = head_data_q;
    move_data = mem_q[second_slot];
    for (int index = 0; index < 2; index++) begin
      if (pending_q[index] && push_slot[index] == head_q && count_q == '0) begin
        stay_data = pending_data_q[index];
      end
      if (pending_q[index] && push_slot[index] == second_slot) begin
        move_data = pending_data_q[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    head_data_q <= do_pop ? move_data : stay_data;
  end

endmodule
