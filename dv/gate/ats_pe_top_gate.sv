// PE top netlist in place of the RTL

module ats_pe_top
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int PE_CELLS  = 256
) (
    input  logic                             clk,
    input  logic                             rst_n,
    output pcs_beat_t [       NUM_LINKS-1:0] pe_pcs_tx,
    input  pcs_beat_t [       NUM_LINKS-1:0] pcs_pe_rx,
    input  logic      [       NUM_LINKS-1:0] pcs_pe_lock,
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

  // Size of the synthesized netlist
  localparam int GATE_LINKS = 4;
  localparam int GATE_CELLS = 256;

  if (NUM_LINKS != GATE_LINKS || PE_CELLS != GATE_CELLS) begin : g_size_check
    $fatal(
        1,
        "the PE netlist is built with %0d links and %0d cells, not %0d and %0d",
        GATE_LINKS,
        GATE_CELLS,
        NUM_LINKS,
        PE_CELLS
    );
  end

  ats_pe_top_netlist u_netlist (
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

  // Gather the control outputs
  // The valid, control and start flags of each link beat are control, the
  // beat's data is not.
  logic [3*NUM_LINKS+2:0] controls;

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      controls[3*link+:3] = {pe_pcs_tx[link].valid, pe_pcs_tx[link].control, pe_pcs_tx[link].sop};
    end
    controls[3*NUM_LINKS+:3] = {apb_pready, apb_pslverr, irq};
  end

  ats_gate_known_chk #(
      .WIDTH($bits(controls)),
      .NAME ("ats_pe_top")
  ) u_known_chk (
      .clk     (clk),
      .rst_n   (rst_n),
      .controls(controls)
  );

endmodule
