// CSR counter bank checker

module ats_csr_count_bank_chk #(
    parameter int unsigned DEPTH = 520,
    parameter int unsigned INDEX_WIDTH = 10
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   event_valid,
    input logic [INDEX_WIDTH-1:0] event_index,
    input logic                   read_valid,
    input logic [INDEX_WIDTH-1:0] read_index
);

  a_event_index :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |-> 32'(event_index) < DEPTH);

  a_read_index :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> 32'(read_index) < DEPTH);

endmodule
