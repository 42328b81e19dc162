// PE top port checker

module ats_top_pe_chk
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 64
) (
    input logic                           clk,
    input logic                           rst_n,
    input pcs_beat_t [     NUM_LINKS-1:0] pe_pcs_tx,
    input logic                           apb_psel,
    input logic                           apb_penable,
    input logic                           apb_pwrite,
    input logic      [APB_ADDR_WIDTH-1:0] apb_paddr,
    input logic      [APB_DATA_WIDTH-1:0] apb_pwdata,
    input logic      [               3:0] apb_pstrb,
    input logic      [APB_DATA_WIDTH-1:0] apb_prdata,
    input logic                           apb_pready,
    input logic                           apb_pslverr,
    input logic                           irq
);

  // The phase of a PE link is its link number modulo 8
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    ats_top_pcs_chk #(
        .PHASE(link % 8)
    ) u_pcs_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .beat (pe_pcs_tx[link])
    );
  end

  ats_top_apb_chk #(
      .IS_PE(1'b1),
      .PORTS(NUM_LINKS)
  ) u_apb_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr),
      .irq    (irq)
  );

endmodule
