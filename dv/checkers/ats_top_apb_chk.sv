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

  // Count wait states of the access under way
  logic [1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (psel && penable) begin
      wait_q <= pready ? 2'd0 : wait_q + 2'd1;
    end
  end

  // Slave side: an access completes by its fourth access cycle, since a
  // counter's low word is read with three wait states and every other
  // access with none
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && wait_q == 2'd3 |-> pready)
  else $error("apb: pready low in the fourth access cycle");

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
