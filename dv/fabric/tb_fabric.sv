// Fabric testbench top: four FIs and FABRIC_PLANES PEs

// A gate-level build runs one FI as its netlist, in a shell that takes GATE
`ifdef ATS_FABRIC_GATE_FI
`define ATS_FABRIC_FI_SHELL ats_fabric_fi_chip #(.GATE(fi == `ATS_FABRIC_GATE_FI))
`else
`define ATS_FABRIC_FI_SHELL ats_fabric_fi_chip
`endif

module tb_fabric;
  import ats_pkg::*;
  import ats_fabric_pkg::*;
  import ats_fabric_env_pkg::*;
  import ats_fabric_session_tests_pkg::*;

  localparam int NUM_FI = TB_NUM_FI;
  localparam int NUM_PLANES = FABRIC_PLANES;
  localparam int STREAMS = NUM_FI * PORTS;
  localparam int LINKS = NUM_FI * NUM_PLANES;

  logic   clk;
  longint max_cycles;
  string  test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ats_fabric_ctrl_if ctrl (.clk(clk));

  // The cycle count moves on the falling edge, so it is steady at every rising one
  initial ctrl.cycle = 0;
  always @(negedge clk) ctrl.cycle <= ctrl.cycle + 1;

  ats_axis_if host_in[STREAMS] (.clk(clk));
  ats_axis_if host_out[STREAMS] (.clk(clk));
  ats_apb_if fi_apb[NUM_FI] (.clk(clk));
  ats_apb_if pe_apb[NUM_PLANES] (.clk(clk));

  // Link lanes, indexed fi * NUM_PLANES + plane: up from the FI, down to it
  ats_pcs_if up[LINKS] (.clk(clk));
  ats_pcs_if down[LINKS] (.clk(clk));

  virtual ats_axis_if host_in_vif[STREAMS];
  virtual ats_axis_if host_out_vif[STREAMS];
  virtual ats_apb_if fi_apb_vif[NUM_FI];
  virtual ats_apb_if pe_apb_vif[NUM_PLANES];
  virtual ats_pcs_if up_vif[LINKS];
  virtual ats_pcs_if down_vif[LINKS];

  // ---------------------------------------------------------------------------
  // Fabric interfaces
  // ---------------------------------------------------------------------------
  for (genvar fi = 0; fi < NUM_FI; fi++) begin : g_fi
    logic      [NUM_HOST_PORTS-1:0]                      host_fi_tvalid;
    logic      [NUM_HOST_PORTS-1:0]                      host_fi_tready;
    logic      [NUM_HOST_PORTS-1:0][HOST_DATA_WIDTH-1:0] host_fi_tdata;
    logic      [NUM_HOST_PORTS-1:0][HOST_KEEP_WIDTH-1:0] host_fi_tkeep;
    logic      [NUM_HOST_PORTS-1:0]                      host_fi_tlast;
    logic      [NUM_HOST_PORTS-1:0][HOST_USER_WIDTH-1:0] host_fi_tuser;
    logic      [NUM_HOST_PORTS-1:0]                      fi_host_tvalid;
    logic      [NUM_HOST_PORTS-1:0]                      fi_host_tready;
    logic      [NUM_HOST_PORTS-1:0][HOST_DATA_WIDTH-1:0] fi_host_tdata;
    logic      [NUM_HOST_PORTS-1:0][HOST_KEEP_WIDTH-1:0] fi_host_tkeep;
    logic      [NUM_HOST_PORTS-1:0]                      fi_host_tlast;
    logic      [NUM_HOST_PORTS-1:0][HOST_USER_WIDTH-1:0] fi_host_tuser;
    pcs_beat_t [    NUM_PLANES-1:0]                      fi_pcs_tx;
    pcs_beat_t [    NUM_PLANES-1:0]                      pcs_fi_rx;
    logic      [    NUM_PLANES-1:0]                      pcs_fi_lock;
    logic      [     STOP_BITS-1:0]                      fi_host_stop;
    logic      [     STOP_BITS-1:0]                      fi_stop;

    for (genvar port = 0; port < NUM_HOST_PORTS; port++) begin : g_port
      localparam int S = fi * PORTS + port;
      assign host_in[S].rst_n = ctrl.fi_rst_n[fi];
      assign host_out[S].rst_n = ctrl.fi_rst_n[fi];
      assign host_fi_tvalid[port] = host_in[S].tvalid;
      assign host_fi_tdata[port] = host_in[S].tdata;
      assign host_fi_tkeep[port] = host_in[S].tkeep;
      assign host_fi_tlast[port] = host_in[S].tlast;
      assign host_fi_tuser[port] = host_in[S].tuser;
      assign host_in[S].tready = host_fi_tready[port];
      assign host_out[S].tvalid = fi_host_tvalid[port];
      assign host_out[S].tdata = fi_host_tdata[port];
      assign host_out[S].tkeep = fi_host_tkeep[port];
      assign host_out[S].tlast = fi_host_tlast[port];
      assign host_out[S].tuser = fi_host_tuser[port];
      assign fi_host_tready[port] = host_out[S].tready;
      assign host_in[S].stop = fi_host_stop;
      assign host_out[S].stop = '0;
      initial begin
        host_in_vif[S]  = host_in[S];
        host_out_vif[S] = host_out[S];
      end
    end

    for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
      localparam int L = fi * NUM_PLANES + plane;
      assign up[L].tx_beat = fi_pcs_tx[plane];
      assign pcs_fi_rx[plane] = down[L].rx_beat;
      assign pcs_fi_lock[plane] = down[L].rx_lock;
      initial begin
        up_vif[L]   = up[L];
        down_vif[L] = down[L];
      end
    end

`ifdef ATS_FI_HOST_STOP
    assign fi_host_stop = fi_stop;
