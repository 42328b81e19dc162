// PE buffer group checker

module ats_pe_buffer_group_chk #(
    parameter int REFCOUNT_WIDTH = 7
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      read_start,
    input logic                      write_start,
    input logic [REFCOUNT_WIDTH-1:0] refcount_now,
    input logic [REFCOUNT_WIDTH-1:0] last_count
);

  a_read_referenced :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_start |-> last_count != '1 && refcount_now <= last_count)
  else $error("pe_buffer_group: read of a row with no reference left");

  a_write_unreferenced :
  assert property (@(posedge clk) disable iff (!rst_n) write_start |-> refcount_now == '0)
  else $error("pe_buffer_group: write over a row still referenced");

endmodule
