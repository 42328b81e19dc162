// Frame timer checker

module ats_common_frame_timer_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] frame_cycle,
    input logic       control_slot,
    input logic       data_slot,
    input logic [4:0] data_slot_index
);

  a_range :
  assert property (@(posedge clk) disable iff (!rst_n) frame_cycle <= 6'd32)
  else $error("frame_timer: frame_cycle %0d", frame_cycle);

  a_control :
  assert property (@(posedge clk) disable iff (!rst_n) control_slot == (frame_cycle == 6'd32))
  else $error("frame_timer: control_slot wrong at cycle %0d", frame_cycle);

  a_data :
  assert property (@(posedge clk) disable iff (!rst_n) data_slot == !control_slot)
  else $error("frame_timer: data_slot wrong");

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_slot |-> 6'(data_slot_index) == frame_cycle)
  else $error("frame_timer: data_slot_index %0d at cycle %0d", data_slot_index, frame_cycle);

  // Keep the previous cycle's count
  logic [5:0] previous_q;
  logic       previous_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_q       <= '0;
      previous_valid_q <= 1'b0;
    end else begin
      previous_q       <= frame_cycle;
      previous_valid_q <= 1'b1;
    end
  end

  a_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      previous_valid_q |-> frame_cycle == ((previous_q == 6'd32) ? 6'd0 : previous_q + 6'd1))
  else $error("frame_timer: step from %0d to %0d", previous_q, frame_cycle);

endmodule
