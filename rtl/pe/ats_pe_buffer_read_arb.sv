// PE buffer read arbiter

module ats_pe_buffer_read_arb #(
    parameter int NUM_OUTPUTS = 4,
    parameter int CELL_GROUPS = 4,
    parameter int ROW_WIDTH = 6,
    parameter int GROUP_INDEX_WIDTH = (CELL_GROUPS > 1) ? $clog2(CELL_GROUPS) : 1,
    parameter int OUTPUT_INDEX_WIDTH = (NUM_OUTPUTS > 1) ? $clog2(NUM_OUTPUTS) : 1
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic [NUM_OUTPUTS-1:0]                         output_arb_req,
    input  logic [NUM_OUTPUTS-1:0][ GROUP_INDEX_WIDTH-1:0] output_arb_group,
    input  logic [NUM_OUTPUTS-1:0][         ROW_WIDTH-1:0] output_arb_row,
    input  logic [CELL_GROUPS-1:0]                         alloc_arb_write_mask,
    output logic [NUM_OUTPUTS-1:0]                         arb_output_grant,
    output logic [CELL_GROUPS-1:0]                         arb_group_valid,
    output logic [CELL_GROUPS-1:0][OUTPUT_INDEX_WIDTH-1:0] arb_group_output,
    output logic [CELL_GROUPS-1:0][         ROW_WIDTH-1:0] arb_group_row
);

  // Priority: an output that lost last cycle goes first, then a pointer that
  // moves by one every cycle. Every pair is compared at once, so the depth
  // grows with log2 of the outputs and there is no priority chain.
  logic [OUTPUT_INDEX_WIDTH-1:0] pointer_q;
  logic [NUM_OUTPUTS-1:0] aged_q;
  logic [NUM_OUTPUTS-1:0] from_pointer;
  logic [NUM_OUTPUTS-1:0] blocked;
  logic [NUM_OUTPUTS-1:0] beaten;

  always_comb begin
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      from_pointer[out] = (out >= int'(pointer_q));
      blocked[out] = alloc_arb_write_mask[output_arb_group[out]];
    end
  end

  // Output other beats output out when both want one group and other ranks higher
  always_comb begin
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      beaten[out] = 1'b0;
      for (int other = 0; other < NUM_OUTPUTS; other++) begin
        logic ahead;
        if (aged_q[other] != aged_q[out]) begin
          ahead = aged_q[other];
        end else if (from_pointer[other] == from_pointer[out]) begin
          ahead = (other < out);
        end else begin
          ahead = from_pointer[other];
        end
        if (other != out && output_arb_req[other] && ahead &&
            output_arb_group[other] == output_arb_group[out]) begin
          beaten[out] = 1'b1;
        end
      end
    end
  end

  assign arb_output_grant = output_arb_req & ~blocked & ~beaten;

  // Winner per group
  always_comb begin
    for (int group = 0; group < CELL_GROUPS; group++) begin
      arb_group_valid[group]  = 1'b0;
      arb_group_output[group] = '0;
      arb_group_row[group]    = '0;
      for (int out = 0; out < NUM_OUTPUTS; out++) begin
        if (arb_output_grant[out] && int'(output_arb_group[out]) == group) begin
          arb_group_valid[group]  = 1'b1;
          arb_group_output[group] = arb_group_output[group] | OUTPUT_INDEX_WIDTH'(out);
          arb_group_row[group]    = arb_group_row[group] | output_arb_row[out];
        end
      end
    end
  end

  // Pointer and age, both move every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
      aged_q <= '0;
    end else begin
      pointer_q <= (int'(pointer_q) == NUM_OUTPUTS - 1) ? '0 : pointer_q + 1'b1;
      aged_q <= output_arb_req & ~arb_output_grant;
    end
  end

endmodule
