// Reset synchronizer

module ats_reset_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  logic first_q;
  logic second_q;

  // Assert at once, release after two edges. The stages shift on every edge
  // because a synchronizer takes no enable.
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      first_q  <= 1'b0;
      second_q <= 1'b0;
    end else begin
      first_q  <= 1'b1;
      second_q <= first_q;
    end
  end

  // Gate the output with the input too, so that reset is seen at once even
  // before the first clock edge
  assign rst_n_sync = second_q && rst_n_async;

endmodule
