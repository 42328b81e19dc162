// Arbiter grant checker

module ats_common_arb_chk #(
    parameter int N = 4,
    parameter int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [          N-1:0] req,
    input logic [          N-1:0] gnt,
    input logic [INDEX_WIDTH-1:0] gnt_index,
    input logic                   gnt_valid
);

  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt))
  else $error("arb: grant %b not one-hot", gnt);

  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0)
  else $error("arb: grant %b outside request %b", gnt, req);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid == (req != '0))
  else $error("arb: gnt_valid %b with request %b", gnt_valid, req);

  a_valid_matches :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid == (gnt != '0))
  else $error("arb: gnt_valid disagrees with grant");

  a_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid |-> gnt[gnt_index])
  else $error("arb: gnt_index %0d not the granted bit", gnt_index);

endmodule
