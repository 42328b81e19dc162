// RAM FIFO prefetch checker

module ats_common_fifo_ram_chk (
    input logic clk,
    input logic rst_n,
    input logic read_pending,
    input logic prefetch_in_ready
);

  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> prefetch_in_ready)
  else $error("fifo_ram: read landed on a full prefetch");

endmodule
