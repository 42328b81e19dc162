// Resequencer unit testbench at eight planes and eight FIs

module ats_fi_reseq_tb_wide;

  ats_fi_reseq_tb #(
      .NUM_FI    (8),
      .NUM_PLANES(8)
  ) u_tb ();

endmodule
