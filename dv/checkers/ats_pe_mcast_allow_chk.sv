// PE multicast allowance checker

module ats_pe_mcast_allow_chk
  import ats_pkg::*;
#(
    parameter int PE_CELLS  = 256,
    parameter int SUM_WIDTH = CELL_COUNT_WIDTH + 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             grant,
    input logic [            SUM_WIDTH-1:0] need,
    input logic [     CELL_COUNT_WIDTH-1:0] cap,
    input logic [   $clog2(PE_CELLS+1)-1:0] free_cells,
    input logic [     CELL_COUNT_WIDTH-1:0] committed,
    input logic [PE_MCAST_WINDOW_WIDTH-1:0] visit_outstanding,
    input logic [PE_MCAST_WINDOW_WIDTH-1:0] want
);

  // Allowance is never over-committed: a grant keeps the cells held plus
  // the allowance outstanding within the cap and within the free rows
  a_grant_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> need <= SUM_WIDTH'(cap) && need <= SUM_WIDTH'(free_cells))
  else
    $error(
        "pe_mcast_allow: grant takes the pool to %0d over cap %0d or %0d free rows",
        need,
        cap,
        free_cells
    );

  // The pool never wraps below zero, which a lost or doubled count would cause
  a_pool_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(committed) <= PE_CELLS + int'(cap))
  else $error("pe_mcast_allow: pool reads %0d", committed);

  // A top-up never takes a link above one window, which the 7-bit count
  // would wrap
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> int'(visit_outstanding) + int'(want) <= PE_MCAST_WINDOW)
  else $error("pe_mcast_allow: top-up of %0d onto %0d cells", want, visit_outstanding);

endmodule
