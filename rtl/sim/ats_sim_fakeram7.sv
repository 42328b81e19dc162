// One-port macro simulation model

module ats_sim_fakeram7 #(
    parameter int BITS = 32,
    parameter int WORDS = 256,
    parameter int ADDR_WIDTH = $clog2(WORDS)
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [      BITS-1:0] wd_in,
    output logic [      BITS-1:0] rd_out
);

  logic [BITS-1:0] mem_q[WORDS];

  // Write
  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem_q[addr_in] <= wd_in;
  end

  // Read, with the output spoiled on every cycle without a read because the
  // macro does not promise to hold it. Verilator has no X, so invert there.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end else begin
`ifdef VERILATOR
      rd_out <= ~rd_out;
`else
      rd_out <= 'x;
`endif
    end
  end

endmodule
