// One-port RAM tiled from ASAP7 macros

module ats_ram_1rw_asap7 #(
    parameter int DATA_WIDTH = 256,
    parameter int DEPTH = 256,
    parameter int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [DATA_WIDTH-1:0] wdata,
    output logic [DATA_WIDTH-1:0] rdata
);

  // Macro choice
  localparam int KIND_256X256 = 0;
  localparam int KIND_64X256 = 1;
  localparam int KIND_2048X39 = 2;
  localparam int KIND_128X64 = 3;
  localparam int KIND_256X32 = 4;

  function automatic int macro_kind(int width, int depth);
    if (width > 64) return (depth > 64) ? KIND_256X256 : KIND_64X256;
    if (depth >= 1024) return KIND_2048X39;
    if (width > 32) return KIND_128X64;
    return KIND_256X32;
  endfunction

  localparam int KIND = macro_kind(DATA_WIDTH, DEPTH);
  localparam int MACRO_WIDTH = (KIND == KIND_256X256 || KIND == KIND_64X256) ? 256 :
      (KIND == KIND_2048X39) ? 39 : (KIND == KIND_128X64) ? 64 : 32;
  localparam int MACRO_DEPTH = (KIND == KIND_256X256 || KIND == KIND_256X32) ? 256 :
      (KIND == KIND_64X256) ? 64 : (KIND == KIND_2048X39) ? 2048 : 128;
  localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);

  // Tiling
  localparam int COLUMNS = (DATA_WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int FULL_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;

  logic [FULL_ADDR_WIDTH-1:0] addr_full;
  logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
  logic [ROW_WIDTH-1:0] addr_row;
  logic [PADDED_WIDTH-1:0] wdata_padded;
  // Pad bits of the last column are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_WIDTH-1:0] row_rdata[ROWS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DATA_WIDTH-1:0] macro_rdata;
  logic read_now;
  logic read_valid_q;
  logic [DATA_WIDTH-1:0] hold_q;

  // Split the address
  assign addr_full = FULL_ADDR_WIDTH'(addr);
  assign macro_addr = addr_full[MACRO_ADDR_WIDTH-1:0];
  assign addr_row = addr_full[MACRO_ADDR_WIDTH+:ROW_WIDTH];
  assign wdata_padded = PADDED_WIDTH'(wdata);
  assign read_now = en && !we;

  // Macro array
  for (genvar row = 0; row < ROWS; row++) begin : gen_row
    logic row_ce;
    assign row_ce = en && (addr_row == ROW_WIDTH'(row));

    for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
      logic [MACRO_WIDTH-1:0] tile_wd;
      logic [MACRO_WIDTH-1:0] tile_rd;
      assign tile_wd = wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd;

      if (KIND == KIND_256X256) begin : gen_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (tile_wd),
            .rd_out (tile_rd)
        );
      end else if (KIND == KIND_64X256) begin : gen_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (tile_wd),
            .rd_out (tile_rd)
        );
      end else if (KIND == KIND_2048X39) begin : gen_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (tile_wd),
            .rd_out (tile_rd)
        );
      end else if (KIND == KIND_128X64) begin : gen_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (tile_wd),
            .rd_out (tile_rd)
        );
      end else begin : gen_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (tile_wd),
            .rd_out (tile_rd)
        );
      end
    end
  end

  // Track reads
  always_ff @(posedge clk) begin
    if (read_now || read_valid_q) read_valid_q <= read_now;
  end

  // Select the row read last
  if (ROWS > 1) begin : gen_row_mux
    logic [ROW_WIDTH-1:0] read_row_q;

    always_ff @(posedge clk) begin
      if (read_now) read_row_q <= addr_row;
    end

    always_comb begin
      macro_rdata = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (read_row_q == ROW_WIDTH'(row)) macro_rdata = row_rdata[row][DATA_WIDTH-1:0];
      end
    end
  end else begin : gen_one_row
    assign macro_rdata = row_rdata[0][DATA_WIDTH-1:0];
  end

  // Hold the last read, because the macro output is not kept across idle cycles
  always_ff @(posedge clk) begin
    if (read_valid_q) hold_q <= macro_rdata;
  end

  assign rdata = read_valid_q ? macro_rdata : hold_q;

endmodule
