// FI entry hub testbench at eight planes and 64 FIs

module ats_fi_entry_tb8;

  ats_fi_entry_tb #(
      .NUM_PLANES(8),
      .NUM_FI    (64)
  ) u_tb ();

endmodule
