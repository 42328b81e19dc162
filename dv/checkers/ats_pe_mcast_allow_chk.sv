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
    input logic [   CREDIT_COUNT_WIDTH-1:0] visit_wanted,
    input logic [   CREDIT_COUNT_WIDTH-1:0] visit_granted,
    input logic [   CREDIT_COUNT_WIDTH-1:0] want
);

  logic [CREDIT_COUNT_WIDTH-1:0] ask;

  assign ask = visit_wanted - visit_granted;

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

  // A grant covers at most one longest segment and never passes the count
  // the FI wants
  a_grant_within_want :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> want <= CREDIT_COUNT_WIDTH'(PE_MCAST_WINDOW) && want <= ask && !ask[CREDIT_COUNT_WIDTH-1])
  else $error("pe_mcast_allow: grant of %0d cells against %0d wanted", want, ask);

endmodule
