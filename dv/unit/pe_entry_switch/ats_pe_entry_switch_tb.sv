// PE control entry switch testbench

// The model updates its queues in order inside one clocked process
/* verilator lint_off BLKSEQ */
module ats_pe_entry_switch_tb;
  import ats_pkg::*;
  import ats_common_tb_pkg::*;

`ifdef ATS_PE_TB_LINKS
  localparam int NUM_LINKS = `ATS_PE_TB_LINKS;
`else
  localparam int NUM_LINKS = 64;
`endif
  localparam int MAX_CYCLES = 100000;
  localparam int UNROUTED = NUM_LINKS / 2;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  logic [NUM_LINKS-1:0] in_valid;
  ctrl_entry_t [NUM_LINKS-1:0] in_entry;
  pe_route_t [MAX_FI-1:0] route;
  logic [NUM_LINKS-1:0] up;
  logic [NUM_LINKS-1:0] out_valid;
  ctrl_entry_t [NUM_LINKS-1:0] out_entry;
  logic [NUM_LINKS-1:0] out_ready;
  logic [NUM_LINKS-1:0] route_drop;
  logic [NUM_LINKS-1:0] overflow_drop;
  logic [NUM_LINKS-1:0] queue_drop;

  tb_random rng;
  int errors;
  longint cycle;
  bit traffic_on;
  int entry_percent;
  int ready_percent;
  int hot_output;
  ctrl_entry_t expect_q[NUM_LINKS][NUM_LINKS][$];
  int sent;
  int unrouted_sent;
  int received;
  int skipped;
  int drops;
  int route_drops;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ats_pe_entry_switch #(
      .NUM_LINKS(NUM_LINKS)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .link_switch_entry_valid(in_valid),
      .link_switch_entry      (in_entry),
      .route_switch_table     (route),
      .link_switch_up         (up),
      .switch_link_entry_valid(out_valid),
      .switch_link_entry      (out_entry),
      .link_switch_entry_ready(out_ready),
      .switch_route_drop      (route_drop),
      .switch_overflow_drop   (overflow_drop),
      .switch_queue_drop      (queue_drop)
  );

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic int outstanding();
    int total;
    total = 0;
    for (int src = 0; src < NUM_LINKS; src++) begin
      for (int dst = 0; dst < NUM_LINKS; dst++) total += expect_q[src][dst].size();
    end
    return total;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid  <= '0;
      out_ready <= '0;
    end else begin
      cycle++;
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (route_drop[link]) route_drops++;
        if (overflow_drop[link]) drops++;
        if (queue_drop[link]) drops++;

        // Entries leaving toward link: match the head of their pair, skipping dropped ones
        if (out_valid[link] && out_ready[link]) begin
          addr_entry_t body;
          int src;
          bit found;
          body = addr_entry_t'(out_entry[link].body);
          src  = int'(body.src_fi);
          if (int'(body.dst_fi) != link) begin
            fail($sformatf("output %0d: entry for FI %0d", link, body.dst_fi));
          end else begin
            found = 1'b0;
            while (expect_q[src][link].size() != 0) begin
              ctrl_entry_t expected;
              expected = expect_q[src][link].pop_front();
              if (expected == out_entry[link]) begin
                found = 1'b1;
                break;
              end
              skipped++;
            end
            if (!found)
              fail($sformatf("output %0d: entry from %0d out of order or unknown", link, src));
            received++;
          end
        end

        // New entries: one per input per cycle at most
        in_valid[link] <= 1'b0;
        if (traffic_on && rng.chance(entry_percent)) begin
          addr_entry_t body;
          ctrl_entry_t entry;
          int dst;
          dst = (hot_output >= 0) ? hot_output : int'(rng.range(0, NUM_LINKS - 1));
          body.dst_fi = FI_ID_WIDTH'(dst);
          body.src_fi = FI_ID_WIDTH'(link);
          body.traffic_class = CLASS_WIDTH'(rng.next());
          body.flags = 3'(rng.next());
          body.payload = {2'(rng.next()), 32'(rng.next())};
          entry.entry_type = ENTRY_GRANT;
          entry.body = body;
          in_valid[link] <= 1'b1;
          in_entry[link] <= entry;
          if (route[dst].valid && up[dst]) begin
            expect_q[link][dst].push_back(entry);
            sent++;
          end else begin
            unrouted_sent++;
          end
        end
        out_ready[link] <= rng.chance(ready_percent);
      end
    end
  end

  initial begin
    #1;
    wait (cycle >= longint'(MAX_CYCLES));
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain(string name);
    int waited;
    traffic_on = 1'b0;
    ready_percent = 100;
    waited = 0;
    while (outstanding() != skipped_pending() && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    run(20);
    $display(
        "[%0d] %s: %0d sent, %0d received, %0d dropped (%0d reported), %0d unrouted (%0d reported)",
        cycle, name, sent, received, skipped + outstanding(), drops, unrouted_sent, route_drops);
    if (received + skipped + outstanding() != sent)
      fail($sformatf("%s: entries unaccounted", name));
    if (skipped + outstanding() != drops) begin
      fail($sformatf(
           "%s: %0d entries missing, %0d drops reported", name, skipped + outstanding(), drops));
    end
    if (route_drops != unrouted_sent) fail($sformatf("%s: route drops miscounted", name));
  endtask

  // Entries that were dropped stay in the model until a later entry passes them
  function automatic int skipped_pending();
    return drops - skipped;
  endfunction

  initial begin
    rng = new(plusarg_seed(9));
    errors = 0;
    cycle = 0;
    sent = 0;
    unrouted_sent = 0;
    received = 0;
    skipped = 0;
    drops = 0;
    route_drops = 0;
    traffic_on = 1'b0;
    hot_output = -1;
    in_entry = '0;
    route = '0;
    for (int fi = 0; fi < NUM_LINKS; fi++)
    route[fi] = '{valid: (fi != UNROUTED), out_link: LINK_ID_WIDTH'(fi)};
    up = '1;
    rst_n = 1'b0;
    $display("ats_pe_entry_switch_tb: %0d links", NUM_LINKS);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Light load from every input, no drop expected
    entry_percent = 10;
    ready_percent = 90;
    traffic_on = 1'b1;
    run(3000);
    drain("light");
    if (drops != 0) fail("light: entries dropped");

    // Every input to one output: the queues overflow and count it
    hot_output = 3;
    entry_percent = 40;
    ready_percent = 50;
    traffic_on = 1'b1;
    run(2000);
    drain("hot");
    if (drops == 0) fail("hot: no overflow seen");
    hot_output = -1;

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on BLKSEQ */
