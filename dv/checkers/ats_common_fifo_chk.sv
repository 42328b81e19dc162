// FIFO checker with a scoreboard

module ats_common_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1),
    parameter bit FALL_THROUGH = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count
);

  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_WIDTH-1:0] LAST_PTR = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [WIDTH-1:0] model_q[DEPTH];
  logic [PTR_WIDTH-1:0] model_wr_q;
  logic [PTR_WIDTH-1:0] model_rd_q;
  logic [COUNT_WIDTH-1:0] model_count_q;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Reference queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr_q    <= '0;
      model_rd_q    <= '0;
      model_count_q <= '0;
    end else begin
      if (push) model_wr_q <= (model_wr_q == LAST_PTR) ? '0 : model_wr_q + 1'b1;
      if (pop) model_rd_q <= (model_rd_q == LAST_PTR) ? '0 : model_rd_q + 1'b1;
      if (push != pop) model_count_q <= push ? model_count_q + 1'b1 : model_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push && model_count_q != FULL_COUNT) model_q[model_wr_q] <= in_data;
  end

  // Occupancy
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == FULL_COUNT |-> !in_ready)
  else $error("fifo: ready while full");

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) count != FULL_COUNT |-> in_ready)
  else $error("fifo: not ready with room");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid)
  else $error("fifo: valid while empty");

  if (2 ** COUNT_WIDTH - 1 > DEPTH) begin : gen_count_bound
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT)
    else $error("fifo: count above depth");
  end

  a_count_model :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count_q)
  else $error("fifo: count %0d, pushes minus pops %0d", count, model_count_q);

  // Order
  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == model_q[model_rd_q])
  else $error("fifo: out_data %h, expected %h", out_data, model_q[model_rd_q]);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("fifo: output changed before ready");

  if (FALL_THROUGH) begin : gen_fall_through
    a_valid_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> out_valid)
    else $error("fifo: not valid with entries");
  end

endmodule
