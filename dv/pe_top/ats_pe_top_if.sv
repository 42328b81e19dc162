// PE top testbench interface

// Reset and frame of the PE, as the testbench tracks them
interface ats_pe_top_if (
    input logic clk
);
  logic   rst_n;
  longint cycle;
  int     frame_cycle;
  bit     out_of_reset;
  logic   irq;
endinterface
