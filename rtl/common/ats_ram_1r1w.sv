// One-read one-write RAM wrapper

module ats_ram_1r1w #(
    parameter int DATA_WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int ADDR_WIDTH = $clog2(DEPTH),
    // Zero when the word is used only in the cycle after its read
    parameter bit HOLD_READ = 1'b1,
`ifdef ATS_ASAP7_MACROS
    parameter bit USE_MACROS = 1'b1
`else
    parameter bit USE_MACROS = 1'b0
`endif
) (
    input  logic                  clk,
    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    output logic [DATA_WIDTH-1:0] rd_data,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] wr_addr,
    input  logic [DATA_WIDTH-1:0] wr_data
);

  localparam int MACRO_MIN_BITS = 4097;

  if (DEPTH < 2) begin : gen_depth_check
    $error("ats_ram_1r1w needs DEPTH >= 2");
  end

  if (USE_MACROS && DATA_WIDTH * DEPTH >= MACRO_MIN_BITS) begin : gen_macro
    ats_ram_1r1w_asap7 #(
        .DATA_WIDTH(DATA_WIDTH),
        .DEPTH     (DEPTH),
        .ADDR_WIDTH(ADDR_WIDTH),
        .HOLD_READ (HOLD_READ)
    ) u_asap7 (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end else begin : gen_flops
    logic [DATA_WIDTH-1:0] mem_q[DEPTH];
    logic [DATA_WIDTH-1:0] rd_data_q;
    logic [DATA_WIDTH-1:0] read_word;

    // Write port
    always_ff @(posedge clk) begin
      if (wr_en) mem_q[wr_addr] <= wr_data;
    end

    // Read port, old data on a same-address write. An address past the end
    // of a depth that is not a power of two reads zero, to avoid an unknown
    // word in simulation.
    if (DEPTH == 2 ** ADDR_WIDTH) begin : gen_full_read
      assign read_word = mem_q[rd_addr];
    end else begin : gen_part_read
      assign read_word = rd_addr < ADDR_WIDTH'(DEPTH) ? mem_q[rd_addr] : '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data_q <= read_word;
    end

    assign rd_data = rd_data_q;
  end

endmodule
