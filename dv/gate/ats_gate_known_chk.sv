// Known control outputs of a netlist

module ats_gate_known_chk #(
    parameter int    WIDTH = 1,
    parameter string NAME  = "unit"
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] controls
);

  int unsigned cycles_checked = 0;

  // Known once out of reset
  // The reset is compared with === because the netlist starts from X, and a
  // reset that is still X must not count as released.
  a_controls_known :
  assert property (@(posedge clk) rst_n === 1'b1 |-> !$isunknown(controls))
  else $error("%s: a control output is unknown after reset (%b)", NAME, controls);

  always @(posedge clk) begin
    if (rst_n === 1'b1) cycles_checked <= cycles_checked + 1;
  end

  // Report the cycles checked
  final begin
    $display("%s: control outputs known in %0d cycles after reset", NAME, cycles_checked);
    if (cycles_checked == 0)
      $error("%s: the reset was never released, so nothing was checked", NAME);
  end

endmodule
