// CSR checkers

module ats_csr_chk (
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic apb_pready
);

  // Count access cycles with pready low
  int unsigned waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) waited_q <= 0;
    else if (apb_psel && apb_penable && !apb_pready) waited_q <= waited_q + 1;
    else waited_q <= 0;
  end

  // A write never waits, and a read waits at most three cycles
  a_write_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_psel && apb_penable && apb_pwrite) |-> apb_pready);

  a_read_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_psel && apb_penable) |-> (waited_q <= 3));

  // pready is high outside the access phase
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_psel && apb_penable) |-> apb_pready);

endmodule