`else
    // Tie the stop vector low on a build whose FI has no stop output, so a
    // test that needs it fails on its own checks
    assign fi_host_stop = '0;
`endif

    assign fi_apb[fi].rst_n = ctrl.fi_rst_n[fi];
    initial fi_apb_vif[fi] = fi_apb[fi];

    // Each chip is built through its shell, so that Verilator compiles it
    // once for every instance
    `ATS_FABRIC_FI_SHELL u_fi (
        .clk           (clk),
        .rst_n         (ctrl.fi_rst_n[fi]),
        .host_fi_tvalid(host_fi_tvalid),
        .host_fi_tready(host_fi_tready),
        .host_fi_tdata (host_fi_tdata),
        .host_fi_tkeep (host_fi_tkeep),
        .host_fi_tlast (host_fi_tlast),
        .host_fi_tuser (host_fi_tuser),
        .fi_host_tvalid(fi_host_tvalid),
        .fi_host_tready(fi_host_tready),
        .fi_host_tdata (fi_host_tdata),
        .fi_host_tkeep (fi_host_tkeep),
        .fi_host_tlast (fi_host_tlast),
        .fi_host_tuser (fi_host_tuser),
        .fi_host_stop  (fi_stop),
        .fi_pcs_tx     (fi_pcs_tx),
        .pcs_fi_rx     (pcs_fi_rx),
        .pcs_fi_lock   (pcs_fi_lock),
        .apb_psel      (fi_apb[fi].psel),
        .apb_penable   (fi_apb[fi].penable),
        .apb_pwrite    (fi_apb[fi].pwrite),
        .apb_paddr     (fi_apb[fi].paddr),
        .apb_pwdata    (fi_apb[fi].pwdata),
        .apb_pstrb     (fi_apb[fi].pstrb),
        .apb_pprot     (fi_apb[fi].pprot),
        .apb_prdata    (fi_apb[fi].prdata),
        .apb_pready    (fi_apb[fi].pready),
        .apb_pslverr   (fi_apb[fi].pslverr),
        .irq           (fi_apb[fi].irq)
    );
  end

  // ---------------------------------------------------------------------------
  // Plane elements: link n of PE p faces FI n
  // ---------------------------------------------------------------------------
  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_pe
    pcs_beat_t [NUM_FI-1:0] pe_pcs_tx;
    pcs_beat_t [NUM_FI-1:0] pcs_pe_rx;
    logic      [NUM_FI-1:0] pcs_pe_lock;

    for (genvar link = 0; link < NUM_FI; link++) begin : g_link
      localparam int L = link * NUM_PLANES + plane;
      assign down[L].tx_beat   = pe_pcs_tx[link];
      assign pcs_pe_rx[link]   = up[L].rx_beat;
      assign pcs_pe_lock[link] = up[L].rx_lock;
    end

    assign pe_apb[plane].rst_n = ctrl.pe_rst_n[plane];
    initial pe_apb_vif[plane] = pe_apb[plane];

    ats_fabric_pe_chip u_pe (
        .clk        (clk),
        .rst_n      (ctrl.pe_rst_n[plane]),
        .pe_pcs_tx  (pe_pcs_tx),
        .pcs_pe_rx  (pcs_pe_rx),
        .pcs_pe_lock(pcs_pe_lock),
        .apb_psel   (pe_apb[plane].psel),
        .apb_penable(pe_apb[plane].penable),
        .apb_pwrite (pe_apb[plane].pwrite),
        .apb_paddr  (pe_apb[plane].paddr),
        .apb_pwdata (pe_apb[plane].pwdata),
        .apb_pstrb  (pe_apb[plane].pstrb),
        .apb_pprot  (pe_apb[plane].pprot),
        .apb_prdata (pe_apb[plane].prdata),
        .apb_pready (pe_apb[plane].pready),
        .apb_pslverr(pe_apb[plane].pslverr),
        .irq        (pe_apb[plane].irq)
    );
  end

  // Watchdog
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    wait (ctrl.cycle >= max_cycles);
    $display("ERROR: cycle watchdog at %0d cycles in %s", ctrl.cycle, test_name);
    $fatal(1, "TEST FAILED");
  end

  initial begin
    ats_fabric_env env;
    ats_fabric_session_tests tests;
    int seed;
    int errors;

    // Give rst_n a falling edge after time 0, so that every flop with an
    // asynchronous reset sees it whatever its random start value
    ctrl.fi_rst_n = '1;
    ctrl.pe_rst_n = '1;
    #1;
    ctrl.fi_rst_n = '0;
    ctrl.pe_rst_n = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "one_packet";
    $display("[0] fabric test %s, %0d FIs, %0d planes, seed %0d", test_name, NUM_FI, NUM_PLANES,
             seed);
    @(posedge clk);
    env = new(NUM_FI, NUM_PLANES, seed, ctrl);
    for (int i = 0; i < STREAMS; i++) env.set_host(i, host_in_vif[i], host_out_vif[i]);
    for (int i = 0; i < NUM_FI; i++) env.set_apb(1'b0, i, fi_apb_vif[i]);
    for (int i = 0; i < NUM_PLANES; i++) env.set_apb(1'b1, i, pe_apb_vif[i]);
    for (int i = 0; i < LINKS; i++) env.set_link(i, up_vif[i], down_vif[i]);
    tests = new(env);
    tests.run(test_name);
    errors = env.finish();
    if (errors != 0) begin
      $display("ERROR: fabric test %s failed with %0d errors", test_name, errors);
      $fatal(1, "TEST FAILED");
    end
    $display("[%0d] fabric test %s done", ctrl.cycle, test_name);
    $display("TEST PASSED");
    $finish;
  end

endmodule
