// Reset synchronizer

module ats_reset_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  logic [1:0] sync_q;

  // Assert at once, release after two edges. The enable drops once both
  // stages are high, which leaves the shift unchanged.
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      sync_q <= '0;
    end else begin
      if (!sync_q[1]) sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_n_sync = sync_q[1];

endmodule
