// Spray testbench, sixteen FIs and eight planes

module ats_fi_spray_tb8;

  ats_fi_spray_bench #(
      .NUM_FI    (16),
      .NUM_PLANES(8)
  ) u_bench ();

endmodule
