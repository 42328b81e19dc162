// PE group table testbench

module ats_pe_group_table_tb;
  import ats_pkg::*;
  import ats_common_tb_pkg::*;

  localparam int ACCESS_LIMIT = 64;
  localparam int MAX_CYCLES = 200000;

  logic clk;
  logic rst_n;
  logic table_req_valid;
  table_req_t table_req;
  logic [31:0] table_wdata_hi;
  logic table_req_ready;
  logic table_rsp_valid;
  table_rsp_t table_rsp;
  logic [31:0] table_rdata_hi;
  logic lookup_valid;
  logic [GROUP_WIDTH-1:0] lookup_group;
  logic lookup_ready;
  logic lookup_rsp_valid;
  logic [63:0] lookup_mask;
  logic init_done;

  tb_random rng;
  int errors;
  longint cycle;
  logic [63:0] model[NUM_GROUPS];
  int lookup_percent;
  int lookups_checked;
  bit lookup_pending;
  logic [63:0] lookup_expect;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ats_pe_group_table dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_req_valid (table_req_valid),
      .table_req       (table_req),
      .table_wdata_hi  (table_wdata_hi),
      .table_req_ready (table_req_ready),
      .table_rsp_valid (table_rsp_valid),
      .table_rsp       (table_rsp),
      .table_rdata_hi  (table_rdata_hi),
      .lookup_valid    (lookup_valid),
      .lookup_group    (lookup_group),
      .lookup_ready    (lookup_ready),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_mask     (lookup_mask),
      .init_done       (init_done)
  );

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  // Lookup driver and checker: the answer is the entry as it stood when the lookup was taken
  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      lookup_pending = 1'b0;
    end else begin
      cycle++;
      if (lookup_pending) begin
        if (!lookup_rsp_valid) fail("lookup without an answer");
        else if (lookup_mask !== lookup_expect)
          fail($sformatf("lookup answered %h, expected %h", lookup_mask, lookup_expect));
        lookups_checked++;
        lookup_pending = 1'b0;
      end else if (lookup_rsp_valid) begin
        fail("answer without a lookup");
      end
      if (lookup_valid && lookup_ready) begin
        lookup_pending = 1'b1;
        lookup_expect = model[lookup_group];
      end
      if (!lookup_valid || lookup_ready) begin
        lookup_valid <= init_done && rng.chance(lookup_percent);
        lookup_group <= GROUP_WIDTH'(rng.range(0, NUM_GROUPS - 1));
      end
    end
  end

  // One table command; it must be taken and answered within the CSR block's limit
  task automatic access(bit write, int index, logic [63:0] wmask, output logic [63:0] rmask);
    int waited;
    @(negedge clk);
    table_req_valid = 1'b1;
    table_req = '{write: write, table_id: TABLE_GROUP, index: 16'(index), wdata: wmask[31:0]};
    table_wdata_hi = wmask[63:32];
    waited = 0;
    @(posedge clk);
    while (!table_req_ready) begin
      waited++;
      @(posedge clk);
    end
    if (write) model[index] = wmask;
    @(negedge clk);
    table_req_valid = 1'b0;
    while (!table_rsp_valid) begin
      waited++;
      @(negedge clk);
    end
    if (waited > ACCESS_LIMIT) fail($sformatf("table command took %0d cycles", waited));
    rmask = {table_rdata_hi, table_rsp.rdata};
  endtask

  task automatic random_accesses(int count);
    for (int step = 0; step < count; step++) begin
      int index;
      logic [63:0] rmask;
      logic [255:0] wide;
      index = rng.chance(20) ? int'(rng.range(0, 3)) : int'(rng.range(0, NUM_GROUPS - 1));
      wide = rng.bits256();
      if (rng.chance(50)) begin
        access(1'b1, index, wide[63:0], rmask);
        if (rmask != wide[63:0]) fail($sformatf("write of group %0d answered %h", index, rmask));
      end else begin
        access(1'b0, index, '0, rmask);
        if (rmask != model[index])
          fail($sformatf("group %0d reads %h, expected %h", index, rmask, model[index]));
      end
    end
  endtask

  initial begin
    #1;
    wait (cycle >= longint'(MAX_CYCLES));
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

  initial begin
    int sweep_cycles;
    rng = new(plusarg_seed(5));
    errors = 0;
    cycle = 0;
    lookups_checked = 0;
    lookup_percent = 0;
    table_req_valid = 1'b0;
    table_req = '0;
    table_wdata_hi = '0;
    for (int group = 0; group < NUM_GROUPS; group++) model[group] = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("ats_pe_group_table_tb: %0d groups", NUM_GROUPS);

    // Sweep after reset
    sweep_cycles = 0;
    while (!init_done) begin
      @(negedge clk);
      sweep_cycles++;
    end
    $display("[%0d] sweep done after %0d cycles", cycle, sweep_cycles);
    if (sweep_cycles > NUM_GROUPS + 4) fail("sweep too long");

    $display("[%0d] table commands alone", cycle);
    random_accesses(300);
    $display("[%0d] table commands with lookups in half the cycles", cycle);
    lookup_percent = 50;
    random_accesses(300);
    $display("[%0d] table commands with a lookup every cycle", cycle);
    lookup_percent = 100;
    random_accesses(300);
    lookup_percent = 0;
    run_idle(4);

    // Entries written before a reset read as zero after it
    $display("[%0d] reset", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    for (int group = 0; group < NUM_GROUPS; group++) model[group] = '0;
    while (!init_done) @(negedge clk);
    lookup_percent = 100;
    random_accesses(200);
    lookup_percent = 0;
    run_idle(4);

    $display("[%0d] %0d lookups checked", cycle, lookups_checked);
    if (lookups_checked < 1000) fail("too few lookups");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  task automatic run_idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

endmodule
