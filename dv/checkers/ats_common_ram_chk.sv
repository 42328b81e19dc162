// RAM usage checker

module ats_common_ram_chk #(
    parameter int DEPTH = 64,
    parameter int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rd_en,
    input logic [ADDR_WIDTH-1:0] rd_addr,
    input logic                  wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr
);

  // Arm after the first idle cycle. A RAM wrapper has no reset, and its user
  // may drive enables from unreset state before the chip reset arrives.
  logic armed = 1'b0;
  logic active;

  always_ff @(posedge clk) begin
    if (rst_n && (rd_en === 1'b0) && (wr_en === 1'b0)) armed <= 1'b1;
  end

  assign active = rst_n && armed;

  // Same-address read and write must be bypassed by the user
  a_no_collision :
  assert property (@(posedge clk) disable iff (!active) rd_en && wr_en |-> rd_addr != wr_addr)
  else $error("ram: read and write of address %0d in one cycle", rd_addr);

  // Addresses in range
  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!active) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("ram: read address %0d out of range", rd_addr);

  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!active) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("ram: write address %0d out of range", wr_addr);

  // Known enables
  a_enables_known :
  assert property (@(posedge clk) disable iff (!active) !$isunknown({rd_en, wr_en}))
  else $error("ram: unknown enable");

endmodule
