// Banked cell table with registered ports

module ats_fi_voq_bm_table #(
    parameter int DATA_WIDTH = 16,
    parameter int DEPTH = 1024,
    parameter int BANK_DEPTH = 2048,
    parameter int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] wr_addr,
    input  logic [DATA_WIDTH-1:0] wr_data,
    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    output logic [DATA_WIDTH-1:0] rd_data
);

  // A request is registered in the bank it names, so every macro pin is
  // driven from a register of its own bank, and the bank acts a cycle later.
  // Every bank takes the read address, and only the bank named marks a read.
  // Read data leaves two cycles after the request. A read that meets the
  // bank's write of the same word reads nothing, and the caller forwards.
  localparam int BANKS = (DEPTH > BANK_DEPTH) ? DEPTH / BANK_DEPTH : 1;
  localparam int WORDS = DEPTH / BANKS;
  localparam int BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int INDEX_WIDTH = $clog2(WORDS);

  if (BANKS * WORDS != DEPTH || (1 << INDEX_WIDTH) != WORDS) begin : gen_depth_check
    $error("ats_fi_voq_bm_table needs a power-of-two DEPTH and BANK_DEPTH");
  end

  logic [BANK_BITS-1:0] wr_bank;
  logic [BANK_BITS-1:0] rd_bank;
  logic [BANK_BITS-1:0] rd_bank_q;
  logic [BANK_BITS-1:0] data_bank_q;
  logic rd_valid_q;
  logic [DATA_WIDTH-1:0] bank_rdata[BANKS];

  // Split the addresses
  if (BANKS > 1) begin : gen_banked
    assign wr_bank = wr_addr[ADDR_WIDTH-1-:BANK_BITS];
    assign rd_bank = rd_addr[ADDR_WIDTH-1-:BANK_BITS];
  end else begin : gen_single
    assign wr_bank = '0;
    assign rd_bank = '0;
  end

  // Track the bank of each read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) rd_bank_q <= rd_bank;
    if (rd_valid_q) data_bank_q <= rd_bank_q;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic write_q;
    logic [INDEX_WIDTH-1:0] write_index_q;
    logic [DATA_WIDTH-1:0] write_data_q;
    logic read_q;
    (* keep *) logic [INDEX_WIDTH-1:0] read_index_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q <= 1'b0;
        read_q  <= 1'b0;
      end else begin
        write_q <= wr_en && wr_bank == BANK_BITS'(bank);
        read_q  <= rd_en && rd_bank == BANK_BITS'(bank);
      end
    end

    always_ff @(posedge clk) begin
      if (wr_en && wr_bank == BANK_BITS'(bank)) begin
        write_index_q <= wr_addr[INDEX_WIDTH-1:0];
        write_data_q  <= wr_data;
      end
    end

    // Load the read index in every cycle, because the late address would
    // otherwise pass the bank decode of the enable. The copies of the banks
    // are equal, so they are kept apart in synthesis.
    always_ff @(posedge clk) begin
      read_index_q <= rd_addr[INDEX_WIDTH-1:0];
    end

    ats_ram_1r1w #(
        .DATA_WIDTH(DATA_WIDTH),
        .DEPTH     (WORDS)
    ) u_ram (
        .clk    (clk),
        .rd_en  (read_q && !(write_q && write_index_q == read_index_q)),
        .rd_addr(read_index_q),
        .rd_data(bank_rdata[bank]),
        .wr_en  (write_q),
        .wr_addr(write_index_q),
        .wr_data(write_data_q)
    );
  end

  assign rd_data = bank_rdata[data_bank_q];

endmodule
