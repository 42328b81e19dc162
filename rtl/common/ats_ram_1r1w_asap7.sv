// One-read one-write RAM tiled from ASAP7 register files

module ats_ram_1r1w_asap7 #(
    parameter int DATA_WIDTH = 64,
    parameter int DEPTH = 128,
    parameter int ADDR_WIDTH = $clog2(DEPTH),
    parameter bit HOLD_READ = 1'b1
) (
    input  logic                  clk,
    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    output logic [DATA_WIDTH-1:0] rd_data,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] wr_addr,
    input  logic [DATA_WIDTH-1:0] wr_data
);

  // Macro choice
  localparam int KIND_32X46 = 0;
  localparam int KIND_64X64 = 1;
  localparam int KIND_128X64 = 2;

  function automatic int macro_kind(int depth);
    if (depth <= 32) return KIND_32X46;
    if (depth <= 64) return KIND_64X64;
    return KIND_128X64;
  endfunction

  localparam int KIND = macro_kind(DEPTH);
  localparam int MACRO_WIDTH = (KIND == KIND_32X46) ? 46 : 64;
  localparam int MACRO_DEPTH = (KIND == KIND_32X46) ? 32 : (KIND == KIND_64X64) ? 64 : 128;
  localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);

  // Tiling
  localparam int COLUMNS = (DATA_WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int FULL_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;

  logic [FULL_ADDR_WIDTH-1:0] rd_addr_full;
  logic [FULL_ADDR_WIDTH-1:0] wr_addr_full;
  logic [MACRO_ADDR_WIDTH-1:0] rd_macro_addr;
  logic [MACRO_ADDR_WIDTH-1:0] wr_macro_addr;
  logic [ROW_WIDTH-1:0] rd_row;
  logic [ROW_WIDTH-1:0] wr_row;
  logic [PADDED_WIDTH-1:0] wr_data_padded;
  // Pad bits of the last column are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_WIDTH-1:0] row_rdata[ROWS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DATA_WIDTH-1:0] macro_rdata;

  // Split the addresses
  assign rd_addr_full = FULL_ADDR_WIDTH'(rd_addr);
  assign wr_addr_full = FULL_ADDR_WIDTH'(wr_addr);
  assign rd_macro_addr = rd_addr_full[MACRO_ADDR_WIDTH-1:0];
  assign wr_macro_addr = wr_addr_full[MACRO_ADDR_WIDTH-1:0];
  assign rd_row = rd_addr_full[MACRO_ADDR_WIDTH+:ROW_WIDTH];
  assign wr_row = wr_addr_full[MACRO_ADDR_WIDTH+:ROW_WIDTH];
  assign wr_data_padded = PADDED_WIDTH'(wr_data);

  // Macro array
  for (genvar row = 0; row < ROWS; row++) begin : gen_row
    logic row_ren;
    logic row_wen;
    assign row_ren = rd_en && (rd_row == ROW_WIDTH'(row));
    assign row_wen = wr_en && (wr_row == ROW_WIDTH'(row));

    for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
      logic [MACRO_WIDTH-1:0] tile_wd;
      logic [MACRO_WIDTH-1:0] tile_rd;
      assign tile_wd = wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd;

      if (KIND == KIND_32X46) begin : gen_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (row_ren),
            .raddr_in (rd_macro_addr),
            .rdata_out(tile_rd),
            .wclk     (clk),
            .wen_in   (row_wen),
            .waddr_in (wr_macro_addr),
            .wdata_in (tile_wd),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end else if (KIND == KIND_64X64) begin : gen_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_ren),
            .raddr_in (rd_macro_addr),
            .rdata_out(tile_rd),
            .wclk     (clk),
            .wen_in   (row_wen),
            .waddr_in (wr_macro_addr),
            .wdata_in (tile_wd),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end else begin : gen_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_ren),
            .raddr_in (rd_macro_addr),
            .rdata_out(tile_rd),
            .wclk     (clk),
            .wen_in   (row_wen),
            .waddr_in (wr_macro_addr),
            .wdata_in (tile_wd),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end
  end

  // A RAM whose word is used only in the cycle after its read drops the
  // hold, so the data pins see only a one-hot row select from flops
  if (HOLD_READ) begin : gen_hold
    logic read_valid_q;
    logic [DATA_WIDTH-1:0] hold_q;

    // Track reads
    always_ff @(posedge clk) begin
      if (rd_en || read_valid_q) read_valid_q <= rd_en;
    end

    // Select the row read last
    if (ROWS > 1) begin : gen_row_mux
      logic [ROW_WIDTH-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (rd_en) read_row_q <= rd_row;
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

    assign rd_data = read_valid_q ? macro_rdata : hold_q;
  end else begin : gen_direct
    if (ROWS > 1) begin : gen_row_mux
      logic [ROWS-1:0] read_rows_q;

      // Keep the row read last one-hot
      always_ff @(posedge clk) begin
        if (rd_en) read_rows_q <= ROWS'(1) << rd_row;
      end

      always_comb begin
        macro_rdata = '0;
        for (int row = 0; row < ROWS; row++) begin
          macro_rdata = macro_rdata |
              ({DATA_WIDTH{read_rows_q[row]}} & row_rdata[row][DATA_WIDTH-1:0]);
        end
      end
    end else begin : gen_one_row
      assign macro_rdata = row_rdata[0][DATA_WIDTH-1:0];
    end

    assign rd_data = macro_rdata;
  end

endmodule
