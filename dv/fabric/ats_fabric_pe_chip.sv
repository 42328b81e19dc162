// PE shell for the fabric testbench

module ats_fabric_pe_chip
  import ats_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    output pcs_beat_t [     TB_PE_LINKS-1:0] pe_pcs_tx,
    input  pcs_beat_t [     TB_PE_LINKS-1:0] pcs_pe_rx,
    input  logic      [     TB_PE_LINKS-1:0] pcs_pe_lock,
    input  logic                             apb_psel,
    input  logic                             apb_penable,
    input  logic                             apb_pwrite,
    input  logic      [  APB_ADDR_WIDTH-1:0] apb_paddr,
    input  logic      [  APB_DATA_WIDTH-1:0] apb_pwdata,
    input  logic      [APB_DATA_WIDTH/8-1:0] apb_pstrb,
    input  logic      [                 2:0] apb_pprot,
    output logic      [  APB_DATA_WIDTH-1:0] apb_prdata,
    output logic                             apb_pready,
    output logic                             apb_pslverr,
    output logic                             irq
);

  ats_pe_top #(
      .NUM_LINKS(TB_PE_LINKS),
      .PE_CELLS (TB_PE_CELLS)
  ) u_pe (
      .clk        (clk),
      .rst_n      (rst_n),
      .pe_pcs_tx  (pe_pcs_tx),
      .pcs_pe_rx  (pcs_pe_rx),
      .pcs_pe_lock(pcs_pe_lock),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq)
  );

endmodule
