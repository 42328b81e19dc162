// PE multicast group table

module ats_pe_group_table
  import ats_pkg::*;
#(
    parameter int GROUPS = NUM_GROUPS,
    parameter int MASK_WIDTH = MAX_FI
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // table access from the CSR block
    input  logic                           table_req_valid,
    // The ingress steers requests by table id
    /* verilator lint_off UNUSEDSIGNAL */
    input  table_req_t                     table_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [             31:0] table_wdata_hi,
    output logic                           table_req_ready,
    output logic                           table_rsp_valid,
    output table_rsp_t                     table_rsp,
    output logic       [             31:0] table_rdata_hi,
    // member lookups
    input  logic                           lookup_valid,
    input  logic       [  GROUP_WIDTH-1:0] lookup_group,
    output logic                           lookup_ready,
    output logic                           lookup_rsp_valid,
    output logic       [ MASK_WIDTH-1:0]   lookup_mask,
    output logic                           init_done
);

  localparam int ADDR_WIDTH = $clog2(GROUPS);
  localparam int WAIT_WIDTH = 3;

  if (MASK_WIDTH != 64 || GROUPS > (1 << GROUP_WIDTH)) begin : gen_size_check
    $error("ats_pe_group_table: the member mask is two 32-bit table words");
  end

  logic sweep_active_q;
  logic [ADDR_WIDTH-1:0] sweep_addr_q;
  logic [WAIT_WIDTH-1:0] table_wait_q;
  logic table_turn;
  logic table_take;
  logic lookup_take;
  logic table_read_q;
  logic lookup_read_q;

  logic ram_en;
  logic ram_we;
  logic [ADDR_WIDTH-1:0] ram_addr;
  logic [MASK_WIDTH-1:0] ram_wdata;
  logic [MASK_WIDTH-1:0] ram_rdata;

  // Lookups go first. A table request that has waited the whole wait count
  // takes the next cycle, so that it completes well within the CSR block's
  // time limit while lookups come every cycle.
  assign table_turn = (table_wait_q == '1);
  assign lookup_ready = !sweep_active_q && !(table_req_valid && table_turn);
  assign lookup_take = lookup_valid && lookup_ready;
  assign table_req_ready = !sweep_active_q && !lookup_take;
  assign table_take = table_req_valid && table_req_ready;

  // Zero every entry after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_addr_q   <= '0;
    end else begin
      if (sweep_active_q) begin
        sweep_addr_q <= sweep_addr_q + 1'b1;
        if (sweep_addr_q == ADDR_WIDTH'(GROUPS - 1)) sweep_active_q <= 1'b0;
      end
    end
  end

  assign init_done = !sweep_active_q;

  // Count how long a table request has waited
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wait_q <= '0;
    end else begin
      if (table_take) begin
        table_wait_q <= '0;
      end else if (table_req_valid && !sweep_active_q && !table_turn) begin
        table_wait_q <= table_wait_q + 1'b1;
      end
    end
  end

  // One access per cycle
  always_comb begin
    ram_en = sweep_active_q || lookup_take || table_take;
    ram_we = sweep_active_q || (table_take && table_req.write);
    ram_addr = sweep_active_q ? sweep_addr_q :
        lookup_take ? lookup_group[ADDR_WIDTH-1:0] : table_req.index[ADDR_WIDTH-1:0];
    ram_wdata = sweep_active_q ? '0 : {table_wdata_hi, table_req.wdata};
  end

  ats_ram_1rw #(
      .DATA_WIDTH(MASK_WIDTH),
      .DEPTH     (GROUPS)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Responses one cycle after the access; a write answers with the data written
  logic [MASK_WIDTH-1:0] write_data_q;
  logic table_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_read_q  <= 1'b0;
      table_write_q <= 1'b0;
      lookup_read_q <= 1'b0;
      write_data_q  <= '0;
    end else begin
      if (table_take || table_read_q || table_write_q) begin
        table_read_q  <= table_take && !table_req.write;
        table_write_q <= table_take && table_req.write;
      end
      if (lookup_take || lookup_read_q) lookup_read_q <= lookup_take;
      if (table_take && table_req.write) write_data_q <= ram_wdata;
    end
  end

  assign table_rsp_valid = table_read_q || table_write_q;
  assign table_rsp.rdata = table_write_q ? write_data_q[31:0] : ram_rdata[31:0];
  assign table_rdata_hi = table_write_q ? write_data_q[63:32] : ram_rdata[63:32];
  assign lookup_rsp_valid = lookup_read_q;
  assign lookup_mask = ram_rdata;

endmodule
