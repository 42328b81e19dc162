// Two-entry register slice

module ats_skid_buffer #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             push;
  logic             pop;

  assign in_ready = !skid_valid_q;
  assign push = in_valid && in_ready;
  assign pop = out_valid_q && out_ready;

  // Valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (pop || !out_valid_q) out_valid_q <= push || skid_valid_q;
      if (push || pop) skid_valid_q <= (skid_valid_q || push) && out_valid_q && !pop;
    end
  end

  // Output register, refilled from the skid entry first
  always_ff @(posedge clk) begin
    if (pop || !out_valid_q) out_data_q <= skid_valid_q ? skid_data_q : in_data;
  end

  // Skid entry catches a push that the output register cannot take
  always_ff @(posedge clk) begin
    if (push && out_valid_q && !pop) skid_data_q <= in_data;
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
