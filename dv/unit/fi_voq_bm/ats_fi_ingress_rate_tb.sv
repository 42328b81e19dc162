// FI ingress testbench with a large buffer, for full-rate runs

module ats_fi_ingress_rate_tb;

  ats_fi_ingress_tb #(
      .NUM_FI    (4),
      .VOQ_CELLS (8192),
      .NUM_PLANES(8)
  ) u_tb ();

endmodule
