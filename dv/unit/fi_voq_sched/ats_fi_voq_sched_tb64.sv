// VOQ scheduler testbench at 64 FIs

module ats_fi_voq_sched_tb64;

  ats_fi_voq_sched_tb #(.NUM_FI(64)) u_tb ();

endmodule
