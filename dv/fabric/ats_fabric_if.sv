// Fabric testbench interfaces

interface ats_axis_if (
    input logic clk
);
  logic         rst_n;
  logic         tvalid;
  logic         tready;
  logic [511:0] tdata;
  logic [ 63:0] tkeep;
  logic         tlast;
  logic [ 15:0] tuser;
  logic [519:0] stop;
endinterface

interface ats_apb_if (
    input logic clk
);
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
endinterface

// One direction of a plane link: the beats a chip sends, and the beats and
// lock the chip at the far end sees
interface ats_pcs_if (
    input logic clk
);
  ats_pkg::pcs_beat_t tx_beat;
  ats_pkg::pcs_beat_t rx_beat;
  logic               rx_lock;
endinterface

interface ats_fabric_ctrl_if (
    input logic clk
);
  logic   [7:0] fi_rst_n;
  logic   [7:0] pe_rst_n;
  longint       cycle;
endinterface
