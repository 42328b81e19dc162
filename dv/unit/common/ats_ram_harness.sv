// RAM wrapper test harness

module ats_ram_harness
  import ats_common_tb_pkg::*;
#(
    parameter bit TWO_PORT = 1'b0,
    parameter bit HOLD_READ = 1'b1,
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int CYCLES = 3000,
    parameter int SEED_OFFSET = 0,
    parameter string NAME = "ram"
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors,
    output int   reads
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);

  // Both port sets are driven, and each build uses one
  /* verilator lint_off UNUSEDSIGNAL */
  logic en;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WIDTH-1:0] flop_rdata;
  logic [WIDTH-1:0] macro_rdata;

  // The same traffic into both branches
  if (TWO_PORT) begin : gen_1r1w
    ats_ram_1r1w #(
        .DATA_WIDTH(WIDTH),
        .DEPTH     (DEPTH),
        .USE_MACROS(1'b0)
    ) u_flops (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(flop_rdata),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

    ats_ram_1r1w #(
        .DATA_WIDTH(WIDTH),
        .DEPTH     (DEPTH),
        .HOLD_READ (HOLD_READ),
        .USE_MACROS(1'b1)
    ) u_macros (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(macro_rdata),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end else begin : gen_1rw
    ats_ram_1rw #(
        .DATA_WIDTH(WIDTH),
        .DEPTH     (DEPTH),
        .USE_MACROS(1'b0)
    ) u_flops (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(flop_rdata)
    );

    ats_ram_1rw #(
        .DATA_WIDTH(WIDTH),
        .DEPTH     (DEPTH),
        .USE_MACROS(1'b1)
    ) u_macros (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(macro_rdata)
    );
  end

  // Reference contents and the value a read should return
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit read_last;
  tb_random rng;

  task automatic fail(string message);
    $error("%s: %s", NAME, message);
    errors++;
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    logic [255:0] bits;
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 256) begin
      bits = rng.bits256();
      for (int b = 0; b < 256 && i + b < WIDTH; b++) word[i+b] = bits[b];
    end
    return word;
  endfunction

  // Compare both outputs with the reference after every edge. A macro
  // branch without the hold is checked only in the cycle after a read.
  task automatic check_outputs();
    if (!expected_known) return;
    if (flop_rdata !== expected)
      fail($sformatf("flop branch read %h, expected %h", flop_rdata, expected));
    if ((HOLD_READ || read_last) && macro_rdata !== expected)
      fail($sformatf("macro branch read %h, expected %h", macro_rdata, expected));
  endtask

  // One cycle of traffic
  task automatic cycle(bit do_read, bit do_write, int read_address, int write_address,
                       logic [WIDTH-1:0] data);
    logic [WIDTH-1:0] read_value;
    if (!TWO_PORT && do_read && do_write) do_read = 0;
    en = do_read || do_write;
    we = do_write;
    addr = ADDR_WIDTH'(do_write ? write_address : read_address);
    wdata = data;
    rd_en = do_read;
    rd_addr = ADDR_WIDTH'(read_address);
    wr_en = do_write;
    wr_addr = ADDR_WIDTH'(write_address);
    wr_data = data;
    read_value = model[read_address];
    @(negedge clk);
    if (do_write) model[write_address] = data;
    read_last = do_read;
    if (do_read) begin
      expected = read_value;
      expected_known = 1;
      reads++;
    end
    check_outputs();
  endtask

  initial begin
    int last_write;
    errors = 0;
    reads = 0;
    done = 0;
    expected_known = 0;
    read_last = 0;
    last_write = 0;
    en = 0;
    we = 0;
    rd_en = 0;
    wr_en = 0;
    addr = '0;
    rd_addr = '0;
    wr_addr = '0;
    wdata = '0;
    wr_data = '0;
    rng = new(plusarg_seed(1) + SEED_OFFSET);
    wait (start === 1'b1);
    @(negedge clk);

    // Initialization sweep
    $display("%s: writing %0d words", NAME, DEPTH);
    for (int a = 0; a < DEPTH; a++) cycle(0, 1, 0, a, random_word());

    // Random traffic, with reads of the word written the cycle before
    $display("%s: random traffic", NAME);
    for (int n = 0; n < CYCLES; n++) begin
      bit do_read;
      bit do_write;
      int read_address;
      int write_address;
      do_read = rng.chance(60);
      do_write = rng.chance(50);
      read_address = int'(rng.range(0, DEPTH - 1));
      write_address = int'(rng.range(0, DEPTH - 1));
      if (rng.chance(20)) read_address = last_write;
      // A same-address read and write is a usage error that the checker flags
      if (TWO_PORT && do_read && do_write && read_address == write_address)
        read_address = (read_address + 1) % DEPTH;
      cycle(do_read, do_write, read_address, write_address, random_word());
      if (do_write && (TWO_PORT || !do_read)) last_write = write_address;
    end

    // Idle cycles hold the last read
    repeat (5) cycle(0, 0, 0, 0, '0);

    $display("%s: %0d reads checked, %0d errors", NAME, reads, errors);
    done = 1;
  end

endmodule
