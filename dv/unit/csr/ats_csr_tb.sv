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
  localparam int unsigned LINK_FIELDS = IS_PE ? 13 : 7;

  // Counter map typed from the register chapter
  localparam logic [15:0] LINK_BASE = 16'h1000;
  localparam logic [15:0] CLASS_BASE = 16'h3000;
  localparam logic [15:0] HOST_BASE = 16'h3200;
  localparam logic [15:0] VOQ_ENQ_BASE = 16'h8000;
  localparam logic [15:0] VOQ_DEQ_BASE = 16'hA000;
  localparam logic [15:0] VOQ_DROP_BASE = 16'hC000;
  localparam logic [15:0] PE_CLASS_BASE = 16'h4000;
  localparam logic [15:0] PKT_DROP = 16'h0300;
  localparam logic [15:0] HDR_DROP = 16'h0304;
  localparam logic [15:0] ENTRY_DROP = 16'h0308;
  localparam int unsigned QUEUES = 520;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic              [              15:0] paddr;
  logic              [              31:0] pwdata;
  logic              [              31:0] prdata;
  logic                                   pready;
  logic                                   pslverr;
  logic                                   irq;
  fi_cfg_t                                fi_cfg;
  pe_cfg_t                                pe_cfg;
  logic                                   ctrl_enable;
  link_cfg_t         [         PORTS-1:0] link_cfg;
  logic                                   req_valid;
  table_req_t                             req;
  logic              [              31:0] wdata_hi;
  logic                                   req_ready;
  logic                                   rsp_valid;
  table_rsp_t                             rsp;
  logic              [              31:0] rdata_hi;
  logic                                   init_done;
  logic                                   csr_init_done;
  link_state_e       [         PORTS-1:0] link_state;
  link_events_t      [         PORTS-1:0] link_events;
  fi_voq_stat_t                           voq_stat;
  fi_host_stat_t     [NUM_HOST_PORTS-1:0] host_stat;
  fi_class_stat_t                         class_stat;
  fi_plane_stat_t    [         PORTS-1:0] plane_stat;
  fi_chip_stat_t                          chip_stat;
  fi_error_events_t                       fi_errors;
  pe_input_events_t  [         PORTS-1:0] input_events;
  pe_output_events_t [         PORTS-1:0] output_events;
  pe_link_stat_t     [         PORTS-1:0] pe_link_stat;
  pe_class_stat_t    [         PORTS-1:0] pe_class_stat;
  pe_error_events_t                       pe_errors;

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
      .fi_voq_stat        (voq_stat),
      .fi_host_stat       (host_stat),
      .fi_class_stat      (class_stat),
      .fi_plane_stat      (plane_stat),
      .fi_chip_stat       (chip_stat),
      .fi_errors          (fi_errors),
      .pe_input_events    (input_events),
      .pe_output_events   (output_events),
      .pe_link_stat       (pe_link_stat),
      .pe_class_stat      (pe_class_stat),
      .pe_errors          (pe_errors)
  );

  // The chip's APB port rules, counter wait states included
  ats_top_apb_chk #(
      .IS_PE(IS_PE),
      .PORTS(PORTS)
  ) u_apb_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (4'hF),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    #4000000;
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

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  longint last_setup_cycle;
  int     last_wait_states;

  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    int waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    last_setup_cycle = cycle + 1;
    @(negedge clk);
    penable = 1'b1;
    waited = 0;
    #0.5;
    while (!pready) begin
      waited++;
      if (waited > 8) begin
        errors++;
        $error("no pready at 0x%04h", addr);
        break;
      end
      @(negedge clk);
      #0.5;
    end
    rdata = prdata;
    err = pslverr;
    last_wait_states = waited;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data, output logic err);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused, err);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output logic err);
    apb_access(1'b0, addr, '0, data, err);
  endtask

  task automatic read_expect(string name, logic [15:0] addr, logic [31:0] expected);
    logic [31:0] data;
    logic err;
    apb_read(addr, data, err);
    expect_eq({name, " value"}, data, expected);
    expect_eq({name, " pslverr"}, 32'(err), 0);
  endtask

  // ---------------------------------------------------------------------------
  // Table owner model: answers after a few cycles, remembers writes
  // ---------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------
  // Reference counts, keyed by the address of each counter's low word
  // ---------------------------------------------------------------------------
  typedef struct {
    longint      cycle;
    logic [15:0] addr;
    longint      amount;
  } logged_event_t;

  longint unsigned total[logic [15:0]];
  logged_event_t event_log[$];
  logic [NUM_CLASSES-1:0] paused_seen = '0;

  function automatic void count(logic [15:0] addr, longint amount, longint at_cycle);
    if (amount == 0) return;
    if (!total.exists(addr)) total[addr] = 0;
    total[addr] += amount;
    event_log.push_back('{at_cycle, addr, amount});
  endfunction

  // Count of one counter over the events presented up to a cycle
  function automatic longint unsigned total_at(logic [15:0] addr, longint at_cycle);
    longint unsigned value = total.exists(addr) ? total[addr] : 0;
    foreach (event_log[i]) begin
      if (event_log[i].addr == addr && event_log[i].cycle > at_cycle) value -= event_log[i].amount;
    end
    return value;
  endfunction

  function automatic logic [15:0] link_addr(int port, int field);
    return LINK_BASE + 16'(128 * port + 8 * field);
  endfunction

  // Count what the inputs present in one cycle, from the register chapter
  function automatic void count_cycle(longint at_cycle);
    longint entry_drops = 0;
    longint header_drops = 0;
    longint packet_drops = 0;
    for (int port = 0; port < PORTS; port++) begin
      count(link_addr(port, 0), link_events[port].cell_sent, at_cycle);
      count(link_addr(port, 1), link_events[port].cell_received, at_cycle);
      count(link_addr(port, 2), link_events[port].control_sent, at_cycle);
      count(link_addr(port, 3), link_events[port].control_received, at_cycle);
      count(link_addr(port, 4), link_events[port].crc_error, at_cycle);
      count(link_addr(port, 5), link_events[port].went_down, at_cycle);
      if (IS_PE) begin
        longint drops = link_events[port].entry_dropped + input_events[port].entry_route_drop
            + input_events[port].entry_overflow_drop + output_events[port].entry_drop;
        count(link_addr(port, 6), drops, at_cycle);
        entry_drops += drops;
        count(link_addr(port, 7), input_events[port].header_drop, at_cycle);
        count(link_addr(port, 8), input_events[port].elastic_drop, at_cycle);
        count(link_addr(port, 9), input_events[port].down_drop, at_cycle);
        count(link_addr(port, 10), input_events[port].full_drop, at_cycle);
        count(link_addr(port, 11), pe_link_stat[port].mcast_no_allowance_drop, at_cycle);
        count(link_addr(port, 12), pe_link_stat[port].pause_received, at_cycle);
        header_drops += (input_events[port].header_drop || input_events[port].elastic_drop)
                        + input_events[port].down_drop;
        if (pe_class_stat[port].sent_valid) begin
          count(PE_CLASS_BASE + 16'(64 * port + 8 * pe_class_stat[port].sent_class), 1, at_cycle);
        end
        if (pe_class_stat[port].refused_valid) begin
          count(PE_CLASS_BASE + 16'h1000 + 16'(64 * port + 8 * pe_class_stat[port].refused_class),
                pe_class_stat[port].refused_cells, at_cycle);
        end
        if (pe_class_stat[port].full_drop_valid) begin
          count(PE_CLASS_BASE + 16'h2000 + 16'(64 * port + 8 * pe_class_stat[port].full_drop_class),
                pe_class_stat[port].full_drop_cells, at_cycle);
        end
      end else begin
        longint drops = link_events[port].entry_dropped + plane_stat[port].entry_overflow;
        count(link_addr(port, 6), drops, at_cycle);
        entry_drops += drops;
      end
    end
    if (!IS_PE) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        logic [15:0] base = CLASS_BASE + 16'(64 * class_index);
        longint packets = 0;
        for (int port = 0; port < NUM_HOST_PORTS; port++) begin
          packets += host_stat[port].out_beat && host_stat[port].out_last
                     && host_stat[port].out_class == class_index;
        end
        count(base + 0, class_stat.cell_delivered[class_index], at_cycle);
        count(base + 8, packets, at_cycle);
        count(base + 16, class_stat.paused[class_index] && !paused_seen[class_index], at_cycle);
        count(base + 24, class_stat.packet_discarded[class_index], at_cycle);
        count(base + 32, class_stat.loss_declared[class_index], at_cycle);
        count(base + 40, class_stat.mcast_dropped[class_index], at_cycle);
      end
      paused_seen = class_stat.paused;
      for (int port = 0; port < NUM_HOST_PORTS; port++) begin
        logic [15:0] base = HOST_BASE + 16'(64 * port);
        fi_host_stat_t host = host_stat[port];
        count(base + 0, host.in_beat && host.in_last, at_cycle);
        count(base + 8, host.in_beat ? host.in_bytes : 0, at_cycle);
        count(base + 16, host.out_beat && host.out_last, at_cycle);
        count(base + 24, host.out_beat ? host.out_bytes : 0, at_cycle);
        count(base + 32, host.drop, at_cycle);
        count(base + 40, host.drop && host.drop_reason == DROP_SHORT, at_cycle);
        count(base + 48, host.drop && host.drop_reason == DROP_LONG, at_cycle);
        count(base + 56, host.drop && host.drop_reason == DROP_MALFORMED, at_cycle);
        packet_drops += host.drop;
      end
      if (voq_stat.enqueue_valid) begin
        count(VOQ_ENQ_BASE + 16'(8 * voq_stat.enqueue_queue), voq_stat.enqueue_cells, at_cycle);
      end
      if (voq_stat.dequeue_valid) count(VOQ_DEQ_BASE + 16'(8 * voq_stat.dequeue_queue), 1, at_cycle);
      if (voq_stat.drop_valid) begin
        count(VOQ_DROP_BASE + 16'(8 * voq_stat.drop_queue), voq_stat.drop_cells, at_cycle);
      end
      entry_drops += chip_stat.entry_no_plane + chip_stat.credit_entry_dropped
                     + chip_stat.grant_dropped;
      count(PKT_DROP, packet_drops, at_cycle);
    end else begin
      count(HDR_DROP, header_drops, at_cycle);
    end
    count(ENTRY_DROP, entry_drops, at_cycle);

    // Keep a short history for the read window
    while (event_log.size() > 0 && event_log[0].cycle < at_cycle - 16) void'(event_log.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // Event sources
  // ---------------------------------------------------------------------------
  typedef enum {
    TRAFFIC_OFF,
    TRAFFIC_RANDOM,
    TRAFFIC_HOT,
    TRAFFIC_ALL
  } traffic_e;

  traffic_e traffic = TRAFFIC_OFF;
  int unsigned hot_queue = 17;
  int unsigned hot_port = 1;

  function automatic logic chance(int unsigned one_in);
    return $urandom_range(0, one_in - 1) == 0;
  endfunction

  task automatic clear_events();
    link_events   = '0;
    voq_stat      = '0;
    host_stat     = '0;
    class_stat    = '0;
    plane_stat    = '0;
    chip_stat     = '0;
    fi_errors     = '0;
    input_events  = '0;
    output_events = '0;
    pe_link_stat  = '0;
    pe_class_stat = '0;
    pe_errors     = '0;
  endtask

  // Random events on every counter, with one busy counter per block when hot
  task automatic drive_events();
    bit all = (traffic == TRAFFIC_ALL);
    bit hot = (traffic == TRAFFIC_HOT);
    for (int port = 0; port < PORTS; port++) begin
      bit busy = all || (hot && port == hot_port);
      link_events[port].cell_sent        = busy || chance(4);
      link_events[port].cell_received    = busy || chance(2);
      link_events[port].control_sent     = busy || chance(3);
      link_events[port].control_received = busy || chance(3);
      link_events[port].crc_error        = busy || chance(16);
      link_events[port].went_down        = busy || chance(64);
      link_events[port].went_up          = chance(64);
      link_events[port].entry_dropped    = busy || chance(8);
      plane_stat[port].entry_overflow    = !IS_PE && (busy || chance(8));
      if (IS_PE) begin
        input_events[port] = busy ? '1 : pe_input_events_t'($urandom_range(0, 127)
                                                          & $urandom_range(0, 127));
        output_events[port] = busy ? '1 : pe_output_events_t'($urandom_range(0, 7)
                                                            & $urandom_range(0, 7));
        pe_link_stat[port] = busy ? '1 : pe_link_stat_t'($urandom_range(0, 3)
                                                      & $urandom_range(0, 3));
        pe_class_stat[port].sent_valid      = busy || chance(2);
        pe_class_stat[port].sent_class      = busy ? 3'd5 : 3'($urandom_range(0, 7));
        pe_class_stat[port].refused_valid   = busy || chance(3);
        pe_class_stat[port].refused_class   = busy ? 3'd5 : 3'($urandom_range(0, 7));
        pe_class_stat[port].refused_cells   = busy ? '1 : 4'($urandom_range(0, 15));
        pe_class_stat[port].full_drop_valid = busy || chance(3);
        pe_class_stat[port].full_drop_class = busy ? 3'd2 : 3'($urandom_range(0, 7));
        pe_class_stat[port].full_drop_cells = busy ? '1 : 4'($urandom_range(0, 15));
      end
    end
    if (!IS_PE) begin
      voq_stat.enqueue_valid = all || hot || chance(2);
      voq_stat.enqueue_queue = (all || hot) ? 10'(hot_queue) : 10'($urandom_range(0, QUEUES - 1));
      voq_stat.enqueue_cells = all ? 7'd127 : 7'($urandom_range(1, 127));
      voq_stat.dequeue_valid = all || hot || chance(2);
      voq_stat.dequeue_queue = (all || hot) ? 10'(hot_queue) : 10'($urandom_range(0, QUEUES - 1));
      voq_stat.drop_valid    = all || hot || chance(4);
      voq_stat.drop_queue    = (all || hot) ? 10'(hot_queue) : 10'($urandom_range(0, QUEUES - 1));
      voq_stat.drop_cells    = 7'($urandom_range(1, 127));
      for (int port = 0; port < NUM_HOST_PORTS; port++) begin
        bit busy = all || (hot && port == hot_port);
        host_stat[port].in_beat     = busy || chance(2);
        host_stat[port].in_last     = busy || chance(3);
        host_stat[port].in_bytes    = busy ? 7'd64 : 7'($urandom_range(0, 64));
        host_stat[port].out_beat    = busy || chance(2);
        host_stat[port].out_last    = busy || chance(3);
        host_stat[port].out_bytes   = busy ? 7'd64 : 7'($urandom_range(0, 64));
        host_stat[port].out_class   = busy ? 3'd3 : 3'($urandom_range(0, 7));
        host_stat[port].drop        = busy || chance(6);
        host_stat[port].drop_reason = packet_drop_reason_e'($urandom_range(0, 3));
      end
      class_stat.cell_delivered   = all ? '1 : 8'($urandom_range(0, 255) & $urandom_range(0, 255));
      class_stat.paused           = 8'($urandom_range(0, 255));
      class_stat.packet_discarded = all ? '1 : 8'($urandom_range(0, 255) & $urandom_range(0, 255));
      class_stat.loss_declared    = all ? '1 : 8'($urandom_range(0, 255) & $urandom_range(0, 255));
      class_stat.mcast_dropped    = all ? '1 : 8'($urandom_range(0, 255) & $urandom_range(0, 255));
      chip_stat = all ? '1 : fi_chip_stat_t'($urandom_range(0, 7) & $urandom_range(0, 7));
    end
  endtask

  // Drive on the falling edge, count what the next rising edge samples. Once
  // traffic stops, the inputs are cleared once and left to the directed steps.
  bit events_driven = 1'b0;

  always @(negedge clk) begin
    if (traffic != TRAFFIC_OFF && rst_n) begin
      drive_events();
      count_cycle(cycle + 1);
      events_driven = 1'b1;
    end else if (events_driven) begin
      clear_events();
      if (rst_n) count_cycle(cycle + 1);
      events_driven = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Counter reads
  // ---------------------------------------------------------------------------
  // Read a counter's two words and check them against the reference: exact
  // when the inputs are quiet, else within the read window of the chapter
  task automatic check_counter(string name, logic [15:0] addr, bit exact);
    logic [31:0] low;
    logic [31:0] high;
    logic        err;
    longint unsigned value;
    longint unsigned lowest;
    longint unsigned highest;
    apb_read(addr, low, err);
    lowest  = total_at(addr, last_setup_cycle - 4);
    highest = total_at(addr, last_setup_cycle);
    expect_eq({name, " low word pslverr"}, 32'(err), 0);
    expect_eq({name, " wait states"}, last_wait_states, 3);
    apb_read(addr + 16'd4, high, err);
    expect_eq({name, " high word pslverr"}, 32'(err), 0);
    expect_eq({name, " high word wait states"}, last_wait_states, 0);
    value = {high, low};
    checks++;
    if (exact ? (value != highest) : (value < lowest || value > highest)) begin
      errors++;
      $error("%s at 0x%04h: read %0d, expected %0d to %0d", name, addr, value, lowest, highest);
    end
  endtask

  // Read every counter of the variant
  task automatic check_all_counters(bit exact);
    for (int port = 0; port < PORTS; port++) begin
      for (int field = 0; field < LINK_FIELDS; field++) begin
        check_counter($sformatf("link %0d field %0d", port, field), link_addr(port, field), exact);
      end
    end
    if (IS_PE) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int port = 0; port < PORTS; port++) begin
          for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
            check_counter($sformatf("output %0d class %0d kind %0d", port, class_index, kind),
                          PE_CLASS_BASE + 16'(4096 * kind + 64 * port + 8 * class_index), exact);
          end
        end
      end
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        for (int field = 0; field < 6; field++) begin
          check_counter($sformatf("class %0d field %0d", class_index, field),
                        CLASS_BASE + 16'(64 * class_index + 8 * field), exact);
        end
      end
      for (int port = 0; port < NUM_HOST_PORTS; port++) begin
        for (int field = 0; field < 8; field++) begin
          check_counter($sformatf("host %0d field %0d", port, field),
                        HOST_BASE + 16'(64 * port + 8 * field), exact);
        end
      end
      for (int queue = 0; queue < QUEUES; queue++) begin
        check_counter($sformatf("VOQ %0d enqueued", queue), VOQ_ENQ_BASE + 16'(8 * queue), exact);
        check_counter($sformatf("VOQ %0d dequeued", queue), VOQ_DEQ_BASE + 16'(8 * queue), exact);
        check_counter($sformatf("VOQ %0d dropped", queue), VOQ_DROP_BASE + 16'(8 * queue), exact);
      end
    end
  endtask

  // Chip counters are 32 bits and wrap
  task automatic check_chip_counters();
    logic [31:0] data;
    logic        err;
    if (IS_PE) begin
      apb_read(HDR_DROP, data, err);
      expect_eq("HDR_DROP", data, 32'(total_at(HDR_DROP, cycle)));
    end else begin
      apb_read(PKT_DROP, data, err);
      expect_eq("PKT_DROP", data, 32'(total_at(PKT_DROP, cycle)));
    end
    apb_read(ENTRY_DROP, data, err);
    expect_eq("ENTRY_DROP", data, 32'(total_at(ENTRY_DROP, cycle)));
  endtask

  // First-map link addresses give low words of four link counters
  task automatic check_short_link_counters();
    logic [31:0] data;
    logic        err;
    int          fields[4] = '{0, 1, 4, 5};
    for (int port = 0; port < PORTS; port++) begin
      for (int kind = 0; kind < 4; kind++) begin
        apb_read(16'h400 + 16'(16 * port + 4 * kind), data, err);
        expect_eq($sformatf("short link %0d counter %0d", port, kind), data,
                  32'(total_at(link_addr(port, fields[kind]), cycle)));
      end
    end
    apb_read(16'h400 + 16'(16 * PORTS), data, err);
    expect_eq("short counter beyond last link pslverr", 32'(err), 1);
    expect_eq("short counter beyond last link data", data, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Error bits
  // ---------------------------------------------------------------------------
  // Raise the event behind one error bit for one cycle
  task automatic pulse_error(int bit_index);
    @(negedge clk);
    clear_events();
    if (IS_PE) begin
      unique case (bit_index)
        0: input_events[1].header_drop = 1'b1;
        1: link_events[2].went_down = 1'b1;
        2: link_events[0].crc_error = 1'b1;
        3: output_events[3].entry_drop = 1'b1;
        4: input_events[2].full_drop = 1'b1;
        5: input_events[0].down_drop = 1'b1;
        7: pe_errors.crc_limit = 1'b1;
        8: pe_link_stat[1].mcast_no_allowance_drop = 1'b1;
        default: ;
      endcase
    end else begin
      unique case (bit_index)
        0: host_stat[2].drop = 1'b1;
        1: link_events[3].went_down = 1'b1;
        2: link_events[1].crc_error = 1'b1;
        3: chip_stat.grant_dropped = 1'b1;
        4: fi_errors.loss_declared = 1'b1;
        5: fi_errors.quiet_drop = 1'b1;
        7: fi_errors.crc_limit = 1'b1;
        8: begin
          host_stat[0].drop        = 1'b1;
          host_stat[0].drop_reason = DROP_MALFORMED;
        end
        9: fi_errors.reassembly_timeout = 1'b1;
        10: fi_errors.mcast_room_drop = 1'b1;
        11: fi_errors.plane_queue_over = 1'b1;
        12: fi_errors.credit_violation = 1'b1;
        default: ;
      endcase
    end
    count_cycle(cycle + 1);
    @(negedge clk);
    clear_events();
    repeat (4) @(posedge clk);
  endtask

  task automatic check_error_bits();
    logic [31:0] expected_bits;
    logic        err;
    int          last_bit = IS_PE ? 8 : 12;
    for (int bit_index = 0; bit_index <= last_bit; bit_index++) begin
      if (bit_index == 6) continue;
      if (!IS_PE && bit_index == 0) expected_bits = 32'h1;
      else expected_bits = 32'h1 << bit_index;
      // The malformed drop is also a packet drop
      if (!IS_PE && bit_index == 8) expected_bits |= 32'h1;
      apb_write(16'h014, 32'h0, err);
      pulse_error(bit_index);
      read_expect($sformatf("ERR_STATUS bit %0d set", bit_index), 16'h010, expected_bits);
      expect_eq($sformatf("irq masked for bit %0d", bit_index), 32'(irq), 0);
      apb_write(16'h014, ~(32'h1 << bit_index) & 32'h1FFF & ~expected_bits, err);
      expect_eq($sformatf("irq with other bits enabled for bit %0d", bit_index), 32'(irq), 0);
      apb_write(16'h014, 32'h1 << bit_index, err);
      expect_eq($sformatf("irq enabled for bit %0d", bit_index), 32'(irq), 1);
      apb_write(16'h010, ~(32'h1 << bit_index), err);
      read_expect($sformatf("ERR_STATUS bit %0d kept by a write of zero", bit_index), 16'h010,
                  expected_bits & (32'h1 << bit_index));
      apb_write(16'h010, 32'h1 << bit_index, err);
      read_expect($sformatf("ERR_STATUS bit %0d cleared", bit_index), 16'h010, 0);
      expect_eq($sformatf("irq after clear of bit %0d", bit_index), 32'(irq), 0);
    end

    // The table error bit
    apb_write(16'h200, 32'h0007_0000, err);
    apb_write(16'h20C, 32'h1, err);
    read_expect("ERR_STATUS table bit", 16'h010, 32'h40);
    apb_write(16'h014, 32'h40, err);
    expect_eq("irq for table bit", 32'(irq), 1);
    apb_write(16'h010, 32'h40, err);
    expect_eq("irq after table bit clear", 32'(irq), 0);

    // An event in the cycle of the clearing write keeps its bit set. The CRC
    // event is registered twice before the status, so it is raised two cycles
    // ahead of the access phase.
    apb_write(16'h014, 32'h4, err);
    @(negedge clk);
    link_events[0].crc_error = 1'b1;
    count_cycle(cycle + 1);
    @(negedge clk);
    link_events[0].crc_error = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'h010;
    pwdata = 32'h4;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    read_expect("ERR_STATUS set and cleared in one cycle", 16'h010, 32'h4);
    expect_eq("irq stays for the new event", 32'(irq), 1);
    apb_write(16'h010, 32'h1FFF, err);
    apb_write(16'h014, 32'h0, err);
    read_expect("ERR_STATUS all cleared", 16'h010, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Atomic 64-bit reads
  // ---------------------------------------------------------------------------
  // Preload a VOQ counter just below a carry into its high word through the
  // RAM models, then read the low word, carry, and read the high word.
  task automatic check_atomic_read();
    logic [31:0] data;
    logic        err;
    logic [63:0] start_value = 64'h0000_0001_FFFF_FFF0;
    logic [15:0] addr = VOQ_DEQ_BASE + 16'(8 * hot_queue);
`ifndef ATS_CSR_TB_PE
    dut.u_stats.gen_fi.g_voq[1].u_voq_bank.u_update_ram.gen_flops.mem_q[hot_queue] = start_value;
    dut.u_stats.gen_fi.g_voq[1].u_voq_bank.u_read_ram.gen_flops.mem_q[hot_queue] = start_value;
`endif
    total[addr] = start_value;
    apb_read(addr, data, err);
    expect_eq("preloaded low word", data, 32'hFFFF_FFF0);

    // Carry while the low word is held
    @(negedge clk);
    for (int step = 0; step < 40; step++) begin
      voq_stat.dequeue_valid = 1'b1;
      voq_stat.dequeue_queue = 10'(hot_queue);
      count_cycle(cycle + 1);
      @(negedge clk);
    end
    clear_events();
    repeat (8) @(posedge clk);
    read_expect("high word captured with the low word", addr + 16'd4, 32'h1);
    read_expect("low word after the carry", addr, 32'h0000_0018);
    read_expect("high word after the carry", addr + 16'd4, 32'h2);
    expect_eq("reference after the carry", 32'(total[addr] >> 32), 2);
  endtask

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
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
    read_expect("REFRESH", 16'h030, 4096);
    read_expect("TBL_STATUS", 16'h210, 0);
    if (IS_PE) begin
      for (int weight = 0; weight < 6; weight++)
      read_expect("OUT_WEIGHT", 16'h100 + 16'(4 * weight), 1);
      read_expect("ALPHA", 16'h118, 32'h0024_9249);
      read_expect("MCAST_CAP", 16'h11C, PE_CELLS * 5 / 16 - NUM_LINKS - 16);
      read_expect("HDR_DROP", 16'h304, 0);
    end else begin
      read_expect("SEG_LEN", 16'h100, 16);
      read_expect("IDLE_CLOSE", 16'h104, 512);
      read_expect("VOQ_ALPHA", 16'h108, 1);
      for (int class_index = 0; class_index < 8; class_index++) begin
        read_expect("CLASS_THRESHOLD", 16'h110 + 16'(4 * class_index), VOQ_CELLS);
        read_expect("CLASS_LIMIT", 16'h160 + 16'(4 * class_index), 2048);
      end
      for (int weight = 0; weight < 6; weight++) begin
        read_expect("SCHED_WEIGHT", 16'h130 + 16'(4 * weight), 1);
        read_expect("EGRESS_WEIGHT", 16'h190 + 16'(4 * weight), 1);
      end
      read_expect("REQUEST_WINDOW", 16'h148, 128);
      read_expect("GRANT_LIFETIME", 16'h14C, 2048);
      read_expect("CREDIT_POOL", 16'h150, 44);
      read_expect("TOTAL_LIMIT", 16'h154, 2048);
      read_expect("SOURCE_CAP", 16'h158, 264);
      read_expect("LOSS_TIMEOUT", 16'h180, 4096);
      read_expect("MCAST_TIMEOUT", 16'h184, 4096);
      read_expect("PORT_MAP", 16'h188, 32'hE4);
      read_expect("MCAST_PAUSE", 16'h1A8, 768);
      read_expect("MCAST_RESUME", 16'h1AC, 640);
      read_expect("EPOCH_MIN", 16'h1B0, 1024);
      read_expect("QUIET_TIME", 16'h1B4, 8192);
      read_expect("PKT_DROP", 16'h300, 0);
    end
    read_expect("ENTRY_DROP", 16'h308, 0);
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
    link_state = '0;
    clear_events();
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
    apb_write(16'h010, 32'h1FFF, err);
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

    // Unmapped, read-only and counter writes
    apb_read(16'h0F0, data, err);
    expect_eq("unmapped read pslverr", 32'(err), 1);
    expect_eq("unmapped read data", data, 0);
    apb_write(16'h000, 32'h1234, err);
    expect_eq("read-only write pslverr", 32'(err), 1);
    apb_write(LINK_BASE, 32'h1234, err);
    expect_eq("counter write pslverr", 32'(err), 1);
    apb_read(LINK_BASE + 16'(128 * PORTS), data, err);
    expect_eq("counter beyond the last link pslverr", 32'(err), 1);
    expect_eq("counter beyond the last link data", data, 0);
    apb_read(LINK_BASE + 16'(8 * LINK_FIELDS), data, err);
    expect_eq("link field beyond the last pslverr", 32'(err), 1);
    expect_eq("link field beyond the last data", data, 0);
    if (!IS_PE) begin
      apb_read(VOQ_ENQ_BASE + 16'(8 * QUEUES), data, err);
      expect_eq("queue beyond the last pslverr", 32'(err), 1);
      expect_eq("queue beyond the last data", data, 0);
    end
    read_expect("ID unchanged", 16'h000, {16'h4154, IS_PE ? 8'd2 : 8'd1, 8'd1});

    // Error status and interrupt, bit by bit
    $display("checking error status");
    check_error_bits();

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
    apb_write(16'h010, 32'h1FFF, err);

    // Random events on every counter, with reads while they are counted
    $display("checking counters under random events, reading during updates");
    traffic = TRAFFIC_RANDOM;
    repeat (2000) @(posedge clk);
    for (int port = 0; port < PORTS; port++) begin
      check_counter("link cells sent during updates", link_addr(port, 0), 1'b0);
      check_counter("link entries dropped during updates", link_addr(port, 6), 1'b0);
    end
    if (!IS_PE) begin
      for (int queue = 0; queue < 40; queue++) begin
        int unsigned pick = $urandom_range(0, QUEUES - 1);
        check_counter("VOQ enqueued during updates", VOQ_ENQ_BASE + 16'(8 * pick), 1'b0);
      end
      check_counter("host bytes in during updates", HOST_BASE + 16'd8, 1'b0);
    end else begin
      check_counter("output cells sent during updates", PE_CLASS_BASE + 16'd8, 1'b0);
    end
    traffic = TRAFFIC_OFF;
    repeat (10) @(posedge clk);
    $display("reading every counter");
    check_all_counters(1'b1);
    check_chip_counters();
    check_short_link_counters();

    // One counter of each block on every cycle
    $display("checking back-to-back events on one counter");
    traffic = TRAFFIC_HOT;
    repeat (600) @(posedge clk);
    check_counter("hot link during updates", link_addr(hot_port, 1), 1'b0);
    if (!IS_PE) check_counter("hot VOQ during updates", VOQ_ENQ_BASE + 16'(8 * hot_queue), 1'b0);
    traffic = TRAFFIC_OFF;
    repeat (10) @(posedge clk);
    check_all_counters(1'b1);
    check_chip_counters();

    // Every event source at once
    $display("checking simultaneous events on every counter");
    traffic = TRAFFIC_ALL;
    repeat (600) @(posedge clk);
    traffic = TRAFFIC_OFF;
    repeat (10) @(posedge clk);
    check_all_counters(1'b1);
    check_chip_counters();

    if (!IS_PE) begin
      $display("checking atomic 64-bit reads");
      check_atomic_read();
    end

    // Reset in mid-traffic, then every value is back to reset
    $display("checking reset in mid-traffic");
    traffic = TRAFFIC_RANDOM;
    repeat (100) @(posedge clk);
    rst_n = 1'b0;
    traffic = TRAFFIC_OFF;
    total.delete();
    event_log.delete();
    paused_seen = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (csr_init_done);
    check_reset_values();
    for (int port = 0; port < PORTS; port++) begin
      check_counter("link counter after reset", link_addr(port, 0), 1'b1);
    end

    if (errors != 0 || checks < 500)
      $fatal(1, "csr test failed: %0d errors in %0d checks", errors, checks);
    $display("csr test: %0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
