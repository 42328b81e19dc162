// APB register block model for the master self-test

module ats_fabric_apb_model #(
    parameter int INIT_CYCLES = 40,
    parameter int BUSY_CYCLES = 12
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  logic [31:0] ctrl_q;
  logic [31:0] node_id_q;
  logic [31:0] err_status_q;
  logic [31:0] err_enable_q;
  logic [31:0] tbl_addr_q;
  logic [31:0] tbl_wdata0_q;
  logic [31:0] tbl_wdata1_q;
  logic [31:0] tbl_rdata0_q;
  logic [31:0] tbl_rdata1_q;
  logic tbl_error_q;
  int busy_q;
  int init_q;
  logic [63:0] group_table[4096];
  logic [31:0] route_table[4];
  logic access;
  logic mapped;
  logic writable;
  logic [15:0] word_addr;

  assign access = psel && penable;
  assign pready = 1'b1;
  assign word_addr = {paddr[15:2], 2'b00};
  assign irq = (err_status_q & err_enable_q) != '0;

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b1;
    prdata   = '0;
    case (word_addr)
      16'h000: begin
        prdata   = 32'h4154_0101;
        writable = 1'b0;
      end
      16'h004: begin
        prdata   = 32'h0010_0404;
        writable = 1'b0;
      end
      16'h008: prdata = ctrl_q;
      16'h00C: begin
        prdata   = {31'h0, init_q == 0};
        writable = 1'b0;
      end
      16'h010: prdata = err_status_q;
      16'h014: prdata = err_enable_q;
      16'h020: prdata = node_id_q;
      16'h200: prdata = tbl_addr_q;
      16'h204: prdata = tbl_wdata0_q;
      16'h208: prdata = tbl_wdata1_q;
      16'h20C: prdata = '0;
      16'h210: begin
        prdata   = {30'h0, tbl_error_q, busy_q != 0};
        writable = 1'b0;
      end
      16'h214: begin
        prdata   = tbl_rdata0_q;
        writable = 1'b0;
      end
      16'h218: begin
        prdata   = tbl_rdata1_q;
        writable = 1'b0;
      end
      default: mapped = 1'b0;
    endcase
    pslverr = access && (!mapped || (pwrite && !writable));
    if (!mapped) prdata = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
      node_id_q <= '0;
      err_status_q <= '0;
      err_enable_q <= '0;
      tbl_addr_q <= '0;
      tbl_wdata0_q <= '0;
      tbl_wdata1_q <= '0;
      tbl_rdata0_q <= '0;
      tbl_rdata1_q <= '0;
      tbl_error_q <= 1'b0;
      busy_q <= 0;
      init_q <= INIT_CYCLES;
    end else begin
      if (init_q > 0) init_q <= init_q - 1;
      if (busy_q > 0) busy_q <= busy_q - 1;
      if (access && pwrite && mapped && writable) begin
        case (word_addr)
          16'h008: ctrl_q <= {31'h0, pwdata[0]};
          16'h010: err_status_q <= err_status_q & ~pwdata;
          16'h014: err_enable_q <= pwdata;
          16'h020: node_id_q <= {26'h0, pwdata[5:0]};
          16'h200: tbl_addr_q <= {12'h0, pwdata[19:0]};
          16'h204: tbl_wdata0_q <= pwdata;
          16'h208: tbl_wdata1_q <= pwdata;
          16'h20C: begin
            // Table command: refused while busy, initializing, or out of range
            if (busy_q != 0 || init_q != 0 || pwdata[1:0] == 2'b00 ||
                !((tbl_addr_q[19:16] == 4'd0 && tbl_addr_q[15:0] < 4) ||
                  (tbl_addr_q[19:16] == 4'd1 && tbl_addr_q[15:0] < 4096))) begin
              tbl_error_q <= 1'b1;
              err_status_q[6] <= 1'b1;
            end else begin
              tbl_error_q <= 1'b0;
              busy_q <= BUSY_CYCLES;
              if (pwdata[0]) begin
                if (tbl_addr_q[19:16] == 4'd1)
                  group_table[tbl_addr_q[11:0]] <= {tbl_wdata1_q, tbl_wdata0_q};
                else route_table[tbl_addr_q[1:0]] <= tbl_wdata0_q;
              end else if (tbl_addr_q[19:16] == 4'd1) begin
                tbl_rdata0_q <= group_table[tbl_addr_q[11:0]][31:0];
                tbl_rdata1_q <= group_table[tbl_addr_q[11:0]][63:32];
              end else begin
                tbl_rdata0_q <= route_table[tbl_addr_q[1:0]];
                tbl_rdata1_q <= '0;
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

endmodule
