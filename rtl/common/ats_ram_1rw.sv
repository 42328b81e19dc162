// One-port RAM wrapper

module ats_ram_1rw #(
    parameter int DATA_WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int ADDR_WIDTH = $clog2(DEPTH),
`ifdef ATS_ASAP7_MACROS
    parameter bit USE_MACROS = 1'b1
`else
    parameter bit USE_MACROS = 1'b0
`endif
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [DATA_WIDTH-1:0] wdata,
    output logic [DATA_WIDTH-1:0] rdata
);

  localparam int MACRO_MIN_BITS = 4097;

  if (DEPTH < 2) begin : gen_depth_check
    $error("ats_ram_1rw needs DEPTH >= 2");
  end

  if (USE_MACROS && DATA_WIDTH * DEPTH >= MACRO_MIN_BITS) begin : gen_macro
    ats_ram_1rw_asap7 #(
        .DATA_WIDTH(DATA_WIDTH),
        .DEPTH     (DEPTH),
        .ADDR_WIDTH(ADDR_WIDTH)
    ) u_asap7 (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : gen_flops
    logic [DATA_WIDTH-1:0] mem_q[DEPTH];
    logic [DATA_WIDTH-1:0] rdata_q;
    logic [DATA_WIDTH-1:0] read_word;

    // Write port
    always_ff @(posedge clk) begin
      if (en && we) mem_q[addr] <= wdata;
    end

    // Read port. The loop leaves no entry past the end for depths that are
    // not a power of two.
    always_comb begin
      read_word = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (addr == ADDR_WIDTH'(i)) read_word = mem_q[i];
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) rdata_q <= read_word;
    end

    assign rdata = rdata_q;
  end

endmodule
