// FI top netlist with the RTL's ports

module ats_fi_top_gate
  import ats_pkg::*;
#(
    parameter int NUM_FI       = 4,
    parameter int NUM_PLANES   = 4,
    parameter int VOQ_CELLS    = 1024,
    parameter int EGRESS_CELLS = 4096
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
    output pcs_beat_t     [    NUM_PLANES-1:0]                      fi_pcs_tx,
    input  pcs_beat_t     [    NUM_PLANES-1:0]                      pcs_fi_rx,
    input  logic          [    NUM_PLANES-1:0]                      pcs_fi_lock,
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

  // Size of the synthesized netlist
  localparam int GATE_FI = 4;
  localparam int GATE_PLANES = 4;
  localparam int GATE_VOQ_CELLS = 1024;
  localparam int GATE_EGRESS_CELLS = 4096;

  if (NUM_FI != GATE_FI || NUM_PLANES != GATE_PLANES || VOQ_CELLS != GATE_VOQ_CELLS ||
      EGRESS_CELLS != GATE_EGRESS_CELLS) begin : g_size_check
    $fatal(
        1,
        "the FI netlist is built with %0d FIs, %0d planes, %0d VOQ and %0d egress cells",
        GATE_FI,
        GATE_PLANES,
        GATE_VOQ_CELLS,
        GATE_EGRESS_CELLS
    );
  end

  ats_fi_top_netlist u_netlist (
      .clk           (clk),
      .rst_n         (rst_n),
      .host_fi_tvalid(host_fi_tvalid),
      .host_fi_tready(host_fi_tready),
      .host_fi_tdata (host_fi_tdata),
      .host_fi_tkeep (host_fi_tkeep),
      .host_fi_tlast (host_fi_tlast),
      .host_fi_tuser (host_fi_tuser),
      .fi_host_stop  (fi_host_stop),
      .fi_host_tvalid(fi_host_tvalid),
      .fi_host_tready(fi_host_tready),
      .fi_host_tdata (fi_host_tdata),
      .fi_host_tkeep (fi_host_tkeep),
      .fi_host_tlast (fi_host_tlast),
      .fi_host_tuser (fi_host_tuser),
      .fi_pcs_tx     (fi_pcs_tx),
      .pcs_fi_rx     (pcs_fi_rx),
      .pcs_fi_lock   (pcs_fi_lock),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_prdata    (apb_prdata),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr),
      .irq           (irq)
  );

  // Gather the control outputs
  // The host stop vector, the stream handshakes and the valid, control and
  // start flags of each link beat are control. The egress tlast is taken
  // through an AND with tvalid, because it comes from the data path and, as
  // AXI4-Stream allows, holds any value while tvalid is low.
  localparam int CONTROL_WIDTH = FI_MAX_QUEUES + 3 * NUM_HOST_PORTS + 3 * NUM_PLANES + 3;
  logic [CONTROL_WIDTH-1:0] controls;

  always_comb begin
    controls = '0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      controls[3*plane+:3] = {
        fi_pcs_tx[plane].valid, fi_pcs_tx[plane].control, fi_pcs_tx[plane].sop
      };
    end
    controls[3*NUM_PLANES+:3*NUM_HOST_PORTS] = {
      host_fi_tready, fi_host_tvalid, fi_host_tvalid & fi_host_tlast
    };
    controls[3*NUM_PLANES+3*NUM_HOST_PORTS+:3] = {apb_pready, apb_pslverr, irq};
    controls[CONTROL_WIDTH-1-:FI_MAX_QUEUES] = fi_host_stop;
  end

  ats_gate_known_chk #(
      .WIDTH(CONTROL_WIDTH),
      .NAME ("ats_fi_top")
  ) u_known_chk (
      .clk     (clk),
      .rst_n   (rst_n),
      .controls(controls)
  );

endmodule

// Port checks of the RTL top, on the netlist
bind ats_fi_top_gate ats_top_fi_chk #(
    .NUM_PLANES(NUM_PLANES)
) u_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_fi_tvalid(host_fi_tvalid),
    .host_fi_tready(host_fi_tready),
    .host_fi_tdata (host_fi_tdata),
    .host_fi_tkeep (host_fi_tkeep),
    .host_fi_tlast (host_fi_tlast),
    .host_fi_tuser (host_fi_tuser),
    .fi_host_tvalid(fi_host_tvalid),
    .fi_host_tready(fi_host_tready),
    .fi_host_tdata (fi_host_tdata),
    .fi_host_tkeep (fi_host_tkeep),
    .fi_host_tlast (fi_host_tlast),
    .fi_host_tuser (fi_host_tuser),
    .fi_pcs_tx     (fi_pcs_tx),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_pstrb     (apb_pstrb),
    .apb_prdata    (apb_prdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .irq           (irq)
);
