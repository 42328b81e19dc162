// Tree arbiter grant checker

module ats_common_arb_tree_chk #(
    parameter int N = 64,
    parameter int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [          N-1:0] req,
    input logic                   advance,
    input logic                   stall,
    input logic                   gnt_valid,
    input logic [INDEX_WIDTH-1:0] gnt_index
);

  logic [N-1:0] req_q;
  logic stall_q;

  // Previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q   <= '0;
      stall_q <= 1'b0;
    end else begin
      req_q   <= req;
      stall_q <= stall;
    end
  end

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid |-> 32'(gnt_index) < N)
  else $error("arb_tree: gnt_index %0d out of range", gnt_index);

  // A grant names a requester of the cycle before, unless it was stalled
  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid && !stall_q |-> req_q[gnt_index])
  else $error("arb_tree: grant to %0d, which did not request", gnt_index);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) !stall && req != '0 |=> gnt_valid)
  else $error("arb_tree: no grant one cycle after a request");

  a_stall_holds :
  assert property (@(posedge clk) disable iff (!rst_n) stall |=> $stable(
      gnt_valid
  ) && (!gnt_valid || $stable(
      gnt_index
  )))
  else $error("arb_tree: output moved under stall");

  a_advance_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({advance, stall}))
  else $error("arb_tree: unknown advance or stall");

endmodule
