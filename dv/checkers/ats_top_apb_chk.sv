// APB4 port checker

module ats_top_apb_chk
  import ats_pkg::*;
#(
    parameter bit IS_PE = 1'b0,
    parameter int PORTS = 8
) (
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

  // Slave side: every access completes in its first access cycle, except a
  // read of a counter's low word, which completes in its fourth
  localparam int LINK_FIELDS = IS_PE ? 13 : 7;
  localparam int VOQ_QUEUES = 520;

  function automatic bit below(int value, int base, int span);
    return value >= base && value < base + span;
  endfunction

  // Low words of the counter arrays and the first map's link counters
  function automatic bit counter_low_word(logic [15:0] address);
    int word;
    word = int'({address[15:2], 2'b00});
    if (below(word, 'h400, 16 * PORTS)) return 1'b1;
    if (word[2]) return 1'b0;
    if (below(word, 'h1000, 128 * PORTS)) return (((word - 'h1000) % 128) / 8) < LINK_FIELDS;
    if (IS_PE) return below(word, 'h4000, 'h3000) && (((word - 'h4000) % 'h1000) / 64) < PORTS;
    if (below(word, 'h3000, 64 * NUM_CLASSES)) return ((word % 64) / 8) < 6;
    if (below(word, 'h3200, 64 * NUM_HOST_PORTS)) return 1'b1;
    for (int kind = 0; kind < 3; kind++) begin
      if (below(word, 'h8000 + 'h2000 * kind, 8 * VOQ_QUEUES)) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic counter_read;
  int unsigned wait_cycles_q;

  assign counter_read = psel && penable && !pwrite && counter_low_word(paddr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_cycles_q <= 0;
    else if (psel && penable && !pready) wait_cycles_q <= wait_cycles_q + 1;
    else wait_cycles_q <= 0;
  end

  a_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pwrite |-> pready)
  else $error("apb: pready low in a write access phase");

  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pwrite && !counter_read |-> pready)
  else $error("apb: pready low in a read of 0x%04h, which is no counter low word", $sampled(paddr));

  a_counter_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      counter_read |-> pready == (wait_cycles_q == 3))
  else $error("apb: counter read of 0x%04h ready after %0d wait states, not three", $sampled(paddr),
              $sampled(wait_cycles_q));

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else $error("apb: unknown response");

  // A read is refused only at an unmapped address, which reads as zero
  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && !pwrite && pslverr |-> prdata == '0)
  else $error("apb: refused read of 0x%04h returned 0x%08h, not zero", $sampled(paddr),
              $sampled(prdata));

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
  c_counter_read :
  cover property (@(posedge clk) disable iff (!rst_n) counter_read && pready);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable ##1 psel && !penable);

endmodule
