// VOQ scheduler testbench with a registered dequeue request

module ats_fi_voq_sched_tb_late;
  import ats_pkg::*;

  ats_fi_voq_sched_tb #(.DEQ_LATENCY(BM_DEQ_LATENCY + 1)) u_tb ();

endmodule
