// PE top testbench

module tb_pe_top;
  import ats_pkg::*;
  import ats_fabric_pkg::*;
  import ats_pe_top_pkg::*;
  import ats_pe_top_env_pkg::*;
  import ats_pe_top_tests_pkg::*;

`ifdef ATS_PE_TOP_LINKS
  localparam int NUM_LINKS = `ATS_PE_TOP_LINKS;
`else
  localparam int NUM_LINKS = 4;
`endif
  localparam int PE_CELLS = 64 * NUM_LINKS;

  // Start the clock low from its declaration. An assignment in an initial
  // block is an edge from X in a four-state simulator, which counted one
  // cycle more there than in Verilator and shifted every FI model's frame.
  logic   clk = 1'b0;
  longint max_cycles;
  string  test_name;

  initial begin
    forever #5 clk = ~clk;
  end

  ats_pe_top_if top_if (.clk(clk));
  ats_fabric_ctrl_if ctrl (.clk(clk));
  ats_apb_if apb (.clk(clk));
  ats_pcs_if to_pe[TB_LINKS] (.clk(clk));
  ats_pcs_if from_pe[TB_LINKS] (.clk(clk));

  virtual ats_pcs_if                 to_pe_vif   [TB_LINKS];
  virtual ats_pcs_if                 from_pe_vif [TB_LINKS];

  pcs_beat_t         [NUM_LINKS-1:0] pe_pcs_tx;
  pcs_beat_t         [NUM_LINKS-1:0] pcs_pe_rx;
  logic              [NUM_LINKS-1:0] pcs_pe_lock;

  // Cycle count, shared with the link models
  initial begin
    ctrl.cycle   = 0;
    top_if.cycle = 0;
  end
  always @(negedge clk) begin
    ctrl.cycle   <= ctrl.cycle + 1;
    top_if.cycle <= top_if.cycle + 1;
  end

  // The PE leaves reset on the second rising edge after rst_n rises, and its
  // frame cycle 0 is the first cycle out of reset
  logic [1:0] reset_sync_q;
  logic [5:0] frame_cycle_q;

  always_ff @(posedge clk or negedge top_if.rst_n) begin
    if (!top_if.rst_n) reset_sync_q <= '0;
    else reset_sync_q <= {reset_sync_q[0], 1'b1};
  end

  always_ff @(posedge clk or negedge top_if.rst_n) begin
    if (!top_if.rst_n) frame_cycle_q <= '0;
    else if (!reset_sync_q[1]) frame_cycle_q <= '0;
    else frame_cycle_q <= (frame_cycle_q == 6'd32) ? 6'd0 : frame_cycle_q + 6'd1;
  end

  assign top_if.frame_cycle = int'(frame_cycle_q);
  // Judge the ports only after a clock edge has seen the reset, since the
  // random start state reaches the synchronizer model at that edge
  logic reset_seen_q = 1'b0;

  always @(posedge clk) if (!top_if.rst_n) reset_seen_q <= 1'b1;

  assign top_if.out_of_reset = reset_sync_q[1] && reset_seen_q;
  assign apb.rst_n = top_if.rst_n;
  assign top_if.irq = apb.irq;

  for (genvar link = 0; link < TB_LINKS; link++) begin : g_link
    if (link < NUM_LINKS) begin : g_used
      assign from_pe[link].tx_beat = pe_pcs_tx[link];
      assign pcs_pe_rx[link] = to_pe[link].rx_beat;
      assign pcs_pe_lock[link] = to_pe[link].rx_lock;
    end else begin : g_unused
      assign from_pe[link].tx_beat = '0;
    end
    initial begin
      to_pe[link].tx_beat = '0;
      to_pe[link].rx_beat = '0;
      from_pe[link].rx_beat = '0;
      to_pe_vif[link] = to_pe[link];
      from_pe_vif[link] = from_pe[link];
    end
  end

  ats_pe_top #(
      .NUM_LINKS(NUM_LINKS),
      .PE_CELLS (PE_CELLS)
  ) u_pe (
      .clk        (clk),
      .rst_n      (top_if.rst_n),
      .pe_pcs_tx  (pe_pcs_tx),
      .pcs_pe_rx  (pcs_pe_rx),
      .pcs_pe_lock(pcs_pe_lock),
      .apb_psel   (apb.psel),
      .apb_penable(apb.penable),
      .apb_pwrite (apb.pwrite),
      .apb_paddr  (apb.paddr),
      .apb_pwdata (apb.pwdata),
      .apb_pstrb  (apb.pstrb),
      .apb_pprot  (apb.pprot),
      .apb_prdata (apb.prdata),
      .apb_pready (apb.pready),
      .apb_pslverr(apb.pslverr),
      .irq        (apb.irq)
  );

  ats_pe_top_env env;

  // Models and monitors step on every rising edge
  always @(posedge clk) if (env != null) env.step();

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 60000;
    wait (top_if.cycle >= max_cycles);
    $error("cycle watchdog at %0d cycles in %s", top_if.cycle, test_name);
    $fatal(1, "TEST FAILED");
  end

  initial begin
    ats_pe_top_tests tests;
    int seed;
    bit aligned;
    top_if.rst_n = 1'b0;

    // Let the virtual interface handles settle first
    #1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unicast_all";
    aligned = $test$plusargs("aligned");
    env = new(NUM_LINKS, PE_CELLS, top_if, ctrl, apb, to_pe_vif, from_pe_vif, seed, test_name,
              aligned);
    env.sb.trace_down = $test$plusargs("trace_down");
    tests = new(env);
    tests.run_test(test_name);
    $finish;
  end

endmodule
