// Register file macro simulation model

module ats_sim_fakeregfile #(
    parameter int BITS = 64,
    parameter int WORDS = 64,
    parameter int ADDR_WIDTH = $clog2(WORDS)
) (
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [      BITS-1:0] rdata_out,
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [      BITS-1:0] wdata_in,
    input  logic [      BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem_q[WORDS];
  logic collision;

  assign collision = ren_in && wen_in && (raddr_in == waddr_in);

  // Masked write
  always_ff @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read, spoiled on idle cycles and on a same-address write because the
  // macro promises neither. Verilator has no X, so invert there.
  always_ff @(posedge rclk) begin
    if (ren_in && !collision) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
`ifdef VERILATOR
      rdata_out <= ~rdata_out;
`else
      rdata_out <= 'x;
`endif
    end
  end

endmodule
