// RAM FIFO with output prefetch

module ats_fifo_ram #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 128,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1),
    parameter int BANKS = 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [      WIDTH-1:0] in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [      WIDTH-1:0] out_data,
    output logic [COUNT_WIDTH-1:0] count
);

  // Three prefetch entries cover the read in flight without looking at
  // out_ready, so the RAM read enable has no path from the consumer.
  localparam int PREFETCH_DEPTH = 3;
  localparam int PREFETCH_COUNT_WIDTH = $clog2(PREFETCH_DEPTH + 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [COUNT_WIDTH-1:0] ram_count_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic read_pending_q;
  logic [WIDTH-1:0] ram_rd_data;
  logic [PREFETCH_COUNT_WIDTH-1:0] prefetch_count;
  // The read credit keeps the prefetch from overflowing, so its ready is
  // only watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic prefetch_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic push;
  logic pop;
  logic ram_read;

  if (DEPTH < 2) begin : gen_depth_check
    $error("ats_fifo_ram needs DEPTH >= 2");
  end
  if (BANKS < 1 || DEPTH % BANKS != 0 || DEPTH / BANKS < 2) begin : gen_bank_check
    $error("ats_fifo_ram needs BANKS that divide DEPTH into banks of two words or more");
  end

  // Handshakes
  assign in_ready = (count_q != FULL_COUNT);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Read when the prefetch has room for everything in flight
  assign ram_read = (ram_count_q != '0) &&
      ((prefetch_count + PREFETCH_COUNT_WIDTH'(read_pending_q)) < PREFETCH_COUNT_WIDTH'(PREFETCH_DEPTH));

  // Storage
  if (BANKS == 1) begin : gen_one_bank
    localparam int ADDR_WIDTH = $clog2(DEPTH);
    localparam logic [ADDR_WIDTH-1:0] LAST_ADDR = ADDR_WIDTH'(DEPTH - 1);

    logic [ADDR_WIDTH-1:0] wr_addr_q;
    logic [ADDR_WIDTH-1:0] rd_addr_q;

    ats_ram_1r1w #(
        .DATA_WIDTH(WIDTH),
        .DEPTH     (DEPTH)
    ) u_ram (
        .clk    (clk),
        .rd_en  (ram_read),
        .rd_addr(rd_addr_q),
        .rd_data(ram_rd_data),
        .wr_en  (push),
        .wr_addr(wr_addr_q),
        .wr_data(in_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_addr_q <= '0;
        rd_addr_q <= '0;
      end else begin
        if (push) wr_addr_q <= (wr_addr_q == LAST_ADDR) ? '0 : wr_addr_q + 1'b1;
        if (ram_read) rd_addr_q <= (rd_addr_q == LAST_ADDR) ? '0 : rd_addr_q + 1'b1;
      end
    end
  end else begin : gen_banks
    // Words go to the banks in turn, and each bank keeps pointers of its own,
    // so that no address register drives the macros of more than one bank
    localparam int BANK_BITS = $clog2(BANKS);
    localparam int BANK_DEPTH = DEPTH / BANKS;
    localparam int BANK_ADDR_WIDTH = $clog2(BANK_DEPTH);
    localparam logic [BANK_BITS-1:0] LAST_BANK = BANK_BITS'(BANKS - 1);
    localparam logic [BANK_ADDR_WIDTH-1:0] LAST_BANK_ADDR = BANK_ADDR_WIDTH'(BANK_DEPTH - 1);

    logic [BANK_BITS-1:0] wr_bank_q;
    logic [BANK_BITS-1:0] rd_bank_q;
    logic [BANK_BITS-1:0] data_bank_q;
    logic [WIDTH-1:0] bank_rd_data[BANKS];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_bank_q <= '0;
        rd_bank_q <= '0;
      end else begin
        if (push) wr_bank_q <= (wr_bank_q == LAST_BANK) ? '0 : wr_bank_q + 1'b1;
        if (ram_read) rd_bank_q <= (rd_bank_q == LAST_BANK) ? '0 : rd_bank_q + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_read) data_bank_q <= rd_bank_q;
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
      logic bank_push;
      logic bank_read;
      logic [BANK_ADDR_WIDTH-1:0] wr_addr_q;
      logic [BANK_ADDR_WIDTH-1:0] rd_addr_q;

      assign bank_push = push && wr_bank_q == BANK_BITS'(bank);
      assign bank_read = ram_read && rd_bank_q == BANK_BITS'(bank);

      ats_ram_1r1w #(
          .DATA_WIDTH(WIDTH),
          .DEPTH     (BANK_DEPTH)
      ) u_ram (
          .clk    (clk),
          .rd_en  (bank_read),
          .rd_addr(rd_addr_q),
          .rd_data(bank_rd_data[bank]),
          .wr_en  (bank_push),
          .wr_addr(wr_addr_q),
          .wr_data(in_data)
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_addr_q <= '0;
          rd_addr_q <= '0;
        end else begin
          if (bank_push) wr_addr_q <= (wr_addr_q == LAST_BANK_ADDR) ? '0 : wr_addr_q + 1'b1;
          if (bank_read) rd_addr_q <= (rd_addr_q == LAST_BANK_ADDR) ? '0 : rd_addr_q + 1'b1;
        end
      end
    end

    assign ram_rd_data = bank_rd_data[data_bank_q];
  end

  // Counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count_q    <= '0;
      count_q        <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (push != ram_read) ram_count_q <= push ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      if (push != pop) count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      if (ram_read || read_pending_q) read_pending_q <= ram_read;
    end
  end

  // Output prefetch
  ats_fifo_flop #(
      .WIDTH(WIDTH),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending_q),
      .in_ready (prefetch_in_ready),
      .in_data  (ram_rd_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (prefetch_count)
  );

  assign count = count_q;

endmodule
