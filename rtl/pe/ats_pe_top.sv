// Plane element top

module ats_pe_top
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = FULL_PE_LINKS,
    parameter int PE_CELLS  = FULL_PE_CELLS
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // plane links
    output pcs_beat_t [       NUM_LINKS-1:0] pe_pcs_tx,
    input  pcs_beat_t [       NUM_LINKS-1:0] pcs_pe_rx,
    input  logic      [       NUM_LINKS-1:0] pcs_pe_lock,
    // APB4 slave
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

  logic rst_n_sync;
  pe_cfg_t cfg;
  logic table_req_valid;
  table_req_t table_req;
  logic table_req_ready;
  logic table_rsp_valid;
  table_rsp_t table_rsp;
  logic [31:0] table_wdata_hi;
  logic [31:0] table_rdata_hi;
  logic init_done;
  link_state_e [NUM_LINKS-1:0] link_state;
  link_events_t [NUM_LINKS-1:0] link_events;
  pe_input_events_t [NUM_LINKS-1:0] input_events;
  pe_output_events_t [NUM_LINKS-1:0] output_events;
  pe_link_stat_t [NUM_LINKS-1:0] link_stat;
  pe_class_stat_t [NUM_LINKS-1:0] class_stat;
  logic mcast_room_drop;
  pe_error_events_t pe_errors;

  // The core holds the reset synchronizer, and the CSR block uses its output
  ats_pe_core #(
      .NUM_LINKS(NUM_LINKS),
      .PE_CELLS (PE_CELLS)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_n_sync     (rst_n_sync),
      .pe_pcs_tx      (pe_pcs_tx),
      .pcs_pe_rx      (pcs_pe_rx),
      .pcs_pe_lock    (pcs_pe_lock),
      .cfg            (cfg),
      .table_req_valid(table_req_valid),
      .table_req      (table_req),
      .table_wdata_hi (table_wdata_hi),
      .table_req_ready(table_req_ready),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp      (table_rsp),
      .table_rdata_hi (table_rdata_hi),
      .init_done      (init_done),
      .link_state     (link_state),
      .link_events    (link_events),
      .input_events   (input_events),
      .output_events  (output_events),
      .link_stat      (link_stat),
      .class_stat     (class_stat),
      .mcast_room_drop(mcast_room_drop)
  );

  // A link that goes down on its CRC error limit raises the chip's error bit
  always_comb begin
    pe_errors = '0;
    pe_errors.mcast_room_drop = mcast_room_drop;
    for (int link = 0; link < NUM_LINKS; link++) begin
      pe_errors.crc_limit = pe_errors.crc_limit || link_events[link].crc_limit;
    end
  end

  // Links train only once the chip is initialized and enabled
  pe_cfg_t                      csr_cfg;
  fi_cfg_t                      csr_fi_cfg_unused;
  logic                         ctrl_enable;
  link_cfg_t [   NUM_LINKS-1:0] csr_link_cfg_unused;
  logic                         csr_init_done;
  always_comb begin
    cfg = csr_cfg;
    cfg.link_enable = csr_cfg.link_enable & {MAX_LINKS{ctrl_enable && init_done && csr_init_done}};
  end

  ats_csr #(
      .IS_PE    (1'b1),
      .NUM_FI   (NUM_LINKS),
      .NUM_LINKS(NUM_LINKS),
      .PE_CELLS (PE_CELLS)
  ) u_csr (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_prdata         (apb_prdata),
      .apb_pready         (apb_pready),
      .apb_pslverr        (apb_pslverr),
      .irq                (irq),
      .fi_cfg             (csr_fi_cfg_unused),
      .pe_cfg             (csr_cfg),
      .ctrl_enable        (ctrl_enable),
      .link_cfg           (csr_link_cfg_unused),
      .csr_table_req_valid(table_req_valid),
      .csr_table_req      (table_req),
      .csr_table_wdata_hi (table_wdata_hi),
      .csr_table_req_ready(table_req_ready),
      .table_csr_rsp_valid(table_rsp_valid),
      .table_csr_rsp      (table_rsp),
      .table_csr_rdata_hi (table_rdata_hi),
      .init_done          (init_done),
      .csr_init_done      (csr_init_done),
      .link_state         (link_state),
      .link_events        (link_events),
      .fi_voq_stat        ('0),
      .fi_host_stat       ('0),
      .fi_class_stat      ('0),
      .fi_plane_stat      ('0),
      .fi_chip_stat       ('0),
      .fi_errors          ('0),
      .pe_input_events    (input_events),
      .pe_output_events   (output_events),
      .pe_link_stat       (link_stat),
      .pe_class_stat      (class_stat),
      .pe_errors          (pe_errors)
  );

  // Outputs the CSR block drives for the other variant
  logic unused_csr;
  assign unused_csr = ^{csr_fi_cfg_unused, csr_link_cfg_unused};

endmodule
