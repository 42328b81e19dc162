// Input slice monitor for the packing model

module fi_slice_monitor #(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic pop,
    input logic last
);

  // Take a packet off the model's list when its last transfer enters the pipeline
  always @(posedge clk) begin
    if (rst_n && pop && last) fi_ingress_tb_pkg::slice_last(PORT);
  end

endmodule

bind ats_fi_packer_lane fi_slice_monitor #(
    .PORT(PORT)
) u_slice_monitor (
    .clk  (clk),
    .rst_n(rst_n),
    .pop  (a_pop),
    .last (a_last)
);
