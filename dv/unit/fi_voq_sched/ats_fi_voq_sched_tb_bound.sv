// VOQ scheduler testbench at its longest dequeue latency

module ats_fi_voq_sched_tb_bound;

  // Three stamps wait in the scheduler's four-entry FIFO when the next comes
  ats_fi_voq_sched_tb #(.DEQ_LATENCY(4)) u_tb ();

endmodule
