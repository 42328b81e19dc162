// CSR unit testbench

module ats_csr_tb;
  import ats_pkg::*;

`ifdef ATS_CSR_TB_PE
  localparam bit IS_PE = 1'b1;
`else
  localparam bit IS_PE = 1'b0;
`endif
  localparam int unsigned NUM_FI = 4;
  localparam int unsigned NUM_PLANES = 4;
  localparam int unsigned NUM_LINKS = 4;
  localparam int unsigned VOQ_CELLS = 1024;
  localparam int unsigned PE_CELLS = 256;
  localparam int unsigned PORTS = IS_PE ? NUM_LINKS : NUM_PLANES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic         [     15:0] paddr;
  logic         [     31:0] pwdata;
  logic         [     31:0] prdata;
  logic                     pready;
  logic                     pslverr;
  logic                     irq;
  fi_cfg_t                  fi_cfg;
  pe_cfg_t                  pe_cfg;
  logic                     ctrl_enable;
  link_cfg_t    [PORTS-1:0] link_cfg;
  logic                     req_valid;
  table_req_t               req;
  logic         [     31:0] wdata_hi;
  logic                     req_ready;
  logic                     rsp_valid;
  table_rsp_t               rsp;
  logic         [     31:0] rdata_hi;
  logic                     init_done;
  logic                     csr_init_done;
  link_state_e  [PORTS-1:0] link_state;
  link_events_t [PORTS-1:0] link_events;
  logic         [      6:0] err_event;
  logic                     count_pkt_drop;
  logic                     count_hdr_drop;
  logic                     count_entry_drop;

  ats_csr #(
      .IS_PE     (IS_PE),
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES),
      .NUM_LINKS (NUM_LINKS),
      .VOQ_CELLS (VOQ_CELLS),
      .PE_CELLS  (PE_CELLS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_psel           (psel),
      .apb_penable        (penable),
      .apb_pwrite         (pwrite),
      .apb_paddr          (paddr),
      .apb_pwdata         (pwdata),
      .apb_pstrb          (4'hF),
      .apb_pprot          (3'd0),
      .apb_prdata         (prdata),
      .apb_pready         (pready),
      .apb_pslverr        (pslverr),
      .irq                (irq),
      .fi_cfg             (fi_cfg),
      .pe_cfg             (pe_cfg),
      .ctrl_enable        (ctrl_enable),
      .link_cfg           (link_cfg),
      .csr_table_req_valid(req_valid),
      .csr_table_req      (req),
      .csr_table_wdata_hi (wdata_hi),
      .csr_table_req_ready(req_ready),
      .table_csr_rsp_valid(rsp_valid),
      .table_csr_rsp      (rsp),
      .table_csr_rdata_hi (rdata_hi),
      .init_done          (init_done),
      .csr_init_done      (csr_init_done),
      .link_state         (link_state),
      .link_events        (link_events),
      .err_event          (err_event),
      .count_pkt_drop     (count_pkt_drop),
      .count_hdr_drop     (count_hdr_drop),
      .count_entry_drop   (count_entry_drop)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    #400000;
    $fatal(1, "watchdog: test did not finish");
  end

  // Check a value
  task automatic expect_eq(string what, logic [31:0] seen, logic [31:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error("%s: expected 0x%08h, seen 0x%08h", what, expected, seen);
    end
  endtask

  // APB accesses
  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    #0.1;
    err = pslverr;
    if (!pready) begin
      errors++;
      $error("pready low in access phase");
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    data = prdata;
    err  = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic read_expect(string name, logic [15:0] addr, logic [31:0] expected);
    logic [31:0] data;
    logic err;
    apb_read(addr, data, err);
    expect_eq({name, " value"}, data, expected);
    expect_eq({name, " pslverr"}, 32'(err), 0);
  endtask

  // Table owner model: answers after a few cycles, remembers writes
  logic [31:0] table_mem[int];
  int unsigned table_requests = 0;
  logic model_stall = 1'b0;

  initial begin
    req_ready = 1'b0;
    rsp_valid = 1'b0;
    rsp = '0;
    rdata_hi = '0;
    forever begin
      @(posedge clk);
      req_ready <= !model_stall;
      rsp_valid <= 1'b0;
      if (req_valid && req_ready && !model_stall) begin
        table_requests++;
        repeat (3) @(posedge clk);
        if (req.write) table_mem[{req.table_id, req.index}] = req.wdata;
        rsp.rdata <= table_mem.exists(
            {req.table_id, req.index}
        ) ? table_mem[{req.table_id, req.index}] : 32'hDEAD_0000;
        rdata_hi <= 32'h0000_BEEF;
        rsp_valid <= 1'b1;
        req_ready <= 1'b0;
      end
    end
  end

  // Event sources with a reference count
  int expected_link_count  [PORTS][4];
  bit event_traffic = 1'b0;

  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      link_events[port] <= '0;
      if (event_traffic && rst_n) begin
        automatic logic sent = ($urandom_range(0, 3) == 0);
        automatic logic received = ($urandom_range(0, 1) == 0);
        automatic logic crc = ($urandom_range(0, 15) == 0);
        automatic logic down = ($urandom_range(0, 63) == 0);
        link_events[port].cell_sent <= sent;
        link_events[port].cell_received <= received;
        link_events[port].crc_error <= crc;
        link_events[port].went_down <= down;
        expected_link_count[port][0] += sent;
        expected_link_count[port][1] += received;
        expected_link_count[port][2] += crc;
        expected_link_count[port][3] += down;
      end
    end
  end

  // Reset values typed from the register chapter
  task automatic check_reset_values();
    read_expect("ID", 16'h000, {16'h4154, IS_PE ? 8'd2 : 8'd1, 8'd1});
    read_expect("PARAMS", 16'h004, IS_PE ? {16'd4, 8'd0, 8'd4} : {16'd16, 4'd0, 4'd4, 8'd4});
    read_expect("CTRL", 16'h008, 0);
    read_expect("ERR_STATUS", 16'h010, 0);
    read_expect("ERR_ENABLE", 16'h014, 0);
    read_expect("NODE_ID", 16'h020, 0);
    read_expect("LINK_ENABLE_LO", 16'h024, 32'hFFFF_FFFF);
    read_expect("LINK_ENABLE_HI", 16'h028, IS_PE ? 32'hFFFF_FFFF : 32'h0);
    read_expect("LINK_CFG", 16'h02C, 32'h0400_0800);
    read_expect("REFRESH", 16'h030, 256);
    read_expect("TBL_STATUS", 16'h210, 0);
    if (IS_PE) begin
      for (int weight = 0; weight < 6; weight++)
      read_expect("OUT_WEIGHT", 16'h100 + 16'(4 * weight), 1);
      read_expect("ALPHA", 16'h118, 32'h0024_9249);
      read_expect("MCAST_CAP", 16'h11C, PE_CELLS / 4);
      read_expect("HDR_DROP", 16'h304, 0);
    end else begin
      read_expect("SEG_LEN", 16'h100, 16);
      read_expect("IDLE_CLOSE", 16'h104, 512);
      read_expect("VOQ_ALPHA", 16'h108, 1);
      for (int class_index = 0; class_index < 8; class_index++) begin
        read_expect("CLASS_THRESHOLD", 16'h110 + 16'(4 * class_index), VOQ_CELLS);
        read_expect("CLASS_LIMIT", 16'h160 + 16'(4 * class_index), 512);
      end
      for (int weight = 0; weight < 6; weight++) begin
        read_expect("SCHED_WEIGHT", 16'h130 + 16'(4 * weight), 1);
        read_expect("EGRESS_WEIGHT", 16'h190 + 16'(4 * weight), 1);
      end
      read_expect("REQUEST_WINDOW", 16'h148, 128);
      read_expect("GRANT_LIFETIME", 16'h14C, 2048);
      read_expect("CREDIT_POOL", 16'h150, 352);
      read_expect("TOTAL_LIMIT", 16'h154, 512);
      read_expect("SOURCE_CAP", 16'h158, 176);
      read_expect("LOSS_TIMEOUT", 16'h180, 4096);
      read_expect("MCAST_TIMEOUT", 16'h184, 4096);
      read_expect("PORT_MAP", 16'h188, 32'hE4);
      read_expect("MCAST_PAUSE", 16'h1A8, 384);
      read_expect("MCAST_RESUME", 16'h1AC, 256);
      read_expect("EPOCH_MIN", 16'h1B0, 1024);
      read_expect("QUIET_TIME", 16'h1B4, 8192);
      read_expect("PKT_DROP", 16'h300, 0);
    end
  endtask

  logic [31:0] data;
  logic err;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    init_done = 1'b0;
    err_event = '0;
    count_pkt_drop = 1'b0;
    count_hdr_drop = 1'b0;
    count_entry_drop = 1'b0;
    link_state = '0;
    link_events = '0;
    if ($test$plusargs("seed")) begin
      int seed;
      void'($value$plusargs("seed=%d", seed));
      void'($urandom(seed));
    end
    $display("csr test: variant %s", IS_PE ? "PE" : "FI");

    // Access in the first cycle after reset ends
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'h000;
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    expect_eq("ID in first cycle after reset", prdata, {16'h4154, IS_PE ? 8'd2 : 8'd1, 8'd1});
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    $display("checking reset values");
    check_reset_values();

    // Table command during initialization is refused
    apb_write(16'h200, IS_PE ? 32'h0000_0001 : 32'h0002_0003, err);
    apb_write(16'h20C, 32'h1, err);
    read_expect("TBL_STATUS during init", 16'h210, 32'h2);
    read_expect("STATUS during init", 16'h00C, 0);
    init_done = 1'b1;
    wait (csr_init_done);
    read_expect("STATUS after init", 16'h00C, 1);
    read_expect("ERR_STATUS after refused command", 16'h010, 32'h40);
    apb_write(16'h010, 32'h7F, err);
    read_expect("ERR_STATUS cleared", 16'h010, 32'h00);

    // Register writes and masks
    $display("checking writes");
    apb_write(16'h020, 32'hFFFF_FFFF, err);
    read_expect("NODE_ID mask", 16'h020, IS_PE ? 32'h7 : 32'h3F);
    apb_write(16'h008, 32'h1, err);
    expect_eq("ctrl_enable", 32'(ctrl_enable), 1);
    expect_eq("link enable", 32'(link_cfg[1].enable), 1);
    apb_write(16'h024, 32'hFFFF_FFFD, err);
    expect_eq("link 1 disabled", 32'(link_cfg[1].enable), 0);
    if (!IS_PE) begin
      apb_write(16'h100, 32'd40, err);
      expect_eq("seg_len_limit", 32'(fi_cfg.seg_len_limit), 40);
      apb_write(16'h188, 32'h1B, err);
      expect_eq("port_map[0]", 32'(fi_cfg.port_map[0]), 3);
    end else begin
      apb_write(16'h100, 32'd9, err);
      expect_eq("out_weight[0]", 32'(pe_cfg.out_weight[0]), 9);
    end

    // Unmapped and read-only
    apb_read(16'h0F0, data, err);
    expect_eq("unmapped read pslverr", 32'(err), 1);
    apb_write(16'h000, 32'h1234, err);
    expect_eq("read-only write pslverr", 32'(err), 1);
    read_expect("ID unchanged", 16'h000, {16'h4154, IS_PE ? 8'd2 : 8'd1, 8'd1});

    // Error status and interrupt
    $display("checking error status");
    @(negedge clk);
    err_event = 7'b001_0010;
    @(negedge clk);
    err_event = '0;
    read_expect("ERR_STATUS set", 16'h010, 32'h12);
    expect_eq("irq masked", 32'(irq), 0);
    apb_write(16'h014, 32'h10, err);
    expect_eq("irq enabled", 32'(irq), 1);
    apb_write(16'h010, 32'h10, err);
    read_expect("ERR_STATUS cleared bit 4", 16'h010, 32'h02);
    expect_eq("irq after clear", 32'(irq), 0);

    // Table commands
    $display("checking tables");
    apb_write(16'h200, IS_PE ? 32'h0000_0002 : 32'h0002_000A, err);
    apb_write(16'h204, 32'hCAFE_0001, err);
    apb_write(16'h20C, 32'h1, err);
    read_expect("TBL busy", 16'h210, 32'h1);
    repeat (10) @(posedge clk);
    read_expect("TBL done", 16'h210, 32'h0);
    apb_write(16'h20C, 32'h2, err);
    repeat (10) @(posedge clk);
    read_expect("TBL read back", 16'h214, 32'hCAFE_0001);
    read_expect("TBL read hi", 16'h218, 32'h0000_BEEF);
    apb_write(16'h200, 32'h0007_0000, err);
    apb_write(16'h20C, 32'h1, err);
    read_expect("TBL bad table", 16'h210, 32'h2);
    apb_write(16'h200, IS_PE ? 32'h0000_0040 : 32'h0002_0020, err);
    apb_write(16'h20C, 32'h1, err);
    read_expect("TBL bad index", 16'h210, 32'h2);
    model_stall = 1'b1;
    apb_write(16'h200, IS_PE ? 32'h0000_0001 : 32'h0002_0001, err);
    apb_write(16'h20C, 32'h1, err);
    apb_write(16'h20C, 32'h1, err);
    read_expect("TBL command while busy", 16'h210, 32'h3);
    repeat (80) @(posedge clk);
    read_expect("TBL timeout", 16'h210, 32'h2);
    model_stall = 1'b0;
    expect_eq("table requests", table_requests, 2);

    // Counters under random events on every link
    $display("checking counters");
    event_traffic = 1'b1;
    repeat (3000) @(posedge clk);
    event_traffic = 1'b0;
    repeat (10) @(posedge clk);
    for (int port = 0; port < PORTS; port++) begin
      for (int kind = 0; kind < 4; kind++) begin
        apb_read(16'h400 + 16'(16 * port + 4 * kind), data, err);
        expect_eq($sformatf("link %0d counter %0d", port, kind), data,
                  expected_link_count[port][kind]);
      end
    end
    apb_read(16'h400 + 16'(16 * PORTS), data, err);
    expect_eq("counter beyond last link pslverr", 32'(err), 1);

    // Reset in mid-traffic, then every value is back to reset
    $display("checking reset in mid-traffic");
    event_traffic = 1'b1;
    repeat (100) @(posedge clk);
    rst_n = 1'b0;
    event_traffic = 1'b0;
    for (int port = 0; port < PORTS; port++) expected_link_count[port] = '{0, 0, 0, 0};
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (csr_init_done);
    check_reset_values();
    for (int port = 0; port < PORTS; port++) begin
      apb_read(16'h400 + 16'(16 * port), data, err);
      expect_eq("counter after reset", data, 0);
    end

    if (errors != 0 || checks < 50)
      $fatal(1, "csr test failed: %0d errors in %0d checks", errors, checks);
    $display("csr test: %0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
