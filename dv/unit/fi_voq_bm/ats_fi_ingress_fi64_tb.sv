// FI ingress testbench at the full count of destinations

module ats_fi_ingress_fi64_tb;

  ats_fi_ingress_tb #(
      .NUM_FI    (64),
      .VOQ_CELLS (4096),
      .NUM_PLANES(8)
  ) u_tb ();

endmodule
