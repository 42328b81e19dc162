// APB4 port checker

module ats_top_apb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq
);

  // Master side of the protocol
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("apb: penable without psel");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("apb: setup phase not followed by an access phase");

  a_access_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("apb: access changed before pready");

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else $error("apb: penable held after the access completed");

  a_full_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) psel && pwrite |-> pstrb == 4'hF)
  else $error("apb: write with pstrb %h", $sampled(pstrb));

  // Slave side: a write completes in its first access cycle, and a read in
  // at most four (three wait states on a counter's low word)
  int unsigned wait_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_cycles_q <= 0;
    else if (psel && penable && !pready) wait_cycles_q <= wait_cycles_q + 1;
    else wait_cycles_q <= 0;
  end

  a_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pwrite |-> pready)
  else $error("apb: pready low in a write access phase");

  a_read_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> wait_cycles_q <= 3)
  else $error("apb: read access longer than three wait states");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else $error("apb: unknown response");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("apb: irq unknown");

  // Cover points
  c_read :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pwrite);
  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pwrite);
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pslverr);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable ##1 psel && !penable);

endmodule
