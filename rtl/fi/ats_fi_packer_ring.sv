// Packer spare cell ring

module ats_fi_packer_ring #(
    parameter int DEPTH = 64,
    parameter int PTR_WIDTH = $clog2(DEPTH) + 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               alloc,
    input  logic                               alloc_spare,
    input  logic [ats_pkg::CELL_PTR_WIDTH-1:0] alloc_cell,
    input  logic                               commit,
    input  logic                               cancel,
    output logic                               spare_valid,
    output logic [ats_pkg::CELL_PTR_WIDTH-1:0] spare_cell,
    output logic [              PTR_WIDTH-1:0] spare_count,
    output logic [              PTR_WIDTH-1:0] packet_count
);

  import ats_pkg::*;

  localparam int INDEX_WIDTH = PTR_WIDTH - 1;

  // Spare cells from spare_head to packet_head, the packet's own up to tail
  logic [CELL_PTR_WIDTH-1:0] ring_q[DEPTH];
  logic [PTR_WIDTH-1:0] spare_head_q;
  logic [PTR_WIDTH-1:0] packet_head_q;
  logic [PTR_WIDTH-1:0] tail_q;
  logic [PTR_WIDTH-1:0] tail_next;

  assign spare_count = packet_head_q - spare_head_q;
  assign packet_count = tail_q - packet_head_q;
  assign spare_valid = (spare_count != '0);
  assign spare_cell  = ring_q[spare_head_q[INDEX_WIDTH-1:0]];
  assign tail_next   = tail_q + PTR_WIDTH'(alloc);

  // Move the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_head_q  <= '0;
      packet_head_q <= '0;
      tail_q        <= '0;
    end else begin
      if (alloc && alloc_spare) spare_head_q <= spare_head_q + 1'b1;
      if (commit) begin
        tail_q <= packet_head_q;
      end else begin
        tail_q <= tail_next;
      end
      if (cancel) packet_head_q <= tail_q;
    end
  end

  // Every cell a packet takes is kept until the packet ends
  always_ff @(posedge clk) begin
    if (alloc && !commit) ring_q[tail_q[INDEX_WIDTH-1:0]] <= alloc_cell;
  end

endmodule
