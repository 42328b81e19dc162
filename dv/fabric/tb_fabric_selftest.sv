// Fabric testbench self-tests

module tb_fabric_selftest;
  import ats_pkg::*;
  import ats_fabric_pkg::*;
  import ats_fabric_bfm_pkg::*;
  import ats_fabric_sb_pkg::*;
  import ats_fabric_selftest_pkg::*;

  localparam int NUM_FI = 4;
  localparam int STREAMS = NUM_FI * PORTS;

  logic clk;
  int errors;
  int seed;
  longint max_cycles;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ats_fabric_ctrl_if ctrl (.clk(clk));

  // The cycle count moves on the falling edge, so it is steady at every rising one
  initial ctrl.cycle = 0;
  always @(negedge clk) ctrl.cycle <= ctrl.cycle + 1;

  // Host streams into and out of the loopback fabric
  ats_axis_if host_in[STREAMS] (.clk(clk));
  ats_axis_if host_out[STREAMS] (.clk(clk));
  virtual ats_axis_if host_in_vif [STREAMS];
  virtual ats_axis_if host_out_vif[STREAMS];
  logic [STOP_BITS-1:0] stop_vector;

  for (genvar i = 0; i < STREAMS; i++) begin : g_stream
    assign host_in[i].rst_n  = ctrl.fi_rst_n[i/PORTS];
    assign host_out[i].rst_n = ctrl.fi_rst_n[i/PORTS];
    assign host_in[i].stop = stop_vector;
    assign host_out[i].stop = '0;
    initial begin
      host_in_vif[i] = host_in[i];
      host_out_vif[i] = host_out[i];
      host_in[i].tvalid = 1'b0;
      host_in[i].tready = 1'b0;
      host_out[i].tvalid = 1'b0;
      host_out[i].tready = 1'b0;
    end

    ats_top_axis_chk #(
        .EGRESS(1'b0)
    ) u_in_chk (
        .clk   (clk),
        .rst_n (ctrl.fi_rst_n[i/PORTS]),
        .tvalid(host_in[i].tvalid),
        .tready(host_in[i].tready),
        .tdata (host_in[i].tdata),
        .tkeep (host_in[i].tkeep),
        .tlast (host_in[i].tlast),
        .tuser (host_in[i].tuser)
    );

    ats_top_axis_chk #(
        .EGRESS(1'b1)
    ) u_out_chk (
        .clk   (clk),
        .rst_n (ctrl.fi_rst_n[i/PORTS]),
        .tvalid(host_out[i].tvalid),
        .tready(host_out[i].tready),
        .tdata (host_out[i].tdata),
        .tkeep (host_out[i].tkeep),
        .tlast (host_out[i].tlast),
        .tuser (host_out[i].tuser)
    );
  end

  // APB master against the register block model
  ats_apb_if apb (.clk(clk));
  assign apb.rst_n = ctrl.fi_rst_n[0];

  ats_fabric_apb_model u_apb_model (
      .clk    (clk),
      .rst_n  (apb.rst_n),
      .psel   (apb.psel),
      .penable(apb.penable),
      .pwrite (apb.pwrite),
      .paddr  (apb.paddr),
      .pwdata (apb.pwdata),
      .prdata (apb.prdata),
      .pready (apb.pready),
      .pslverr(apb.pslverr),
      .irq    (apb.irq)
  );

  ats_top_apb_chk u_apb_chk (
      .clk    (clk),
      .rst_n  (apb.rst_n),
      .psel   (apb.psel),
      .penable(apb.penable),
      .pwrite (apb.pwrite),
      .paddr  (apb.paddr),
      .pwdata (apb.pwdata),
      .pstrb  (apb.pstrb),
      .prdata (apb.prdata),
      .pready (apb.pready),
      .pslverr(apb.pslverr),
      .irq    (apb.irq)
  );

  // One link lane between two testbench endpoints
  localparam int LINK_PHASE = 3;
  ats_pcs_if lane (.clk(clk));

  ats_top_pcs_chk #(
      .PHASE(LINK_PHASE)
  ) u_pcs_chk (
      .clk  (clk),
      .rst_n(ctrl.fi_rst_n[1]),
      .beat (lane.tx_beat)
  );

  // Watchdog
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    wait (ctrl.cycle >= max_cycles);
    $display("ERROR: cycle watchdog at %0d cycles in %s", ctrl.cycle, test_name);
    $fatal(1, "TEST FAILED");
  end

  task automatic fail(string text);
    errors++;
    $display("ERROR: [%0d] %s", ctrl.cycle, text);
  endtask

  task automatic check(bit condition, string text);
    if (!condition) fail(text);
  endtask

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_all();
    ctrl.fi_rst_n <= '0;
    ctrl.pe_rst_n <= '0;
    cycles(5);
    ctrl.fi_rst_n <= '1;
    ctrl.pe_rst_n <= '1;
    cycles(3);
  endtask

  int latency_set[2] = '{16, 3};

  // Loopback fabric and testbench hosts around it
  ats_fab_host_source sources[STREAMS];
  ats_fab_host_sink sinks[STREAMS];
  ats_fab_host_sink loop_in[STREAMS];
  ats_fab_host_source loop_out[STREAMS];
  ats_fab_random rng;

  function automatic void build_hosts(ats_fab_model config_model, ats_fab_loopback loopback,
                                      ats_fab_scoreboard sb);
    for (int i = 0; i < STREAMS; i++) begin
      sources[i] = new(
          $sformatf(
              "host%0d.%0d", i / PORTS, i % PORTS
          ),
          i / PORTS,
          i % PORTS,
          host_in_vif[i],
          ctrl,
          seed * 100 + i
      );
      sinks[i] = new(
          $sformatf(
              "host%0d.%0d", i / PORTS, i % PORTS
          ),
          i / PORTS,
          i % PORTS,
          host_out_vif[i],
          ctrl,
          seed * 100 + 50 + i
      );
      loop_in[i] = new(
          $sformatf(
              "loop%0d.%0d", i / PORTS, i % PORTS
          ),
          i / PORTS,
          i % PORTS,
          host_in_vif[i],
          ctrl,
          seed * 100 + 70 + i
      );
      loop_out[i] = new(
          $sformatf(
              "loop%0d.%0d", i / PORTS, i % PORTS
          ),
          i / PORTS,
          i % PORTS,
          host_out_vif[i],
          ctrl,
          seed * 100 + 90 + i
      );

      // The loopback stands for the FI, which stays closed until its logic
      // leaves reset
      loop_in[i].reset_hold = 2;
      loop_out[i].reset_hold = 2;
      loopback.out.push_back(loop_out[i]);
    end
  endfunction

  bit hosts_started;

  task automatic start_hosts();
    if (hosts_started) return;
    hosts_started = 1'b1;
    for (int i = 0; i < STREAMS; i++) begin
      fork
        automatic int k = i;
        begin
          sources[k].run();
        end
        begin
          sinks[k].run();
        end
        begin
          loop_in[k].run();
        end
        begin
          loop_out[k].run();
        end
      join_none
    end
  endtask

  function automatic void attach(ats_fab_scoreboard sb, ats_fab_loopback loopback);
    for (int i = 0; i < STREAMS; i++) begin
      sources[i].listener = sb.ingress;
      sinks[i].listener = sb;
      loop_in[i].listener = loopback;
      loopback.out[i] = loop_out[i];
    end
  endfunction

  // Wait to_cycle every host and the loopback have gone quiet
  task automatic drain(ats_fab_scoreboard sb, int limit);
    int quiet;
    quiet = 0;
    for (int i = 0; i < limit && quiet < 50; i++) begin
      bit busy;
      @(posedge clk);
      busy = 1'b0;
      for (int k = 0; k < STREAMS; k++) begin
        if (!sources[k].idle() || !loop_out[k].idle()) busy = 1'b1;
        if (sinks[k].current != null || loop_in[k].current != null) busy = 1'b1;
      end
      quiet = busy ? 0 : quiet + 1;
    end
    check(quiet >= 50, "hosts still busy at the end of the drain");
  endtask

  function automatic ats_fab_packet random_packet(int fi, int port, int num_fi, bit with_bad);
    ats_fab_packet pkt;
    packet_kind_e kind;
    int length;
    int dest;
    bit mcast;
    kind = PKT_GOOD;
    if (with_bad && rng.chance(150)) kind = packet_kind_e'(rng.range(1, 6));
    length = rng.chance(300) ? rng.range(64, 300) : rng.range(64, 9216);
    mcast  = rng.chance(150);
    dest   = mcast ? rng.range(0, 2) : rng.range(0, num_fi - 1);
    case (kind)
      PKT_SHORT: length = rng.range(1, 63);
      PKT_LONG: length = rng.range(9217, 9300);
      PKT_MID_PARTIAL: if (length < 65) length = 65;
      PKT_BAD_DEST: begin
        mcast = 1'b0;
        dest  = rng.range(num_fi, 63);
      end
      default: ;
    endcase
    pkt = new(fi, port, rng.range(0, 7), mcast, dest, length, kind);
    return pkt;
  endfunction

  // ---------------------------------------------------------------------------
  // Host models through the loopback fabric
  // ---------------------------------------------------------------------------
  task automatic test_bfm();
    ats_fab_model model;
    ats_fab_loopback loopback;
    ats_fab_scoreboard sb;
    int per_port;
    longint start;
    int beats;
    real rate;

    model = new(NUM_FI, 4);
    model.port_map[1] = 8'h1B;
    model.port_map[2] = 8'h4E;
    model.group_members[0] = 64'hF;
    model.group_members[1] = 64'h5;
    model.group_members[2] = 64'h0;
    loopback = new(model);
    sb = new("bfm", model);
    build_hosts(model, loopback, sb);
    attach(sb, loopback);
    start_hosts();
    reset_all();

    // Random traffic, gaps, rates and tready on both sides
    if (!$value$plusargs("packets=%d", per_port)) per_port = 12;
    $display("[%0d] bfm: %0d packets on each of %0d host ports", ctrl.cycle, per_port, STREAMS);
    for (int i = 0; i < STREAMS; i++) begin
      sources[i].rate_permille = rng.range(300, 1000);
      sources[i].gap_min = 0;
      sources[i].gap_max = rng.range(0, 20);
      sinks[i].set_ready(READY_RANDOM, rng.range(300, 1000));
      loop_in[i].set_ready(i % 3 == 0 ? READY_ON_OFF : READY_RANDOM, rng.range(400, 1000),
                           rng.range(1, 9), rng.range(1, 9));
      for (int n = 0; n < per_port; n++)
      sources[i].send(random_packet(i / PORTS, i % PORTS, NUM_FI, 1'b1));
    end
    drain(sb, 300000);
    void'(sb.final_check());
    check(sb.mismatches == 0, $sformatf("scoreboard reports %0d mismatches", sb.mismatches));
    check(sb.packets_sent == per_port * STREAMS, $sformatf(
          "%0d packets sent, expected %0d", sb.packets_sent, per_port * STREAMS));
    check(sb.copies_delivered == sb.copies_expected && sb.copies_expected > 0, $sformatf(
          "%0d of %0d copies delivered", sb.copies_delivered, sb.copies_expected));
    check(sb.packets_dropped > 0, "no packet broke a drop rule");
    for (int fi = 0; fi < NUM_FI; fi++)
      check(loopback.drops[fi] == sb.drops_per_fi[fi], $sformatf(
            "fi%0d: loopback dropped %0d from the transfers, model dropped %0d",
            fi,
            loopback.drops[fi],
            sb.drops_per_fi[fi]
            ));

    // Offered rate of one source with tready always high
    sinks[0].set_ready(READY_ALWAYS);
    loop_in[0].set_ready(READY_ALWAYS);
    sources[0].rate_permille = 868;
    sources[0].gap_max = 0;
    for (int n = 0; n < 40; n++) begin
      ats_fab_packet pkt;
      pkt = new(0, 0, 0, 1'b0, 1, 9216);
      sources[0].send(pkt);
    end
    cycles(20);
    start = ctrl.cycle;
    beats = 0;
    repeat (4000) begin
      @(posedge clk);
      if (host_in[0].tvalid && host_in[0].tready) beats++;
    end
    rate = real'(beats) / 4000.0;
    $display("[%0d] bfm: source at 868 per mille sent on %.4f of %0d cycles", ctrl.cycle, rate,
             ctrl.cycle - start);
    check(rate > 0.863 && rate < 0.873, $sformatf("offered rate %.4f, expected 0.868", rate));
    sources[0].flush();
    drain(sb, 200000);
    void'(sb.final_check());
    check(sb.mismatches == 0, "mismatches after the rate check");
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard against planted faults
  // ---------------------------------------------------------------------------
  task automatic test_scoreboard();
    ats_fab_model model;
    ats_fab_loopback loopback;
    ats_fab_scoreboard sb;
    plant_e plants[$];
    int expected_mismatches[plant_e];
    int expected_allowed[plant_e];
    string expected_kind[plant_e];
    bit planted_fatal;

    planted_fatal = $test$plusargs("planted_fatal");
    plants = '{
        PLANT_NONE,
        PLANT_CORRUPT,
        PLANT_DROP,
        PLANT_DUPLICATE,
        PLANT_SWAP,
        PLANT_PORT,
        PLANT_USER,
        PLANT_FI,
        PLANT_EXPOSED_DROP
    };
    expected_mismatches = '{
        PLANT_NONE: 0,
        PLANT_CORRUPT: 1,
        PLANT_DROP: 1,
        PLANT_DUPLICATE: 1,
        PLANT_SWAP: 1,
        PLANT_PORT: 1,
        PLANT_USER: 1,
        PLANT_FI: 2,
        PLANT_EXPOSED_DROP: 0
    };
    foreach (expected_mismatches[p]) expected_allowed[p] = (p == PLANT_EXPOSED_DROP);
    expected_kind = '{
        PLANT_NONE: "",
        PLANT_CORRUPT: "data",
        PLANT_DROP: "lost",
        PLANT_DUPLICATE: "duplicate",
        PLANT_SWAP: "order",
        PLANT_PORT: "port",
        PLANT_USER: "tuser",
        PLANT_FI: "misrouted",
        PLANT_EXPOSED_DROP: ""
    };
    if (planted_fatal) plants = '{PLANT_CORRUPT};

    model = new(NUM_FI, 4);
    loopback = new(model);
    sb = new("planted", model);
    build_hosts(model, loopback, sb);
    start_hosts();
    reset_all();
    foreach (plants[p]) begin
      sb = new($sformatf("plant %s", plants[p].name()), model);
      loopback = new(model);
      loopback.out.delete();
      for (int i = 0; i < STREAMS; i++) loopback.out.push_back(loop_out[i]);
      loopback.plant = plants[p];
      loopback.plant_at = 6;
      attach(sb, loopback);
      for (int n = 0; n < 14; n++) begin
        ats_fab_packet pkt;
        pkt = new(0, 0, 2, 1'b0, 1, rng.range(64, 2000));
        sources[0].send(pkt);
      end
      drain(sb, 100000);
      if (plants[p] == PLANT_EXPOSED_DROP) begin
        ats_fab_cell_record record;
        record = new();
        record.fault = "planted";
        record.beats[0] = '0;
        record.beats[0][52:49] = 4'd1;
        record.beats[0][255:128] = {96'h0, loopback.planted_packet.raw_data[0][31:0]};
        sb.expose_cell(record, "planted lane");
      end
      void'(sb.final_check());
      $display("[%0d] scoreboard: plant %s gave %0d mismatches and %0d allowed losses", ctrl.cycle,
               plants[p].name(), sb.mismatches, sb.losses_allowed);
      if (planted_fatal) begin
        check(sb.mismatches == 0, $sformatf("scoreboard reports %0d mismatches", sb.mismatches));
      end else begin
        // A packet sent to the wrong port may also overtake or be overtaken
        if (plants[p] == PLANT_PORT)
          check(sb.mismatches >= 1 && sb.mismatches <= 2 && sb.count_of("order"
                ) == sb.mismatches - 1, $sformatf(
                "plant %s: %0d mismatches, expected the port and at most one order",
                plants[p].name(),
                sb.mismatches
                ));
        else
          check(sb.mismatches == expected_mismatches[plants[p]], $sformatf(
                "plant %s: %0d mismatches, expected %0d",
                plants[p].name(),
                sb.mismatches,
                expected_mismatches[plants[p]]
                ));
        if (expected_kind[plants[p]] != "")
          check(sb.count_of(expected_kind[plants[p]]) == 1, $sformatf(
                "plant %s: %0d mismatches of kind %s, expected 1",
                plants[p].name(),
                sb.count_of(
                    expected_kind[plants[p]]
                ),
                expected_kind[plants[p]]
                ));
        check(sb.losses_allowed == expected_allowed[plants[p]], $sformatf(
              "plant %s: %0d allowed losses, expected %0d",
              plants[p].name(),
              sb.losses_allowed,
              expected_allowed[plants[p]]
              ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // APB master against the register model
  // ---------------------------------------------------------------------------
  task automatic test_apb();
    ats_fab_apb_master master;
    logic [31:0] data;
    logic [31:0] data1;
    bit slverr;
    bit ok;
    bit error;

    master = new("model", apb);
    master.idle();
    reset_all();

    // Access in the first cycle after reset
    ctrl.fi_rst_n[0] <= 1'b0;
    cycles(3);
    ctrl.fi_rst_n[0] <= 1'b1;
    cycles(2);
    master.access(1'b0, REG_ID, 0, data, slverr);
    check(data == ID_FI && !slverr, $sformatf("first read of ID gave %h, pslverr %0d", data, slverr
          ));
    master.expect_read(REG_STATUS, 0, 1);

    // Table command during initialization is refused
    master.write(REG_TBL_ADDR, 32'h0001_0005);
    master.write(REG_TBL_CMD, 1);
    master.expect_read(REG_TBL_STATUS, 2);
    master.poll(REG_STATUS, 1, 1, 100, ok);
    check(ok, "INIT_DONE never read as 1");

    // Registers, unmapped addresses and read-only writes
    master.write(REG_NODE_ID, 32'hFFFF_FF2A);
    master.expect_read(REG_NODE_ID, 32'h2A);
    master.access(1'b0, 16'h0FC, 0, data, slverr);
    check(slverr && data == 0, "unmapped read did not give zero with pslverr");
    master.access(1'b1, REG_ID, 32'h1234, data, slverr);
    check(slverr, "write to ID did not give pslverr");
    master.expect_read(REG_ID, ID_FI);
    check(master.errors == 0, $sformatf("%0d master errors", master.errors));

    // Table round trips
    for (int i = 0; i < 8; i++)
      master.table_write(TBL_GROUP, 100 * i + 3, 32'hA5A5_0000 + i, 32'h5A5A_0000 + i);
    for (int i = 0; i < 8; i++) begin
      master.table_read(TBL_GROUP, 100 * i + 3, data, data1);
      check(data == 32'hA5A5_0000 + i && data1 == 32'h5A5A_0000 + i, $sformatf(
            "group %0d read back %h %h", 100 * i + 3, data1, data));
    end

    // Command while busy, and a bad index
    master.write(REG_TBL_ADDR, 32'h0001_0007);
    master.write(REG_TBL_CMD, 1);
    master.write(REG_TBL_CMD, 1);
    master.expect_read(REG_TBL_STATUS, 3);
    master.poll(REG_TBL_STATUS, 1, 0, 20, ok);
    master.table_command(TBL_ROUTE, 9, 1'b1, 0, 0, error);
    check(error, "route entry 9 of 4 was not refused");

    // Error status is write one to clear, and drives irq when enabled
    master.expect_read(REG_ERR_STATUS, 32'h40);
    check(!apb.irq, "irq high with no error enabled");
    master.write(REG_ERR_ENABLE, 32'h40);
    cycles(1);
    check(apb.irq, "irq low with an enabled error");
    master.write(REG_ERR_STATUS, 32'h40);
    master.expect_read(REG_ERR_STATUS, 0);
    check(!apb.irq, "irq high after the error was cleared");
    check(master.errors == 0, $sformatf("%0d master errors", master.errors));
    $display("[%0d] apb: %0d accesses", ctrl.cycle, master.accesses);
  endtask

  // ---------------------------------------------------------------------------
  // Link lane between two testbench endpoints
  // ---------------------------------------------------------------------------
  task automatic test_link();
    ats_fab_lane model_lane;
    ats_fab_pcs_sender sender;
    ats_fab_pcs_receiver receiver;
    int latency;
    int cells;
    int good;
    int controls;
    int mismatched;
    longint from;
    longint to_cycle;
    int faulted_before;
    longint phase_start;
    logic [7:0] message[9];

    // CRC check value of "123456789"
    message = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    begin
      logic [31:0] crc;
      crc = 32'hFFFF_FFFF;
      foreach (message[i]) crc = crc32_update(crc, message[i]);
      check(~crc == 32'hCBF4_3926, $sformatf("CRC-32 check value %h", ~crc));
    end

    ctrl.fi_rst_n <= '0;
    cycles(3);
    ctrl.fi_rst_n <= '1;
    model_lane = new("selftest lane", lane, ctrl, 16);
    sender = new(lane, ctrl, LINK_PHASE, seed);
    receiver = new(lane, ctrl);

    // The checker's frame starts in the first cycle out of reset
    sender.origin = ctrl.cycle + 2;
    fork
      sender.run();
      model_lane.run();
      receiver.run();
    join_none

    // Clean run at two latencies: every beat arrives latency + 1 edges later
    foreach (latency_set[l]) begin
      latency = latency_set[l];
      model_lane.latency = latency;
      cycles(latency + 2);
      sender.cells_to_send = 40;
      cells = sender.cells_sent;
      good = receiver.cells_good;
      controls = receiver.controls_good;
      begin
        longint start;
        start = ctrl.cycle;
        cycles(40 * 9 + 200);
        mismatched = 0;
        foreach (sender.sent_beat[c]) begin
          if (c < start || c + latency + 1 >= ctrl.cycle) continue;
          if (!receiver.seen_beat.exists(
                  c + latency + 1
              ) || receiver.seen_beat[c+latency+1] != sender.sent_beat[c])
            mismatched++;
        end
      end
      check(mismatched == 0, $sformatf(
            "latency %0d: %0d beats not seen %0d cycles later", latency, mismatched, latency + 1));
      check(receiver.cells_good - good == sender.cells_sent - cells, $sformatf(
            "latency %0d: %0d good cells of %0d",
            latency,
            receiver.cells_good - good,
            sender.cells_sent - cells
            ));
      check(
          receiver.cells_bad_crc == 0 && receiver.controls_bad_crc == 0 && receiver.cells_cut == 0,
          "clean run saw a fault");
      $display("[%0d] link: latency %0d, %0d cells and %0d control beats through", ctrl.cycle,
               latency, receiver.cells_good - good, receiver.controls_good - controls);
    end

    // Dropped and corrupted cells and control beats. A dropped control beat
    // that was a cell's pause cuts that cell as well.
    cells = sender.cells_sent;
    good = receiver.cells_good;
    controls = receiver.controls_good;
    begin
      int cut;
      int corrupted;
      cut = model_lane.cells_cut;
      corrupted = model_lane.cells_corrupted;
      phase_start = ctrl.cycle;

      // Arm the knobs between edges, so that they act from the beats sent at
      // phase_start on
      @(negedge clk);
      model_lane.drop_cells = 2;
      model_lane.corrupt_cells = 3;
      model_lane.drop_controls = 2;
      model_lane.corrupt_controls = 3;
      sender.cells_to_send = 30;
      cycles(30 * 9 + 200);
      cut = model_lane.cells_cut - cut;
      corrupted = model_lane.cells_corrupted - corrupted;
      check(receiver.cells_good - good == sender.cells_sent - cells - 2 - corrupted - cut,
            $sformatf(
            "%0d good cells of %0d sent with %0d faulted",
            receiver.cells_good - good,
            sender.cells_sent - cells,
            2 + corrupted + cut
            ));
      check(receiver.cells_bad_crc == corrupted, $sformatf(
            "%0d cells failed the CRC, lane corrupted %0d", receiver.cells_bad_crc, corrupted));
      check(receiver.cells_cut == cut, $sformatf(
            "receiver cut %0d cells, lane cut %0d", receiver.cells_cut, cut));
      check(receiver.controls_bad_crc == 3, $sformatf(
            "%0d control beats failed the CRC, expected 3", receiver.controls_bad_crc));
      begin
        int sent;
        int seen;
        sent = 0;
        seen = 0;
        foreach (sender.sent_beat[c])
        if (c >= phase_start && c < ctrl.cycle - latency - 1 && sender.sent_beat[c].control) sent++;
        foreach (receiver.seen_beat[c])
        if (c >= phase_start + latency + 1 && c < ctrl.cycle && receiver.seen_beat[c].control)
          seen++;
        check(seen == sent - 2, $sformatf(
              "%0d control beats arrived of %0d sent with 2 dropped", seen, sent));
      end
      check(model_lane.faulted.size() == 2 + corrupted + cut, $sformatf(
            "lane recorded %0d faulted cells, expected %0d",
            model_lane.faulted.size(),
            2 + corrupted + cut
            ));
      check(corrupted <= 3 && cut <= 2 && corrupted + cut >= 3, $sformatf(
            "%0d cut and %0d corrupted by 3 corruptions and 2 dropped control beats", cut, corrupted
            ));
      faulted_before = model_lane.faulted.size();
    end

    // Tail-and-head cells and a sequence match
    sender.straddle_every = 4;
    model_lane.corrupt_straddle = 1;
    model_lane.drop_seq = (sender.next_seq + 9) % 4096;
    sender.cells_to_send = 20;
    cycles(20 * 9 + 200);
    check(model_lane.faulted.size() == faulted_before + 2, $sformatf(
          "lane recorded %0d faulted cells, expected %0d",
          model_lane.faulted.size(),
          faulted_before + 2
          ));
    if (model_lane.faulted.size() == faulted_before + 2) begin
      header_fields_t h5;
      header_fields_t h6;
      h5 = model_lane.faulted[faulted_before].header();
      h6 = model_lane.faulted[faulted_before+1].header();
      check(
          h5.cont && h5.num_chunks == 10 && model_lane.faulted[faulted_before].fault == "corrupted" ||
            h6.cont && h6.num_chunks == 10 && model_lane.faulted[faulted_before+1].fault == "corrupted",
          "the corrupted cell does not hold a tail and a head");
      check(h5.seq == (sender.next_seq - 11) % 4096 || h6.seq == (sender.next_seq - 11) % 4096,
            "the dropped cell is not the one with the chosen sequence number");
    end
    check(receiver.cells_bad_crc == model_lane.cells_corrupted, $sformatf(
          "%0d cells failed the CRC, lane corrupted %0d",
          receiver.cells_bad_crc,
          model_lane.cells_corrupted
          ));

    // Lock loss: lock low and no beats inside the window, and cut cells
    from = ctrl.cycle + 100;
    to_cycle = from + 77;
    model_lane.set_down(from, to_cycle);
    sender.cells_to_send = 40;
    cycles(40 * 9 + 300);
    mismatched = 0;
    for (longint c = from - 20; c < to_cycle + 20; c++) begin
      bit expect_lock;
      expect_lock = !(c >= from && c < to_cycle);
      if (!receiver.seen_lock.exists(c) || receiver.seen_lock[c] != expect_lock) mismatched++;
      if (!expect_lock && receiver.seen_beat.exists(c)) mismatched++;
    end
    check(mismatched == 0, $sformatf(
          "%0d cycles with the wrong lock or a beat in the window", mismatched));
    check(model_lane.beats_blanked > 0, "no beat was lost in the lock window");
    check(
        receiver.cells_good + receiver.cells_bad_crc ==
          model_lane.cells_in - model_lane.cells_dropped - model_lane.cells_cut,
        $sformatf(
        "%0d cells arrived good or bad, lane passed %0d of %0d",
        receiver.cells_good + receiver.cells_bad_crc,
        model_lane.cells_in - model_lane.cells_dropped - model_lane.cells_cut,
        model_lane.cells_in
        ));
    check(receiver.cells_cut + receiver.stray_beats > 0 || model_lane.cells_cut == 0,
          "lane cut cells that the receiver did not see cut");
    $display("[%0d] link: %s", ctrl.cycle, model_lane.counts());
    $display("[%0d] link: receiver %0d good cells, %0d bad, %0d cut, %0d stray beats", ctrl.cycle,
             receiver.cells_good, receiver.cells_bad_crc, receiver.cells_cut, receiver.stray_beats);
  endtask

  // ---------------------------------------------------------------------------
  // Link model controls for the counterexample tests
  // ---------------------------------------------------------------------------
  task automatic test_link_controls();
    ats_fab_lane model_lane;
    ats_fab_pcs_sender sender;
    ats_fab_pcs_receiver receiver;
    ats_fab_cell_rule drop_rule;
    ats_fab_cell_rule hold_rule;
    ats_fab_entry_rule entry_rule;
    int latency;
    int good;
    int sent;
    int target;
    int bad_controls;
    int first_session;
    longint from;

    ctrl.fi_rst_n <= '0;
    cycles(3);
    ctrl.fi_rst_n <= '1;
    latency = 16;
    model_lane = new("selftest lane", lane, ctrl, latency);
    sender = new(lane, ctrl, LINK_PHASE, seed);
    receiver = new(lane, ctrl);
    sender.origin = ctrl.cycle + 2;
    fork
      sender.run();
      model_lane.run();
      receiver.run();
    join_none
    cycles(latency + 2);

    // Drop the cell with one sequence number
    target = (sender.next_seq + 7) % 4096;
    drop_rule = new(CELL_DROP, -1, -1, -1, target);
    model_lane.rules.push_back(drop_rule);
    good = receiver.cells_good;
    sent = sender.cells_sent;
    sender.cells_to_send = 20;
    cycles(20 * 9 + 200);
    check(drop_rule.fired && drop_rule.fired_seq == target, $sformatf(
          "drop rule fired %0d on number %0d, expected %0d", drop_rule.fired, drop_rule.fired_seq,
          target));
    check(receiver.cells_good - good == sender.cells_sent - sent - 1, $sformatf(
          "%0d good cells of %0d sent with one dropped", receiver.cells_good - good,
          sender.cells_sent - sent));
    foreach (receiver.good_headers[i])
    check(decode_header(receiver.good_headers[i]).seq != target, "the dropped cell arrived");
    $display("[%0d] link controls: cell %0d dropped", ctrl.cycle, target);

    // Hold one cell for 300 cycles, with its flow's later cells behind it
    target = (sender.next_seq + 5) % 4096;
    hold_rule = new(CELL_HOLD, -1, -1, -1, target, 0, 300, 1'b1);
    model_lane.rules.push_back(hold_rule);
    good = receiver.cells_good;
    sent = sender.cells_sent;
    bad_controls = receiver.controls_bad_crc;
    sender.cells_to_send = 30;
    cycles(30 * 9 + 300 + 400);
    check(hold_rule.fired && hold_rule.released_cycle >= hold_rule.fired_cycle + 300 + latency,
          $sformatf(
          "cell %0d held from cycle %0d to %0d, expected 300 cycles", target,
          hold_rule.fired_cycle, hold_rule.released_cycle));
    check(model_lane.held_count() == 0, "cells still held");
    check(receiver.cells_good - good == sender.cells_sent - sent, $sformatf(
          "%0d good cells of %0d sent with one held", receiver.cells_good - good,
          sender.cells_sent - sent));
    check(receiver.cells_bad_crc == 0 && receiver.cells_cut == 0 && receiver.stray_beats == 0 &&
            receiver.controls_bad_crc == bad_controls, "a held cell broke the framing");
    begin
      header_fields_t held;
      int position;
      int flow_last;
      position = -1;
      foreach (receiver.good_headers[i])
      if (decode_header(receiver.good_headers[i]).seq == target) position = i;
      check(position >= 0, "the held cell never arrived");
      if (position >= 0) begin
        held = decode_header(receiver.good_headers[position]);
        check(receiver.good_cycles[position] >= hold_rule.fired_cycle + 300 + latency + 7, $sformatf(
              "the held cell arrived at cycle %0d, %0d after it was sent",
              receiver.good_cycles[position], receiver.good_cycles[position] -
              hold_rule.fired_cycle));

        // Its flow keeps its order, and it starts in a slot of the phase
        flow_last = -1;
        foreach (receiver.good_headers[i]) begin
          header_fields_t h;
          h = decode_header(receiver.good_headers[i]);
          if (ats_fab_lane::flow_of(h) != ats_fab_lane::flow_of(held)) continue;
          if (flow_last >= 0)
            check(h.seq > flow_last || flow_last - h.seq > 2048, $sformatf(
                  "cell %0d of the held flow arrived after cell %0d", h.seq, flow_last));
          flow_last = h.seq;
        end
        foreach (receiver.seen_beat[c]) begin
          int slot;
          if (!receiver.seen_beat[c].sop || receiver.seen_beat[c].control) continue;
          if (receiver.seen_beat[c].data[127:0] != receiver.good_headers[position]) continue;
          slot = int'((c - latency - 1 - sender.origin) % 33);
          check(slot != 32 && slot % 8 == LINK_PHASE, $sformatf(
                "the held cell starts in frame slot %0d, outside phase %0d", slot, LINK_PHASE));
        end
      end
    end
    $display("[%0d] link controls: cell %0d held %0d cycles, %0d cells held in all", ctrl.cycle,
             target, hold_rule.released_cycle - hold_rule.fired_cycle, model_lane.cells_held);

    // Delay the session entries of FI 5 by 200 cycles
    model_lane.delay_session_src = 5;
    model_lane.delay_session_cycles = 200;
    bad_controls = receiver.controls_bad_crc;
    from = ctrl.cycle;
    sender.session_src = 5;
    sender.session_every = 4;
    cycles(120 * 33);
    sender.session_src = -1;
    cycles(600);
    begin
      longint arrived[int];
      int late;
      int missing;
      foreach (receiver.seen_beat[c]) begin
        if (c < from || !receiver.seen_beat[c].control) continue;
        for (int k = 0; k < 4; k++) begin
          ctrl_entry_t entry;
          addr_entry_t addressed;
          entry = receiver.seen_beat[c].data[56*k+:56];
          addressed = entry.body;
          if (!session_entry(entry) || addressed.src_fi != 6'd5 || addressed.dst_fi != 6'd1)
            continue;
          arrived[int'(addressed.payload)] = c;
        end
      end
      late = 0;
      missing = 0;
      foreach (sender.session_sent_at[n]) begin
        if (!arrived.exists(n)) missing++;
        else if (arrived[n] < sender.session_sent_at[n] + 200 + latency + 1 ||
                 arrived[n] > sender.session_sent_at[n] + 200 + latency + 1 + 66)
          late++;
      end
      check(sender.sessions_sent >= 20, $sformatf("only %0d session entries sent",
                                                   sender.sessions_sent));
      check(missing == 0 && late == 0, $sformatf(
            "%0d session entries missing and %0d outside 200 to 266 cycles late, of %0d",
            missing, late, sender.sessions_sent));
      check(receiver.controls_bad_crc == bad_controls, "a beat with a moved entry failed its CRC");
      $display("[%0d] link controls: %0d session entries delayed", ctrl.cycle,
               model_lane.entries_delayed);
    end

    // Take out FI 6's session entries with ACK for 1,000 cycles from the first
    entry_rule = new(6, 1, 1'b1, 1000);
    model_lane.entry_rules.push_back(entry_rule);
    bad_controls = receiver.controls_bad_crc;
    from = ctrl.cycle;
    first_session = sender.sessions_sent;
    sender.session_src = 6;
    sender.session_flags = 3'b011;
    sender.session_every = 4;
    cycles(80 * 33);
    sender.session_src = -1;
    sender.session_flags = 3'b001;
    cycles(200);
    begin
      bit arrived[int];
      int wrong;
      int dropped;
      longint offset;
      foreach (receiver.seen_beat[c]) begin
        if (c < from || !receiver.seen_beat[c].control) continue;
        for (int k = 0; k < 4; k++) begin
          ctrl_entry_t entry;
          addr_entry_t addressed;
          entry = receiver.seen_beat[c].data[56*k+:56];
          addressed = entry.body;
          if (!session_entry(entry) || addressed.src_fi != 6'd6) continue;
          arrived[int'(addressed.payload)] = 1'b1;
        end
      end
      // The first entry sent armed the rule, which sees each entry a fixed
      // number of cycles after the sender built it
      wrong = 0;
      dropped = 0;
      offset = entry_rule.first_cycle - sender.session_sent_at[first_session];
      for (int n = first_session; n < sender.sessions_sent; n++) begin
        bit in_window;
        in_window = sender.session_sent_at[n] + offset < entry_rule.first_cycle + 1000;
        if (in_window) dropped++;
        if (in_window == arrived.exists(n)) wrong++;
      end
      check(dropped > 0 && dropped < sender.sessions_sent - first_session, $sformatf(
            "%0d of %0d session entries sent inside the window", dropped,
            sender.sessions_sent - first_session));
      check(wrong == 0, $sformatf(
            "%0d session entries arrived inside the window or were lost outside it", wrong));
      check(model_lane.entries_dropped == dropped, $sformatf(
            "%0d entries taken out, %0d sent inside the window", model_lane.entries_dropped,
            dropped));
      check(receiver.controls_bad_crc == bad_controls, "a beat with an entry taken out failed its CRC");
      $display("[%0d] link controls: %0d session entries with ACK taken out", ctrl.cycle,
               model_lane.entries_dropped);
    end

    // Put a built cell and a corrupted copy on an idle line
    begin
      logic [255:0] beats[8];
      int bad;
      int found;
      int broken;
      good = receiver.cells_good;
      bad = receiver.cells_bad_crc;
      broken = receiver.cells_cut + receiver.stray_beats;
      unicast_cell(2, 1, 3, 1, 77, 32'h00AB_0000, 200, beats);
      model_lane.inject_cell(beats);
      beats[3][40] = !beats[3][40];
      model_lane.inject_cell(beats);
      cycles(300);
      check(model_lane.cells_injected == 2 && model_lane.injected_waiting() == 0, $sformatf(
            "%0d built cells put on the line", model_lane.cells_injected));
      check(receiver.cells_good - good == 1 && receiver.cells_bad_crc - bad == 1, $sformatf(
            "%0d good and %0d bad cells of the two built ones", receiver.cells_good - good,
            receiver.cells_bad_crc - bad));
      found = 0;
      for (int i = good; i < receiver.good_headers.size(); i++)
      if (decode_header(receiver.good_headers[i]).seq == 77 &&
          decode_header(receiver.good_headers[i]).src_fi == 2)
        found++;
      check(found == 1, "the built cell did not arrive with its header");
      check(receiver.cells_cut + receiver.stray_beats == broken, "a built cell broke the framing");
      $display("[%0d] link controls: %0d built cells put on the line", ctrl.cycle,
               model_lane.cells_injected);
    end

    // Two lock windows
    from = ctrl.cycle + 100;
    model_lane.add_down(from, from + 60);
    model_lane.add_down(from + 200, from + 290);
    sender.cells_to_send = 50;
    cycles(50 * 9 + 300);
    begin
      int mismatched;
      mismatched = 0;
      for (longint c = from - 20; c < from + 310; c++) begin
        bit expect_lock;
        expect_lock = !((c >= from && c < from + 60) || (c >= from + 200 && c < from + 290));
        if (!receiver.seen_lock.exists(c) || receiver.seen_lock[c] != expect_lock) mismatched++;
        if (!expect_lock && receiver.seen_beat.exists(c)) mismatched++;
      end
      check(mismatched == 0, $sformatf(
            "%0d cycles with the wrong lock or a beat in the two windows", mismatched));
    end
    $display("[%0d] link controls: %s", ctrl.cycle, model_lane.counts());
  endtask

  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // A host that honours the stop vector through the loopback fabric
  // ---------------------------------------------------------------------------
  task automatic test_stop();
    ats_fab_model model;
    ats_fab_loopback loopback;
    ats_fab_scoreboard sb;
    ats_fab_packet packets[$];
    longint raise_cycle;
    longint lower_cycle;
    int delay;
    int overtaken;

    model = new(NUM_FI, 4);
    loopback = new(model);
    sb = new("stop", model);
    build_hosts(model, loopback, sb);
    attach(sb, loopback);
    start_hosts();
    stop_vector = '0;
    reset_all();

    // Alternate packets to FI 1 and FI 2 in class 3, with FI 1 stopped for a
    // while
    delay = 20;
    sources[0].honour_stop = 1'b1;
    sources[0].stop_delay = delay;
    sources[0].gap_max = 0;
    sinks[1*PORTS].set_ready(READY_ALWAYS);
    sinks[2*PORTS].set_ready(READY_ALWAYS);
    loop_in[0].set_ready(READY_ALWAYS);
    for (int n = 0; n < 40; n++) begin
      ats_fab_packet pkt;
      pkt = new(0, 0, 3, 1'b0, 1 + n % 2, rng.range(600, 2000));
      packets.push_back(pkt);
      sources[0].send(pkt);
    end
    cycles(100);
    @(negedge clk);
    stop_vector[8*1+3] = 1'b1;
    raise_cycle = ctrl.cycle;
    cycles(400);
    @(negedge clk);
    stop_vector[8*1+3] = 1'b0;
    lower_cycle = ctrl.cycle;
    $display("[%0d] stop: FI 1 class 3 stopped from cycle %0d to %0d, reaction %0d cycles",
             ctrl.cycle, raise_cycle, lower_cycle, delay);
    drain(sb, 100000);

    // No packet to FI 1 may start while the host sees the bit, and packets
    // to FI 2 must overtake the held ones
    overtaken = 0;
    foreach (packets[n]) begin
      if (packets[n].first_cycle > raise_cycle + delay + 4 &&
          packets[n].first_cycle <= lower_cycle + delay) begin
        if (packets[n].dest == 1)
          fail($sformatf("%s started at cycle %0d while stopped", packets[n].describe(),
                         packets[n].first_cycle));
        else overtaken++;
      end
    end
    check(overtaken > 0, "no packet to FI 2 was sent while FI 1 was stopped");
    check(sources[0].stop_seen[8*1+3] === 1'b1, "the source did not record the stop bit");
    void'(sb.final_check());
    check(sb.mismatches == 0, $sformatf("scoreboard reports %0d mismatches", sb.mismatches));
    check(sb.copies_delivered == packets.size(), $sformatf(
          "%0d of %0d packets delivered", sb.copies_delivered, packets.size()));
    $display("[%0d] stop: %0d packets to FI 2 overtook the held ones", ctrl.cycle, overtaken);
  endtask

  // Reference model against hand-computed cases
  // ---------------------------------------------------------------------------
  task automatic test_model();
    ats_fab_model_cases cases;
    string path;
    int case_errors;
    cases = new();
    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/fabric_model_cases.txt";
    case_errors = cases.run(path);
    $display("[%0d] model: %0d cases from %s, %0d wrong", ctrl.cycle, cases.cases, path,
             case_errors);
    check(case_errors == 0, $sformatf("%0d model cases wrong", case_errors));
    check(cases.cases >= 20, $sformatf("only %0d model cases read", cases.cases));
  endtask

  initial begin
    errors = 0;

    // Give rst_n a falling edge after time 0, so that every flop with an
    // asynchronous reset sees it whatever its random start value
    ctrl.fi_rst_n = '1;
    ctrl.pe_rst_n = '1;
    #1;
    ctrl.fi_rst_n = '0;
    ctrl.pe_rst_n = '0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    lane.tx_beat = '0;
    stop_vector = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "bfm";
    rng = new(seed);
    $display("[0] selftest %s, seed %0d", test_name, seed);
    @(posedge clk);
    case (test_name)
      "bfm": test_bfm();
      "scoreboard": test_scoreboard();
      "apb": test_apb();
      "link": test_link();
      "link_controls": test_link_controls();
      "model": test_model();
      "stop": test_stop();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors != 0) begin
      $display("ERROR: selftest %s failed with %0d errors", test_name, errors);
      $fatal(1, "TEST FAILED");
    end
    $display("[%0d] selftest %s done", ctrl.cycle, test_name);
    $display("TEST PASSED");
    $finish;
  end

endmodule
