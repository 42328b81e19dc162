// PE multicast admission testbench at 64 links

module ats_pe_mcast_tb64;

  ats_pe_mcast_tb #(.NUM_LINKS(64)) u_tb ();

endmodule
