// VOQ buffer manager testbench at the full buffer and every queue

module ats_fi_voq_bm_full_tb;

  ats_fi_voq_bm_tb #(
      .NUM_FI   (64),
      .VOQ_CELLS(32768)
  ) u_tb ();

endmodule
