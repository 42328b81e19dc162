// FI top port checker

module ats_top_fi_chk
  import ats_pkg::*;
#(
    parameter int NUM_PLANES = 8
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic      [NUM_HOST_PORTS-1:0]                      host_fi_tvalid,
    input logic      [NUM_HOST_PORTS-1:0]                      host_fi_tready,
    input logic      [NUM_HOST_PORTS-1:0][HOST_DATA_WIDTH-1:0] host_fi_tdata,
    input logic      [NUM_HOST_PORTS-1:0][HOST_KEEP_WIDTH-1:0] host_fi_tkeep,
    input logic      [NUM_HOST_PORTS-1:0]                      host_fi_tlast,
    input logic      [NUM_HOST_PORTS-1:0][HOST_USER_WIDTH-1:0] host_fi_tuser,
    input logic      [NUM_HOST_PORTS-1:0]                      fi_host_tvalid,
    input logic      [NUM_HOST_PORTS-1:0]                      fi_host_tready,
    input logic      [NUM_HOST_PORTS-1:0][HOST_DATA_WIDTH-1:0] fi_host_tdata,
    input logic      [NUM_HOST_PORTS-1:0][HOST_KEEP_WIDTH-1:0] fi_host_tkeep,
    input logic      [NUM_HOST_PORTS-1:0]                      fi_host_tlast,
    input logic      [NUM_HOST_PORTS-1:0][HOST_USER_WIDTH-1:0] fi_host_tuser,
    input pcs_beat_t [    NUM_PLANES-1:0]                      fi_pcs_tx,
    input logic                                                apb_psel,
    input logic                                                apb_penable,
    input logic                                                apb_pwrite,
    input logic      [APB_ADDR_WIDTH-1:0]                      apb_paddr,
    input logic      [APB_DATA_WIDTH-1:0]                      apb_pwdata,
    input logic      [               3:0]                      apb_pstrb,
    input logic      [APB_DATA_WIDTH-1:0]                      apb_prdata,
    input logic                                                apb_pready,
    input logic                                                apb_pslverr,
    input logic                                                irq
);

  for (genvar port = 0; port < NUM_HOST_PORTS; port++) begin : g_port
    ats_top_axis_chk #(
        .EGRESS(1'b0)
    ) u_ingress_chk (
        .clk   (clk),
        .rst_n (rst_n),
        .tvalid(host_fi_tvalid[port]),
        .tready(host_fi_tready[port]),
        .tdata (host_fi_tdata[port]),
        .tkeep (host_fi_tkeep[port]),
        .tlast (host_fi_tlast[port]),
        .tuser (host_fi_tuser[port])
    );

    ats_top_axis_chk #(
        .EGRESS(1'b1)
    ) u_egress_chk (
        .clk   (clk),
        .rst_n (rst_n),
        .tvalid(fi_host_tvalid[port]),
        .tready(fi_host_tready[port]),
        .tdata (fi_host_tdata[port]),
        .tkeep (fi_host_tkeep[port]),
        .tlast (fi_host_tlast[port]),
        .tuser (fi_host_tuser[port])
    );
  end

  // The phase of an FI link is its plane number
  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
    ats_top_pcs_chk #(
        .PHASE(plane)
    ) u_pcs_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .beat (fi_pcs_tx[plane])
    );
  end

  ats_top_apb_chk #(
      .IS_PE(1'b0),
      .PORTS(NUM_PLANES)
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
