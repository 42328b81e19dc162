// Spray testbench, four FIs and four planes

module ats_fi_spray_tb;

  ats_fi_spray_bench #(
      .NUM_FI    (4),
      .NUM_PLANES(4)
  ) u_bench ();

endmodule
