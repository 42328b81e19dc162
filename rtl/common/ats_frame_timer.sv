// Link frame timer

module ats_frame_timer (
    input  logic       clk,
    input  logic       rst_n,
    output logic [5:0] frame_cycle,
    output logic       control_slot,
    output logic       data_slot,
    output logic [4:0] data_slot_index
);

  localparam logic [5:0] LAST_DATA_CYCLE = 6'd31;

  logic [5:0] frame_cycle_q;
  logic       control_slot_q;

  // Count 0 to 32 and flag the control slot from its own register. The
  // counter runs on every cycle, so it has no enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cycle_q  <= '0;
      control_slot_q <= 1'b0;
    end else begin
      frame_cycle_q  <= control_slot_q ? '0 : frame_cycle_q + 1'b1;
      control_slot_q <= (frame_cycle_q == LAST_DATA_CYCLE);
    end
  end

  assign frame_cycle = frame_cycle_q;
  assign control_slot = control_slot_q;
  assign data_slot = !control_slot_q;
  assign data_slot_index = frame_cycle_q[4:0];

endmodule
