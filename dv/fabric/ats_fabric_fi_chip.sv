// FI shell for the fabric testbench

module ats_fabric_fi_chip
  import ats_pkg::*;
  import ats_fabric_pkg::*;
(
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

  ats_fi_top #(
      .NUM_FI      (TB_NUM_FI),
      .NUM_PLANES  (FABRIC_PLANES),
      .VOQ_CELLS   (TB_VOQ_CELLS),
      .EGRESS_CELLS(TB_EGRESS_CELLS)
  ) u_fi (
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

endmodule
