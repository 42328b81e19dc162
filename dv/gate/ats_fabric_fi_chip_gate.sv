// FI shell of the fabric testbench with a netlist choice

// The fabric's own shell takes no parameters, so that Verilator builds it
// once. This one stands in its place in the four-state simulator, and the
// testbench sets GATE on the one FI that runs as a netlist.
module ats_fabric_fi_chip
  import ats_pkg::*;
  import ats_fabric_pkg::*;
#(
    parameter bit GATE = 1'b0
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic          [NUM_HOST_PORTS-1:0]                      host_fi_tvalid,
    output logic          [NUM_HOST_PORTS-1:0]                      host_fi_tready,
    input  logic          [NUM_HOST_PORTS-1:0][HOST_DATA_WIDTH-1:0] host_fi_tdata,
    input  logic          [NUM_HOST_PORTS-1:0][HOST_KEEP_WIDTH-1:0] host_fi_tkeep,
    input  logic          [NUM_HOST_PORTS-1:0]                      host_fi_tlast,
    input  host_rx_user_t [NUM_HOST_PORTS-1:0]                      host_fi_tuser,
    output logic          [ FI_MAX_QUEUES-1:0]                      fi_host_stop,
    output logic          [NUM_HOST_PORTS-1:0]                      fi_host_tvalid,
    input  logic          [NUM_HOST_PORTS-1:0]                      fi_host_tready,
    output logic          [NUM_HOST_PORTS-1:0][HOST_DATA_WIDTH-1:0] fi_host_tdata,
    output logic          [NUM_HOST_PORTS-1:0][HOST_KEEP_WIDTH-1:0] fi_host_tkeep,
    output logic          [NUM_HOST_PORTS-1:0]                      fi_host_tlast,
    output host_tx_user_t [NUM_HOST_PORTS-1:0]                      fi_host_tuser,
    output pcs_beat_t     [ FABRIC_PLANES-1:0]                      fi_pcs_tx,
    input  pcs_beat_t     [ FABRIC_PLANES-1:0]                      pcs_fi_rx,
    input  logic          [ FABRIC_PLANES-1:0]                      pcs_fi_lock,
    input  logic                                                    apb_psel,
    input  logic                                                    apb_penable,
    input  logic                                                    apb_pwrite,
    input  logic          [APB_ADDR_WIDTH-1:0]                      apb_paddr,
    input  logic          [APB_DATA_WIDTH-1:0]                      apb_pwdata,
    input  logic          [               3:0]                      apb_pstrb,
    input  logic          [               2:0]                      apb_pprot,
    output logic          [APB_DATA_WIDTH-1:0]                      apb_prdata,
    output logic                                                    apb_pready,
    output logic                                                    apb_pslverr,
    output logic                                                    irq
);

  // Netlist or RTL, each on the shell's own port names
  if (GATE) begin : g_netlist
    ats_fi_top_gate #(
        .NUM_FI      (TB_NUM_FI),
        .NUM_PLANES  (FABRIC_PLANES),
        .VOQ_CELLS   (TB_VOQ_CELLS),
        .EGRESS_CELLS(TB_EGRESS_CELLS)
    ) u_fi (
        .*
    );
  end else begin : g_rtl
    ats_fi_top #(
        .NUM_FI      (TB_NUM_FI),
        .NUM_PLANES  (FABRIC_PLANES),
        .VOQ_CELLS   (TB_VOQ_CELLS),
        .EGRESS_CELLS(TB_EGRESS_CELLS)
    ) u_fi (
        .*
    );
  end

endmodule
