// Fabric testbench top at eight planes

module tb_fabric8;
  tb_fabric #(.NUM_PLANES(8)) u_fabric ();
endmodule
