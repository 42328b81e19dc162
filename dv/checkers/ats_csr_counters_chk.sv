// CSR counter array checker

module ats_csr_counters_chk #(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned FIELDS = 4,
    parameter int unsigned PRE_WIDTH = 8,
    parameter int unsigned AMOUNT_WIDTH = 1,
    parameter int unsigned INDEX_WIDTH = 3
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic [    ENTRIES-1:0][FIELDS-1:0][   PRE_WIDTH-1:0] pre_count_q,
    input logic [    ENTRIES-1:0][FIELDS-1:0][AMOUNT_WIDTH-1:0] event_amount,
    input logic                                                 read_valid,
    input logic                                                 read_r1_q,
    input logic                                                 read_r2_q,
    input logic                                                 flush_read,
    input logic [INDEX_WIDTH-1:0]                               flush_index,
    input logic                                                 write_valid,
    input logic [INDEX_WIDTH-1:0]                               write_index
);

  // No pre-count wraps before its flush takes it
  logic overflow;

  always_comb begin
    overflow = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int field = 0; field < FIELDS; field++) begin
        if ({1'b0, pre_count_q[entry][field]} + (PRE_WIDTH + 1)'(event_amount[entry][field])
            > (PRE_WIDTH + 1)'({PRE_WIDTH{1'b1}})) begin
          overflow = 1'b1;
        end
      end
    end
  end

  a_no_pre_count_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

  // Reads are at least four cycles apart, the rate the flush interval assumes
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> !read_r1_q && !read_r2_q);

  // The RAM read is always enabled, so a flush must never read the entry
  // being written, whose read word is undefined
  a_flush_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   flush_read && write_valid |-> flush_index != write_index);

endmodule
