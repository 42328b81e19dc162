// Spray plane queue checker

module ats_fi_spray_queue_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int COUNT_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic [      WIDTH-1:0] push_data,
    input logic                   push_ready,
    input logic                   pop_slot,
    input logic                   pop_valid,
    input logic [      WIDTH-1:0] pop_data,
    input logic [COUNT_WIDTH-1:0] count
);

  logic [WIDTH-1:0] model_q[$];

  // Reference queue, with the same-slot pass-through
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (push_valid) model_q.push_back(push_data);
      if (pop_valid) void'(model_q.pop_front());
    end
  end

  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_WIDTH'(DEPTH))
  else $error("spray queue: past its bound");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready)
  else $error("spray queue: arrival refused, the bound would be broken");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == model_q.size())
  else $error("spray queue: count %0d, reference holds %0d", count, model_q.size());

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> pop_data == ((model_q.size() != 0) ? model_q[0] : push_data))
  else $error("spray queue: entry out of order");

  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_slot && (count != '0 || push_valid) |-> pop_valid)
  else $error("spray queue: drain slot wasted with an entry waiting");

endmodule
