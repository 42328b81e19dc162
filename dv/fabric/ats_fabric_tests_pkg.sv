// Fabric tests

package ats_fabric_tests_pkg;
  import ats_pkg::*;
  import ats_fabric_pkg::*;
  import ats_fabric_bfm_pkg::*;
  import ats_fabric_sb_pkg::*;
  import ats_fabric_env_pkg::*;

  // One source port sending packets from a fixed list
  class ats_fab_list_traffic extends ats_fab_traffic;
    ats_fab_packet lists[64][$];

    function void add(ats_fab_packet pkt);
      lists[pkt.src_fi*PORTS+pkt.src_port].push_back(pkt);
    endfunction

    virtual function ats_fab_packet next(int fi, int port, longint cycle);
      if (lists[fi*PORTS+port].size() == 0) return null;
      return lists[fi*PORTS+port].pop_front();
    endfunction
  endclass

  // Endless packets from chosen ports to chosen destinations
  class ats_fab_stream_traffic extends ats_fab_traffic;
    ats_fab_random rng;
    int dest_of[64];
    int class_of[64];
    int length_lo[64];
    int length_hi[64];
    int dest_random[64];
    int num_fi;
    bit enabled[64];

    // A class that random classes leave out, or -1
    int class_skip;

    function new(longint unsigned seed, int num_fi);
      rng = new(seed);
      this.num_fi = num_fi;
      class_skip = -1;
    endfunction

    function void set(int fi, int port, int dest, int traffic_class, int lo, int hi);
      int index;
      index = fi * PORTS + port;
      enabled[index] = 1'b1;
      dest_of[index] = dest;
      class_of[index] = traffic_class;
      length_lo[index] = lo;
      length_hi[index] = hi;
    endfunction

    virtual function ats_fab_packet next(int fi, int port, longint cycle);
      ats_fab_packet pkt;
      int index;
      int dest;
      int traffic_class;
      index = fi * PORTS + port;
      if (!enabled[index]) return null;
      dest = (dest_of[index] < 0) ? rng.range(0, num_fi - 1) : dest_of[index];
      if (class_of[index] >= 0) traffic_class = class_of[index];
      else if (class_skip < 0) traffic_class = rng.range(0, 5);
      else begin
        traffic_class = rng.range(0, 4);
        if (traffic_class >= class_skip) traffic_class++;
      end
      pkt = new(fi, port, traffic_class, 1'b0, dest, rng.range(length_lo[index], length_hi[index]));
      return pkt;
    endfunction
  endclass

  // Every port sends random unicast in classes 0 to 5, a share of it to one
  // hot FI and the rest evenly to the others. Each port draws from its own
  // generator. Without the hotspot the hot packets are still drawn, and left
  // out with their time kept idle, so every other packet keeps its schedule.
  class ats_fab_hotspot_traffic extends ats_fab_traffic;
    ats_fab_random rngs[64];
    int num_fi;
    int hot_fi;
    int hot_permille;
    bit hot_on;
    int length_lo;
    int length_hi;
    ats_fab_packet offered[$];

    function new(longint unsigned seed, int num_fi, int hot_fi, int hot_permille, bit hot_on,
                 int lo, int hi);
      foreach (rngs[i]) rngs[i] = new(seed * 64 + i);
      this.num_fi = num_fi;
      this.hot_fi = hot_fi;
      this.hot_permille = hot_permille;
      this.hot_on = hot_on;
      length_lo = lo;
      length_hi = hi;
    endfunction

    virtual function ats_fab_packet next(int fi, int port, longint cycle);
      ats_fab_random rng;
      ats_fab_packet pkt;
      int dest;
      int traffic_class;
      int length;
      int idle;
      rng  = rngs[fi*PORTS+port];
      idle = 0;
      while (1) begin
        if (rng.chance(hot_permille)) dest = hot_fi;
        else begin
          dest = rng.range(0, num_fi - 2);
          if (dest >= hot_fi) dest++;
        end
        traffic_class = rng.range(0, 5);
        length = rng.range(length_lo, length_hi);
        if (dest != hot_fi || hot_on) break;
        idle += (length + PORT_BYTES - 1) / PORT_BYTES;
      end
      pkt = new(fi, port, traffic_class, 1'b0, dest, length);
      pkt.idle_beats = idle;
      offered.push_back(pkt);
      return pkt;
    endfunction
  endclass

  // Control beats and addressed entries over a window, on one direction of
  // every plane link. Each link's control slot is the frame residue with the
  // most control beats.
  class ats_fab_control_use;
    string direction;
    ats_fab_lane lanes[$];
    longint controls[$];
    longint addressed[$];
    longint full[$];
    longint start_cycle;

    function new(string direction, ats_fab_lane lanes[$]);
      this.direction = direction;
      this.lanes = lanes;
    endfunction

    function void start(longint cycle);
      start_cycle = cycle;
      controls.delete();
      addressed.delete();
      full.delete();
      foreach (lanes[i])
      for (int r = 0; r < 33; r++) begin
        controls.push_back(lanes[i].controls_at[r]);
        addressed.push_back(lanes[i].addressed_at[r]);
        full.push_back(lanes[i].full_at[r]);
      end
    endfunction

    function string report(longint cycle);
      longint slot_beats;
      longint slot_addressed;
      longint slot_full;
      longint extra_beats;
      longint extra_addressed;
      real frames;
      slot_beats = 0;
      slot_addressed = 0;
      slot_full = 0;
      extra_beats = 0;
      extra_addressed = 0;
      foreach (lanes[i]) begin
        int slot;
        longint most;
        slot = 0;
        most = -1;
        for (int r = 0; r < 33; r++)
        if (lanes[i].controls_at[r] - controls[33*i+r] > most) begin
          most = lanes[i].controls_at[r] - controls[33*i+r];
          slot = r;
        end
        for (int r = 0; r < 33; r++) begin
          longint beats;
          longint entries;
          beats   = lanes[i].controls_at[r] - controls[33*i+r];
          entries = lanes[i].addressed_at[r] - addressed[33*i+r];
          if (r == slot) begin
            slot_beats += beats;
            slot_addressed += entries;
            slot_full += lanes[i].full_at[r] - full[33*i+r];
          end else begin
            extra_beats += beats;
            extra_addressed += entries;
          end
        end
      end
      frames = real'(cycle - start_cycle) / 33.0;
      return $sformatf(
          "control use %s: %0d control-slot beats on %0d links over %.0f frames, %.3f of 3 addressed entries per slot beat, %.4f of slot beats full; %.4f extra control beats per link and frame, %.3f addressed entries each",
          direction,
          slot_beats,
          lanes.size(),
          frames,
          slot_beats > 0 ? real'(slot_addressed) / real'(slot_beats) : 0.0,
          slot_beats > 0 ? real'(slot_full) / real'(slot_beats) : 0.0,
          real'(extra_beats) / (frames * real'(lanes.size())),
          extra_beats > 0 ? real'(extra_addressed) / real'(extra_beats) : 0.0
      );
    endfunction
  endclass

  // Class field 0 of class 0, the cells delivered to the host ports
  localparam logic [15:0] REG_CLASS_CELLS_DELIVERED = 16'h3000;

  // Credit lifetime that the reset pool covers at the destination's full drain rate
  localparam int CREDIT_LIFETIME_CYCLES = 382;

  class ats_fabric_tests;
    ats_fabric_env env;
    ats_fab_random rng;
    ats_fab_control_use control_up;
    ats_fab_control_use control_down;

    function new(ats_fabric_env env);
      this.env = env;
      rng = new(env.seed * 7 + 3);
    endfunction

    function int plusarg_int(string name, int fallback);
      int value;
      if (!$value$plusargs({name, "=%d"}, value)) value = fallback;
      return value;
    endfunction

    virtual task run(string name);
      case (name)
        "one_packet": one_packet();
        "random_unicast": random_unicast();
        "host_drops": host_drops();
        "reset_mid_traffic": reset_mid_traffic();
        "reset_fi_alone": reset_alone(1'b0);
        "reset_pe_alone": reset_alone(1'b1);
        "loss_cell_drop": loss_cell_drop();
        "corrupt_straddle": corrupt_straddle();
        "plane_down": plane_down();
        "crc_limit": crc_limit();
        "plane_drop_mid_packet": plane_drop_mid_packet();
        "plane_drop_early": plane_drop_early();
        "seq_wrap": seq_wrap();
        "sync_allocators": sync_allocators();
        "weight_change": weight_change();
        "mcast": mcast();
        "mcast_failed_plane": mcast_failed_plane();
        "fairness": fairness();
        "isolation": isolation();
        "isolation_mixed": isolation_mixed();
        "shared_room": shared_room();
        "throughput": throughput();
        "loop_latency": loop_latency();
        default: env.fail($sformatf("unknown test %s", name));
      endcase
    endtask

    function void random_hosts(int rate_lo, int rate_hi, int gap_hi, int ready_lo);
      for (int i = 0; i < env.num_fi * PORTS; i++) begin
        env.sources[i].rate_permille = rng.range(rate_lo, rate_hi);
        env.sources[i].gap_max = gap_hi;
        if (ready_lo >= 1000) env.sinks[i].set_ready(READY_ALWAYS);
        else env.sinks[i].set_ready(READY_RANDOM, rng.range(ready_lo, 1000));
      end
    endfunction

    // Every copy not forgotten by a reset has arrived
    function void expect_all_delivered();
      env.check(env.sb.copies_expected > 0, "no packet was expected at any egress");
      env.check(env.sb.copies_delivered + env.sb.copies_flushed == env.sb.copies_expected,
                $sformatf(
                "%0d of %0d copies delivered, %0d forgotten by reset",
                env.sb.copies_delivered,
                env.sb.copies_expected,
                env.sb.copies_flushed
                ));
    endfunction

    // -------------------------------------------------------------------
    // One packet from FI 0 through a plane to FI 1
    // -------------------------------------------------------------------
    task one_packet();
      ats_fab_packet pkt;
      longint total;
      longint pe_rx;
      longint pe_tx;
      int cells;
      int lengths[$];
      logic [31:0] value;

      env.bring_up();
      pkt = new(0, 0, 0, 1'b0, 1, 300);
      env.note($sformatf("send %s", pkt.describe()));
      env.sources[0].send(pkt);
      env.drain(4000);
      env.check(env.sb.copies_delivered == 1, "the packet was not delivered");
      env.check(env.sinks[1*PORTS+0].packets_received == 1, "fi1 port 0 did not see the packet");

      // Cells on the path
      lengths = '{300};
      cells   = env.model.cells_for(lengths);
      env.link_counter_sum(1'b0, 0, REG_LINK_CELLS_TX, total);
      env.check(total == cells, $sformatf("fi0 sent %0d cells, expected %0d", total, cells));
      env.link_counter_sum(1'b0, 1, REG_LINK_CELLS_RX, total);
      env.check(total == cells, $sformatf("fi1 received %0d cells, expected %0d", total, cells));
      pe_rx = 0;
      pe_tx = 0;
      for (int plane = 0; plane < env.num_planes; plane++) begin
        env.read_counter(1'b1, plane, REG_LINK_CELLS_RX + 16'(16 * 0), value);
        pe_rx += value;
        env.read_counter(1'b1, plane, REG_LINK_CELLS_TX + 16'(16 * 1), value);
        pe_tx += value;
      end
      env.check(
          pe_rx == cells && pe_tx == cells, $sformatf(
          "planes took %0d cells from fi0 and gave %0d to fi1, expected %0d", pe_rx, pe_tx, cells));
      env.check_clean_links();
    endtask

    // -------------------------------------------------------------------
    // Random unicast on every host port
    // -------------------------------------------------------------------
    task random_unicast();
      ats_fab_random_traffic traffic;
      int per_port;
      per_port = plusarg_int("packets", 8);
      traffic  = new(env.seed, env.num_fi, per_port);
      random_hosts(500, 1000, 30, 600);
      env.bring_up();
      env.note($sformatf("%0d packets of 64 to 9,216 bytes on each host port", per_port));
      env.set_traffic(traffic);
      env.drain(20000);
      expect_all_delivered();
      env.check(env.sb.copies_expected == per_port * env.num_fi * PORTS, $sformatf(
                "%0d copies expected", env.sb.copies_expected));
      env.check_clean_links();
    endtask

    // -------------------------------------------------------------------
    // Drop rules at the host ports, PKT_DROP and the error status
    // -------------------------------------------------------------------
    task host_drops();
      ats_fab_list_traffic traffic;
      packet_kind_e kinds[$];
      logic [31:0] value;
      int reasons[][PORTS][3];

      traffic = new();
      kinds   = '{PKT_SHORT, PKT_LONG, PKT_KEEP_ZERO, PKT_KEEP_HOLE, PKT_MID_PARTIAL, PKT_BAD_DEST};
      reasons = new[env.num_fi];
      foreach (reasons[fi, port, r]) reasons[fi][port][r] = 0;
      for (int i = 0; i < env.num_fi * PORTS; i++) begin
        for (int n = 0; n < 8; n++) begin
          ats_fab_packet pkt;
          packet_kind_e kind;
          int length;
          int dest;
          kind   = (n % 2 == 0 || (i + n) % 3 == 0) ? PKT_GOOD : kinds[(i+n)%kinds.size()];
          length = rng.range(64, 1200);
          dest   = rng.range(0, env.num_fi - 1);
          if (kind == PKT_SHORT) length = rng.range(1, 63);
          if (kind == PKT_LONG) length = rng.range(9217, 9400);
          if (kind == PKT_BAD_DEST) dest = rng.range(env.num_fi, 63);
          pkt = new(i / PORTS, i % PORTS, rng.range(0, 7), 1'b0, dest, length, kind);
          traffic.add(pkt);
          // Reason by the interface rules: short, long, else malformed. Half
          // a transfer alone is a short packet.
          if (kind == PKT_SHORT || (kind == PKT_MID_PARTIAL && pkt.beats() == 1)) begin
            reasons[i/PORTS][i%PORTS][0]++;
          end else if (kind == PKT_LONG) begin
            reasons[i/PORTS][i%PORTS][1]++;
          end else if (kind != PKT_GOOD) begin
            reasons[i/PORTS][i%PORTS][2]++;
          end
        end
      end
      random_hosts(700, 1000, 10, 1000);
      env.bring_up();
      env.set_traffic(traffic);
      env.drain(10000);
      expect_all_delivered();
      env.check(env.sb.packets_dropped > 0, "no packet broke a drop rule");
      env.check_clean_links();

      // Drops by port and reason, and every cell of a queue counted in and out
      for (int fi = 0; fi < env.num_fi; fi++) begin
        longint enqueued;
        longint dequeued;
        longint sent;
        enqueued = 0;
        dequeued = 0;
        sent = 0;
        for (int port = 0; port < PORTS; port++) begin
          int total;
          total = reasons[fi][port][0] + reasons[fi][port][1] + reasons[fi][port][2];
          env.read_counter(1'b0, fi, REG_HOST_COUNTERS + 16'(64 * port + 8 * 4), value);
          env.check(value == 32'(total), $sformatf("fi%0d.p%0d: %0d packets dropped, model %0d",
                                                   fi, port, value, total));
          for (int r = 0; r < 3; r++) begin
            env.read_counter(1'b0, fi, REG_HOST_COUNTERS + 16'(64 * port + 8 * (5 + r)), value);
            env.check(value == 32'(reasons[fi][port][r]), $sformatf(
                      "fi%0d.p%0d: %0d drops of reason %0d, model %0d", fi, port, value, r,
                      reasons[fi][port][r]));
          end
        end
        for (int queue = 0; queue < 8 * env.num_fi + 8; queue++) begin
          int index;
          logic [31:0] dequeue_value;
          index = (queue < 8 * env.num_fi) ? queue : STOP_MCAST_BASE + queue - 8 * env.num_fi;
          env.read_counter(1'b0, fi, REG_VOQ_ENQ + 16'(8 * index), value);
          env.read_counter(1'b0, fi, REG_VOQ_DEQ + 16'(8 * index), dequeue_value);
          env.check(value == dequeue_value, $sformatf(
                    "fi%0d: queue %0d counts %0d cells in and %0d out after the drain", fi, index,
                    value, dequeue_value));
          enqueued += value;
          dequeued += dequeue_value;
        end
        for (int plane = 0; plane < env.num_planes; plane++) begin
          sent += env.up[env.link_index(fi, plane)].cells_in;
        end
        env.check(dequeued == sent, $sformatf(
                  "fi%0d: VOQ_DEQ sums to %0d cells, %0d left on the plane links", fi, dequeued,
                  sent));
        env.note($sformatf("fi%0d: %0d cells through the VOQs, drop counters by reason match", fi,
                           enqueued));
      end

      // Error bit 0 and the interrupt
      for (int fi = 0; fi < env.num_fi; fi++) begin
        if (env.sb.drops_per_fi[fi] == 0) continue;
        env.fi_apb[fi].read(REG_ERR_STATUS, value);
        env.check(value[ERR_FI_PKT_DROP], $sformatf("fi%0d: ERR_STATUS %h after drops", fi, value));
        env.check(!env.fi_apb[fi].vif.irq, $sformatf("fi%0d: irq high with nothing enabled", fi));
        env.fi_apb[fi].write(REG_ERR_ENABLE, 32'h1);
        env.cycles(1);
        env.check(env.fi_apb[fi].vif.irq, $sformatf("fi%0d: irq low with PKT_DROP enabled", fi));
        env.fi_apb[fi].write(REG_ERR_STATUS, 32'h1);
        env.fi_apb[fi].read(REG_ERR_STATUS, value);
        env.check(!value[ERR_FI_PKT_DROP], $sformatf("fi%0d: bit 0 not cleared by W1C", fi));
        env.cycles(1);
        env.check(!env.fi_apb[fi].vif.irq, $sformatf("fi%0d: irq high after the clear", fi));
      end
    endtask

    // -------------------------------------------------------------------
    // Whole-fabric reset in mid-traffic, and accesses in the first cycle
    // after it
    // -------------------------------------------------------------------
    task reset_mid_traffic();
      ats_fab_random_traffic traffic;
      ats_fab_packet first;
      logic [31:0] data;
      bit slverr;
      bit ready_seen;
      longint release_edge;

      traffic = new(env.seed, env.num_fi, -1);
      random_hosts(600, 1000, 20, 700);
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(plusarg_int("reset_after", 2500));
      env.note($sformatf(
               "reset in mid-traffic, %0d copies delivered so far", env.sb.copies_delivered));

      // Every chip at once, asserted between edges
      env.stop_traffic();
      @(negedge env.ctrl.clk);
      env.ctrl.fi_rst_n = '0;
      env.ctrl.pe_rst_n = '0;
      env.sb.flush("the fabric reset");
      env.cycles(10);
      env.ctrl.fi_rst_n <= '1;
      env.ctrl.pe_rst_n <= '1;
      release_edge = env.ctrl.cycle;

      // The logic leaves reset two edges later. Queue a packet after the
      // first so that host 0 presents it in the first cycle out of reset.
      @(posedge env.ctrl.clk);
      @(negedge env.ctrl.clk);
      first = new(0, 0, 2, 1'b0, 3, 777);
      env.sources[0].rate_permille = 1000;
      env.sources[0].send(first);
      @(posedge env.ctrl.clk);
      env.note($sformatf("first cycle out of reset (rst_n rose at edge %0d)", release_edge));
      fork
        begin
          env.fi_apb[1].access(1'b0, REG_ID, 0, data, slverr);
          env.check(data == ID_FI && !slverr, $sformatf(
                    "fi1: first read of ID gave %h, pslverr %0d", data, slverr));
          env.fi_apb[1].expect_read(REG_STATUS, 0, 1);
          env.fi_apb[1].write(REG_TBL_ADDR, {12'h0, 4'(TBL_SOURCE_WEIGHT), 16'd0});
          env.fi_apb[1].write(REG_TBL_CMD, 1);
          env.fi_apb[1].expect_read(REG_TBL_STATUS, 32'h2, 32'h2);
        end
        begin
          env.pe_apb[0].access(1'b0, REG_ID, 0, data, slverr);
          env.check(data == ID_PE && !slverr, $sformatf(
                    "pe0: first read of ID gave %h, pslverr %0d", data, slverr));
          env.pe_apb[0].expect_read(REG_STATUS, 0, 1);
        end
        begin
          // The host transfer waits while the FI initializes and is disabled
          ready_seen = 1'b0;
          repeat (64) begin
            @(posedge env.ctrl.clk);
            if (env.sources[0].vif.tready) ready_seen = 1'b1;
          end
          env.check(env.sources[0].vif.tvalid, "host 0 did not present its packet");
          env.check(!ready_seen, "fi0 took a transfer right after reset");
        end
      join

      // Nothing is taken before ENABLE, then the held packet goes through
      env.configure_all();
      env.wait_hold_down(release_edge);
      env.wait_all_up();
      env.drain(8000);
      env.check(first.done_cycle > 0, "the packet presented after reset was never taken");

      // Fresh traffic after the reset
      traffic = new(env.seed + 1, env.num_fi, 4);
      env.set_traffic(traffic);
      env.drain(20000);
      expect_all_delivered();
    endtask

    // -------------------------------------------------------------------
    // One chip reset alone in mid-traffic
    // -------------------------------------------------------------------
    task reset_alone(bit is_pe);
      ats_fab_random_traffic traffic;
      int index;
      longint from;
      bit ok;

      index   = is_pe ? 1 : 2;
      traffic = new(env.seed, env.num_fi, -1);
      random_hosts(500, 900, 20, 800);
      env.sb.window_margin = 12000;
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(2500);
      from = env.ctrl.cycle;
      env.note($sformatf("reset %s%0d alone", is_pe ? "pe" : "fi", index));
      env.reset_chip(is_pe, index);
      env.cycles(3);
      env.configure_chip(is_pe, index);
      env.wait_chip_up(is_pe, index, 40000, ok);
      env.check(ok, "links of the reset chip not UP again");
      if (is_pe)
        for (int fi = 0; fi < env.num_fi; fi++) env.sb.expose_link(fi, from, env.ctrl.cycle);
      else env.sb.expose_link(index, from, env.ctrl.cycle);
      env.cycles(3000);
      env.stop_traffic();
      env.drain(30000);
    endtask

    // -------------------------------------------------------------------
    // Loss: dropped and corrupted cells
    // -------------------------------------------------------------------
    task loss_cell_drop();
      ats_fab_random_traffic traffic;
      logic [31:0] value;
      int lanes[$];

      traffic = new(env.seed, env.num_fi, 16);
      traffic.max_length = 2000;
      random_hosts(600, 1000, 10, 900);
      env.faults_active = 1'b1;
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(400);
      env.up[env.link_index(1, 2)].drop_cells = 1;
      env.down[env.link_index(3, 1)].drop_cells = 1;
      env.up[env.link_index(0, 0)].corrupt_cells = 1;
      env.drain(20000);
      env.check(env.up[env.link_index(1, 2)].cells_dropped == 1, "fi1 plane 2: no cell dropped");
      env.check(env.down[env.link_index(3, 1)].cells_dropped == 1, "fi3 plane 1: no cell dropped");
      env.check(env.up[env.link_index(0, 0)].cells_corrupted == 1,
                "fi0 plane 0: no cell corrupted");
      env.read_counter(1'b1, 0, REG_LINK_CRC_ERR, value);
      env.check(value == 1, $sformatf("pe0 link 0: LINK_CRC_ERR %0d, expected 1", value));
      env.read_counter(1'b1, 0, REG_ERR_STATUS, value);
      env.check(value[ERR_BAD_CRC], $sformatf("pe0: ERR_STATUS %h without the CRC bit", value));
      env.read_counter(1'b0, 3, REG_ERR_STATUS, value);
      env.check(value[ERR_FI_CELL_LOST], $sformatf(
                "fi3: ERR_STATUS %h without the cell-lost bit after a lost cell", value));
    endtask

    // -------------------------------------------------------------------
    // A corrupted cell holding one packet's tail and the next one's head
    // -------------------------------------------------------------------
    task corrupt_straddle();
      ats_fab_stream_traffic traffic;
      ats_fab_lane lane;
      header_fields_t h;

      traffic = new(env.seed, env.num_fi);
      traffic.set(0, 0, 2, 3, 64, 400);
      traffic.set(1, 1, -1, -1, 64, 3000);
      random_hosts(900, 1000, 0, 1000);
      env.faults_active = 1'b1;
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(1000);
      lane = env.up[env.link_index(0, 0)];
      lane.corrupt_straddle = 1;
      for (int i = 0; i < 4000 && lane.cells_corrupted == 0; i++) env.cycles(1);
      env.cycles(500);
      env.stop_traffic();
      env.drain(20000);
      env.check(lane.faulted.size() == 1, "no tail-and-head cell was corrupted");
      if (lane.faulted.size() == 1) begin
        h = lane.faulted[0].header();
        env.note($sformatf(
                 "corrupted cell: seq %0d, %0d chunks, %0d ends, cont %0d",
                 h.seq,
                 h.num_chunks,
                 h.num_ends,
                 h.cont
                 ));
      end
    endtask

    // -------------------------------------------------------------------
    // Plane link down and up in mid-traffic
    // -------------------------------------------------------------------
    task plane_down();
      ats_fab_random_traffic traffic;
      longint from;
      longint to_cycle;
      int link;
      bit ok;
      logic [31:0] value;

      traffic = new(env.seed, env.num_fi, 12);
      random_hosts(600, 1000, 10, 900);
      env.faults_active = 1'b1;
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(1500);
      link = env.link_index(1, 2);
      from = env.ctrl.cycle + 10;
      to_cycle = from + 3000;
      env.up[link].set_down(from, to_cycle);
      env.down[link].set_down(from, to_cycle);
      env.sb.expose_link(1, from, to_cycle);
      env.note($sformatf("fi1 plane 2 down from cycle %0d to %0d", from, to_cycle));
      env.cycles(int'(to_cycle - env.ctrl.cycle) + 10);
      env.wait_chip_up(1'b0, 1, 5000, ok);
      env.check(ok, "fi1 plane 2 did not come back UP");
      env.drain(20000);
      env.read_counter(1'b0, 1, REG_LINK_DOWN + 16'(16 * 2), value);
      env.check(value == 1, $sformatf("fi1 plane 2: LINK_DOWN %0d, expected 1", value));
      env.read_counter(1'b1, 2, REG_LINK_DOWN + 16'(16 * 1), value);
      env.check(value == 1, $sformatf("pe2 link 1: LINK_DOWN %0d, expected 1", value));
      env.read_counter(1'b0, 1, REG_ERR_STATUS, value);
      env.check(value[ERR_LINK_LEFT_UP], $sformatf("fi1: ERR_STATUS %h without bit 1", value));
    endtask

    // -------------------------------------------------------------------
    // A plane link of an FI taken down by its CRC error limit
    // -------------------------------------------------------------------
    task crc_limit();
      ats_fab_random_traffic traffic;
      ats_fab_lane lane;
      longint from;
      bit ok;
      logic [31:0] value;

      traffic = new(env.seed, env.num_fi, 12);
      random_hosts(600, 1000, 10, 900);
      env.faults_active = 1'b1;
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(1500);

      // Corrupt as many cells toward FI 1 on plane 2 as the reset limit of
      // LINK_CFG counts in its window
      lane = env.down[env.link_index(1, 2)];
      from = env.ctrl.cycle;
      lane.corrupt_cells = 8;
      for (int i = 0; i < 1000 && lane.cells_corrupted < 8; i++) env.cycles(1);
      env.check(lane.cells_corrupted == 8,
                $sformatf("fi1 plane 2: %0d cells corrupted, 8 expected", lane.cells_corrupted));
      env.note($sformatf("fi1 plane 2: eight cells corrupted from cycle %0d", from));
      env.cycles(200);
      env.wait_chip_up(1'b0, 1, 5000, ok);
      env.check(ok, "fi1 plane 2 did not come back UP");
      env.sb.expose_link(1, from, env.ctrl.cycle);
      env.note($sformatf("fi1 plane 2 UP again by cycle %0d", env.ctrl.cycle));
      env.cycles(1000);
      env.stop_traffic();
      env.drain(20000);

      // Check the link count and the error status of every FI
      env.read_counter(1'b0, 1, REG_LINK_DOWN + 16'(16 * 2), value);
      env.check(value == 1, $sformatf("fi1 plane 2: LINK_DOWN %0d, expected 1", value));
      for (int fi = 0; fi < env.num_fi; fi++) begin
        env.read_counter(1'b0, fi, REG_ERR_STATUS, value);
        env.note($sformatf("fi%0d: ERR_STATUS %h", fi, value));
        env.check(value[ERR_CRC_LIMIT] == (fi == 1), $sformatf(
                  "fi%0d: ERR_STATUS %h, CRC limit bit %0d", fi, value, value[ERR_CRC_LIMIT]));
        env.check(!value[ERR_FI_QUEUE_OVER], $sformatf(
                  "fi%0d: ERR_STATUS %h with the plane queue bit", fi, value));
        if (fi == 1) begin
          env.check(value[ERR_LINK_LEFT_UP], $sformatf("fi1: ERR_STATUS %h without bit 1", value));
        end
      end
    endtask

    // -------------------------------------------------------------------
    // A plane lost while a packet is being sprayed. Two packets go first
    // and must arrive, the third is cut by the fault, and five more follow
    // on the remaining planes and must arrive.
    // -------------------------------------------------------------------
    task plane_drop_mid_packet();
      ats_fab_packet packets[8];
      longint from;
      int link;

      random_hosts(1000, 1000, 0, 1000);
      env.faults_active = 1'b1;
      env.bring_up();
      foreach (packets[n]) packets[n] = new(0, 0, 1, 1'b0, 3, 9216);
      env.sources[0].send(packets[0]);
      env.sources[0].send(packets[1]);
      for (int i = 0; i < 20000 && env.sb.copies_delivered < 2; i++) env.cycles(1);
      env.check(env.sb.copies_delivered == 2, "the two packets before the fault did not arrive");

      // Midway through the third packet
      env.sources[0].send(packets[2]);
      while (env.sources[0].beats_sent < 2 * 144 + 70) env.cycles(1);
      link = env.link_index(0, 1);
      from = env.ctrl.cycle + 1;
      env.up[link].set_down(from, from + 2000);
      env.down[link].set_down(from, from + 2000);
      packets[2].exposed = 1'b1;
      packets[2].exposed_by = "fi0 plane 1 lost while it was sprayed";
      env.note($sformatf("fi0 plane 1 down at cycle %0d, mid-packet", from));
      env.cycles(100);
      for (int n = 3; n < 8; n++) env.sources[0].send(packets[n]);
      env.drain(20000);
      env.check(env.sb.copies_delivered >= 7, $sformatf(
                "only %0d of 8 packets delivered", env.sb.copies_delivered));
    endtask

    // -------------------------------------------------------------------
    // A plane lost soon after the links come UP, while the first packets of
    // a flow are still being sprayed
    // -------------------------------------------------------------------
    task plane_drop_early();
      ats_fab_list_traffic traffic;
      longint from;
      int link;

      traffic = new();
      for (int n = 0; n < 8; n++) begin
        ats_fab_packet pkt;
        pkt = new(0, 0, 1, 1'b0, 3, 9216);
        traffic.add(pkt);
      end
      random_hosts(1000, 1000, 0, 1000);
      env.faults_active = 1'b1;
      env.bring_up();
      env.set_traffic(traffic);

      // Midway through the third packet
      while (env.sources[0].beats_sent < 2 * 144 + 70) env.cycles(1);
      link = env.link_index(0, 1);
      from = env.ctrl.cycle + 1;
      env.up[link].set_down(from, from + 2000);
      env.down[link].set_down(from, from + 2000);
      env.sb.expose_link(0, from, from + 2000);
      env.note($sformatf("fi0 plane 1 down at cycle %0d, mid-packet", from));
      env.drain(20000);
      env.check(env.sb.copies_delivered >= 6, $sformatf(
                "only %0d of 8 packets delivered", env.sb.copies_delivered));
    endtask

    // -------------------------------------------------------------------
    // Sequence wrap while the window holds a gap
    // -------------------------------------------------------------------
    task seq_wrap();
      ats_fab_list_traffic traffic;
      int per_port;

      per_port = plusarg_int("packets", 28);
      traffic  = new();
      for (int port = 0; port < PORTS; port++)
        for (int n = 0; n < per_port; n++) begin
          ats_fab_packet pkt;
          pkt = new(0, port, 0, 1'b0, 1, 9216);
          traffic.add(pkt);
        end
      random_hosts(1000, 1000, 0, 1000);
      env.faults_active = 1'b1;
      env.bring_up();

      // Drop the cell numbered 4095 for fi0 to fi1, whatever plane it takes
      for (int plane = 0; plane < env.num_planes; plane++) begin
        env.up[env.link_index(0, plane)].drop_seq = 4095;
        env.up[env.link_index(0, plane)].drop_seq_dest = 1;
      end
      env.set_traffic(traffic);
      env.drain(30000);
      begin
        int dropped;
        dropped = 0;
        for (int plane = 0; plane < env.num_planes; plane++)
        dropped += env.up[env.link_index(0, plane)].cells_dropped;
        env.check(dropped == 1, $sformatf(
                  "%0d cells dropped, expected the one numbered 4095", dropped));
      end
    endtask

    // -------------------------------------------------------------------
    // Every allocator starting on the same plane at the same cycle
    // -------------------------------------------------------------------
    task sync_allocators();
      int rounds;
      rounds = plusarg_int("rounds", 6);
      random_hosts(1000, 1000, 0, 1000);
      env.bring_up();
      for (int i = 0; i < env.num_fi * PORTS; i++) env.sources[i].stopped = 1'b1;
      for (int n = 0; n < rounds; n++)
        for (int i = 0; i < env.num_fi * PORTS; i++) begin
          ats_fab_packet pkt;
          pkt = new(i / PORTS, i % PORTS, 0, 1'b0, n % env.num_fi, 3840);
          env.sources[i].send(pkt);
        end
      @(posedge env.ctrl.clk);
      @(negedge env.ctrl.clk);
      for (int i = 0; i < env.num_fi * PORTS; i++) env.sources[i].stopped = 1'b0;
      env.note($sformatf("%0d rounds of one 16-cell packet from every port to one FI", rounds));
      env.drain(20000);
      expect_all_delivered();
      env.check_clean_links();
    endtask

    // -------------------------------------------------------------------
    // Source weights rewritten with credits outstanding
    // -------------------------------------------------------------------
    task weight_change();
      ats_fab_stream_traffic traffic;
      int weights_a[4];
      int weights_b[4];
      weights_a = '{1, 1, 2, 4};
      weights_b = '{4, 2, 1, 1};
      traffic   = new(env.seed, env.num_fi);
      for (int fi = 0; fi < env.num_fi; fi++) traffic.set(fi, 0, 0, 0, 2000, 9216);
      random_hosts(868, 868, 0, 1000);
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(2000);
      for (int s = 0; s < env.num_fi; s++)
        env.fi_apb[0].table_write(TBL_SOURCE_WEIGHT, 8 * s + 0, weights_a[s]);
      env.note("source weights 1:1:2:4 written under load");
      env.cycles(3000);
      for (int s = 0; s < env.num_fi; s++)
        env.fi_apb[0].table_write(TBL_SOURCE_WEIGHT, 8 * s + 0, weights_b[s]);
      env.note("source weights 4:2:1:1 written under load");
      env.cycles(3000);
      env.stop_traffic();
      env.drain(20000);
      expect_all_delivered();
    endtask

    // -------------------------------------------------------------------
    // Multicast
    // -------------------------------------------------------------------
    task mcast();
      ats_fab_list_traffic traffic;
      int groups[$];
      env.model.group_members[10] = 64'hE;
      env.model.group_members[11] = 64'hF;
      env.model.group_members[12] = 64'h4;
      env.model.group_members[4095] = 64'h9;
      groups = '{10, 11, 12, 4095};
      traffic = new();
      for (int i = 0; i < env.num_fi * PORTS; i++)
        for (int n = 0; n < 6; n++) begin
          ats_fab_packet pkt;
          if (n % 3 == 2)
            pkt = new(
                i / PORTS,
                i % PORTS,
                rng.range(
                    0, 7
                ),
                1'b0,
                rng.range(
                    0, env.num_fi - 1
                ),
                rng.range(
                    64, 3000
                )
            );
          else
            pkt = new(
                i / PORTS,
                i % PORTS,
                rng.range(
                    0, 7
                ),
                1'b1,
                groups[rng.range(
                    0, 3
                )],
                rng.range(
                    64, 3000
                )
            );
          traffic.add(pkt);
        end
      random_hosts(600, 1000, 10, 800);
      env.bring_up();
      env.set_traffic(traffic);
      env.drain(20000);
      expect_all_delivered();
    endtask

    // A group member reached through a failed plane, failed before traffic
    task mcast_failed_plane();
      ats_fab_list_traffic traffic;
      int link;
      env.model.group_members[20] = 64'h9;
      traffic = new();
      for (int fi = 1; fi <= 2; fi++)
        for (int n = 0; n < 8; n++) begin
          ats_fab_packet pkt;
          pkt = new(fi, n % PORTS, 1, 1'b1, 20, rng.range(64, 4000));
          traffic.add(pkt);
        end
      random_hosts(800, 1000, 10, 900);
      env.bring_up();
      link = env.link_index(3, 1);
      env.up[link].set_down(env.ctrl.cycle + 1, 64'h7FFF_FFFF_FFFF);
      env.down[link].set_down(env.ctrl.cycle + 1, 64'h7FFF_FFFF_FFFF);
      env.note("fi3 plane 1 down for good before any traffic");
      env.cycles(2000);
      env.set_traffic(traffic);
      env.drain(20000);
      expect_all_delivered();
    endtask

    // -------------------------------------------------------------------
    // Targets
    // -------------------------------------------------------------------

    // Control use on both directions of every link from now on
    function void start_control_use();
      ats_fab_lane up_lanes  [$];
      ats_fab_lane down_lanes[$];
      for (int i = 0; i < env.num_fi * env.num_planes; i++) begin
        up_lanes.push_back(env.up[i]);
        down_lanes.push_back(env.down[i]);
      end
      control_up   = new("FI to PE", up_lanes);
      control_down = new("PE to FI", down_lanes);
      control_up.start(env.ctrl.cycle);
      control_down.start(env.ctrl.cycle);
    endfunction

    task report_control_use();
      longint dropped;
      logic [31:0] value;
      env.note(control_up.report(env.ctrl.cycle));
      env.note(control_down.report(env.ctrl.cycle));
      dropped = 0;
      for (int plane = 0; plane < env.num_planes; plane++) begin
        env.read_counter(1'b1, plane, REG_ENTRY_DROP, value);
        dropped += value;
      end
      env.note($sformatf("control entries dropped in the PEs (ENTRY_DROP): %0d", dropped));
    endtask

    // Credit limits given on the command line, written into every FI, and
    // the pool setting of every FI read back for the credit reports
    int credit_pool[8];

    task limit_overrides();
      int value;
      logic [31:0] setting;
      for (int fi = 0; fi < env.num_fi; fi++) begin
        if ($value$plusargs("fi_credit_pool=%d", value)) env.fi_apb[fi].write(REG_CREDIT_POOL, value);
        if ($value$plusargs("fi_total_limit=%d", value)) env.fi_apb[fi].write(REG_TOTAL_LIMIT, value);
        if ($value$plusargs("fi_source_cap=%d", value)) env.fi_apb[fi].write(REG_SOURCE_CAP, value);
        if ($value$plusargs("fi_class_limit=%d", value))
          for (int c = 0; c < NUM_CLASSES; c++)
            env.fi_apb[fi].write(REG_CLASS_LIMIT0 + 16'(4 * c), value);
        env.fi_apb[fi].read(REG_CREDIT_POOL, setting);
        credit_pool[fi] = int'(setting);
      end
    endtask

    // Credits outstanding at a destination: granted, not arrived and not
    // returned, over every source, for one class or all of them
    function int outstanding_at(int dest, int traffic_class = -1);
      int total;
      total = 0;
      for (int s = 0; s < env.num_fi; s++)
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int key;
        int granted;
        int returned;
        int arrived;
        key = 512 * dest + 8 * s + c;
        if (traffic_class >= 0 && c != traffic_class) continue;
        if (!ats_fab_lane::flow_req_total.exists(key)) continue;
        granted = ats_fab_lane::flow_grant_total.exists(key) ? ats_fab_lane::flow_grant_total[key] : 0;
        returned = ats_fab_lane::flow_ret_total.exists(key) ? ats_fab_lane::flow_ret_total[key] : 0;
        arrived = ats_fab_lane::flow_cells_arrived.exists(key) ?
            int'(ats_fab_lane::flow_cells_arrived[key]) : 0;
        total += (granted - returned - arrived) & 16'h3FFF;
      end
      return total;
    endfunction

    // Unicast cells of one class that have arrived at a destination
    function longint arrived_at(int dest, int traffic_class);
      longint total;
      total = 0;
      for (int s = 0; s < env.num_fi; s++)
      if (ats_fab_lane::flow_cells_arrived.exists(512 * dest + 8 * s + traffic_class))
        total += ats_fab_lane::flow_cells_arrived[512*dest+8*s+traffic_class];
      return total;
    endfunction

    // Unicast cells held in each FI's egress, sampled every 1,000 cycles
    // over a window: cells that arrived on its down links less the cells
    // freed by its host ports (class field 0), read class by class with the
    // arrivals of the same class taken at the read. Each sample also adds
    // the credits outstanding, which is the count TOTAL_LIMIT bounds.
    real egress_held_sum[8];
    int egress_held_max[8];
    real limit_count_sum[8];
    int limit_count_max[8];
    int egress_samples;

    task egress_use(int window);
      longint stop;
      foreach (egress_held_sum[d]) begin
        egress_held_sum[d] = 0.0;
        egress_held_max[d] = 0;
        limit_count_sum[d] = 0.0;
        limit_count_max[d] = 0;
      end
      egress_samples = 0;
      stop = env.ctrl.cycle + window;

      // Leave room for the 32 reads of a sample, about 160 cycles, so that
      // the sampling never runs past the measuring window
      while (env.ctrl.cycle + 1400 <= stop) begin
        env.cycles(1000);
        egress_samples++;
        for (int d = 0; d < env.num_fi; d++) begin
          int held;
          int count;
          held = 0;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            logic [31:0] freed;
            env.read_counter(1'b0, d, REG_CLASS_CELLS_DELIVERED + 16'(64 * c), freed);
            held += int'(32'(arrived_at(d, c)) - freed);
          end
          count = held + outstanding_at(d);
          egress_held_sum[d] += real'(held);
          limit_count_sum[d] += real'(count);
          if (held > egress_held_max[d]) egress_held_max[d] = held;
          if (count > limit_count_max[d]) limit_count_max[d] = count;
        end
      end
    endtask

    // Data cells an FI has sent on its up links
    function longint up_cells(int fi);
      longint total;
      total = 0;
      for (int plane = 0; plane < env.num_planes; plane++) total += env.up[env.link_index(fi, plane)].cells_in;
      return total;
    endfunction

    // Sample the credit state of every unicast flow every 100 cycles over a
    // window: cells requested and not granted, granted and not sent (less
    // returns), credits outstanding at each destination (granted, not
    // arrived and not returned) and cells granted by each destination to
    // each source. Alongside, the unicast cells queued in each PE for each
    // output (passed on by the up links, not yet sent on the output's down
    // link) and the egress use above.
    task credit_use(int window, bit hot_classes = 1'b0);
      real waiting[64];
      real unsent[64];
      real outstanding[64];
      real class_waiting[8];
      real class_outstanding[8];
      longint class_granted[8];
      longint down_before[8];
      real pair_outstanding[64];
      longint pair_granted[64];
      int last_grant[int];
      real queued_sum[8][8];
      int queued_max[8][8];
      int pool_short[8];
      int pool[8];
      int outstanding_max[8];
      int outstanding_samples[$];
      int unsent_before[8];
      longint sent_before[8];
      longint backlog_slots[8];
      longint backlog_cells[8];
      int samples;
      samples = 0;
      foreach (waiting[k]) begin
        waiting[k] = 0.0;
        unsent[k] = 0.0;
        outstanding[k] = 0.0;
        pair_outstanding[k] = 0.0;
        pair_granted[k] = 0;
      end
      foreach (class_waiting[c]) begin
        class_waiting[c] = 0.0;
        class_outstanding[c] = 0.0;
        class_granted[c] = 0;
      end
      foreach (queued_sum[p, o]) begin
        queued_sum[p][o] = 0.0;
        queued_max[p][o] = 0;
      end
      last_grant = ats_fab_lane::flow_grant_total;

      for (int d = 0; d < env.num_fi; d++) begin
        pool_short[d] = 0;
        outstanding_max[d] = 0;
        unsent_before[d] = 0;
        sent_before[d] = up_cells(d);
        backlog_slots[d] = 0;
        backlog_cells[d] = 0;
        down_before[d] = 0;
        for (int p = 0; p < env.num_planes; p++) down_before[d] += env.down[env.link_index(d, p)].cells_in;
      end

      fork
        egress_use(window);
        for (int elapsed = 0; elapsed < window; elapsed += 100) begin
          int at_dest[8];
          int unsent_now[8];
          env.cycles(100);
          samples++;
          foreach (at_dest[d]) at_dest[d] = 0;
          foreach (unsent_now[d]) unsent_now[d] = 0;
          for (int d = 0; d < env.num_fi; d++)
          for (int s = 0; s < env.num_fi; s++)
          for (int c = 0; c < NUM_CLASSES; c++) begin
            int key;
            int requested;
            int granted;
            int returned;
            int sent;
            int arrived;
            key = 512 * d + 8 * s + c;
            if (!ats_fab_lane::flow_req_total.exists(key)) continue;
            requested = ats_fab_lane::flow_req_total[key];
            granted = ats_fab_lane::flow_grant_total.exists(key) ? ats_fab_lane::flow_grant_total[key] : 0;
            returned = ats_fab_lane::flow_ret_total.exists(key) ? ats_fab_lane::flow_ret_total[key] : 0;
            sent = ats_fab_lane::flow_cells_sent.exists(key) ? int'(ats_fab_lane::flow_cells_sent[key]) : 0;
            arrived = ats_fab_lane::flow_cells_arrived.exists(key) ?
                int'(ats_fab_lane::flow_cells_arrived[key]) : 0;
            waiting[s] += real'((requested - granted) & 16'h3FFF);
            unsent[s] += real'((granted - returned - sent) & 16'h3FFF);
            unsent_now[s] += (granted - returned - sent) & 16'h3FFF;
            outstanding[d] += real'((granted - returned - arrived) & 16'h3FFF);
            pair_outstanding[8*d+s] += real'((granted - returned - arrived) & 16'h3FFF);
            at_dest[d] += (granted - returned - arrived) & 16'h3FFF;
            pair_granted[8*d+s] += (granted - (last_grant.exists(key) ? last_grant[key] : 0)) & 16'h3FFF;
            if (d == 0) class_granted[c] += (granted - (last_grant.exists(key) ? last_grant[key] : 0)) & 16'h3FFF;
            last_grant[key] = granted;
            if (d == 0) begin
              class_waiting[c] += real'((requested - granted) & 16'h3FFF);
              class_outstanding[c] += real'((granted - returned - arrived) & 16'h3FFF);
            end
          end

          // Cell slots a source used while it held a segment's worth of
          // granted cells at the start of the interval
          for (int fi = 0; fi < env.num_fi; fi++) begin
            longint sent_now;
            sent_now = up_cells(fi);
            if (unsent_before[fi] >= 54) begin
              backlog_slots[fi] += 100;
              backlog_cells[fi] += sent_now - sent_before[fi];
            end
            sent_before[fi] = sent_now;
            unsent_before[fi] = unsent_now[fi];
          end

          for (int d = 0; d < env.num_fi; d++) outstanding_samples.push_back(at_dest[d]);

          // Cells queued in each PE for each output
          for (int p = 0; p < env.num_planes; p++)
          for (int o = 0; o < env.num_fi; o++) begin
            int queued;
            queued = -env.down[env.link_index(o, p)].cells_in;
            for (int fi = 0; fi < env.num_fi; fi++)
              queued += env.up[env.link_index(fi, p)].cells_passed_to[o];
            queued_sum[p][o] += real'(queued);
            if (queued > queued_max[p][o]) queued_max[p][o] = queued;
          end
        end
      join

      // Room in the pool below the longest segment, SEG_LEN + 38 cells
      for (int d = 0; d < env.num_fi; d++) pool[d] = credit_pool[d] * env.num_planes;
      foreach (outstanding_samples[k]) begin
        int d;
        d = k % env.num_fi;
        if (pool[d] - outstanding_samples[k] < 54) pool_short[d]++;
        if (outstanding_samples[k] > outstanding_max[d]) outstanding_max[d] = outstanding_samples[k];
      end
      if (hot_classes)
        for (int c = 0; c < 6; c++)
          env.note($sformatf(
                   "  fi0 class %0d: on average %.1f cells requested and not granted, %.1f credits outstanding; %0d cells granted",
                   c, class_waiting[c] / real'(samples), class_outstanding[c] / real'(samples),
                   class_granted[c]));
      for (int d = 0; d < env.num_fi; d++) begin
        longint down_now;
        down_now = 0;
        for (int p = 0; p < env.num_planes; p++) down_now += env.down[env.link_index(d, p)].cells_in;
        env.note($sformatf("fi%0d: down links carried %.4f of their cell slots", d,
                           real'(down_now - down_before[d]) * 33.0 /
                           (4.0 * real'(env.num_planes) * real'(100 * samples))));
      end
      for (int fi = 0; fi < env.num_fi; fi++)
        env.note($sformatf(
                 "fi%0d: on average %.1f cells requested and not granted and %.1f granted and not sent as a source, %.1f credits outstanding as a destination",
                 fi,
                 waiting[fi] / real'(samples),
                 unsent[fi] / real'(samples),
                 outstanding[fi] / real'(samples)
                 ));
      for (int fi = 0; fi < env.num_fi; fi++)
        env.note($sformatf(
                 "fi%0d: held 54 or more granted cells not sent in %.1f%% of intervals, and its up links then carried %.4f of their cell slots",
                 fi,
                 100.0 * real'(backlog_slots[fi]) / real'(100 * samples),
                 real'(backlog_cells[fi]) * 33.0 / (4.0 * real'(env.num_planes) * real'(backlog_slots[fi] > 0 ? backlog_slots[fi] : 1))
                 ));
      for (int d = 0; d < env.num_fi; d++) begin
        string granted_text;
        string held_text;
        granted_text = "";
        held_text = "";
        for (int s = 0; s < env.num_fi; s++) begin
          granted_text = {granted_text, $sformatf(" %0d", pair_granted[8*d+s])};
          held_text = {held_text, $sformatf(" %.1f", pair_outstanding[8*d+s] / real'(samples))};
        end
        env.note($sformatf(
                 "fi%0d as a destination: credits outstanding at most %0d of a pool of %0d, pool room under 54 cells in %.1f%% of samples; granted to fi0 to fi%0d%s cells, outstanding on average%s",
                 d,
                 outstanding_max[d],
                 pool[d],
                 100.0 * real'(pool_short[d]) / real'(samples),
                 env.num_fi - 1,
                 granted_text,
                 held_text
                 ));
        if (egress_samples > 0)
          env.note($sformatf(
                   "fi%0d egress: %.1f unicast cells held on average, at most %0d; held plus credits outstanding %.1f on average, at most %0d, over %0d samples",
                   d,
                   egress_held_sum[d] / real'(egress_samples),
                   egress_held_max[d],
                   limit_count_sum[d] / real'(egress_samples),
                   limit_count_max[d],
                   egress_samples
                   ));
      end
      for (int p = 0; p < env.num_planes; p++) begin
        string text;
        text = "";
        for (int o = 0; o < env.num_fi; o++)
          text = {text, $sformatf(" %.1f (%0d)", queued_sum[p][o] / real'(samples), queued_max[p][o])};
        env.note($sformatf("pe%0d: unicast cells queued for output fi0 to fi%0d on average (at most)%s",
                           p, env.num_fi - 1, text));
      end
    endtask

    // Cells one destination grants each source, the credits each holds
    // there and the cells each waits for, every 100 cycles while sampling
    // is set
    bit sampling;

    task source_use(int dest);
      real held[8];
      real waiting[8];
      int held_max[8];
      longint granted[8];
      int last_grant[int];
      longint granted_all;
      logic [31:0] cap;
      int samples;
      samples = 0;
      granted_all = 0;
      foreach (held[s]) begin
        held[s] = 0.0;
        waiting[s] = 0.0;
        held_max[s] = 0;
        granted[s] = 0;
      end
      last_grant = ats_fab_lane::flow_grant_total;
      env.fi_apb[dest].read(REG_SOURCE_CAP, cap);
      while (sampling) begin
        env.cycles(100);
        samples++;
        for (int s = 0; s < env.num_fi; s++) begin
          int outstanding;
          outstanding = 0;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            int key;
            int requested;
            int grant;
            int returned;
            int arrived;
            key = 512 * dest + 8 * s + c;
            if (!ats_fab_lane::flow_req_total.exists(key)) continue;
            requested = ats_fab_lane::flow_req_total[key];
            grant = ats_fab_lane::flow_grant_total.exists(key) ? ats_fab_lane::flow_grant_total[key] : 0;
            returned = ats_fab_lane::flow_ret_total.exists(key) ? ats_fab_lane::flow_ret_total[key] : 0;
            arrived = ats_fab_lane::flow_cells_arrived.exists(key) ?
                int'(ats_fab_lane::flow_cells_arrived[key]) : 0;
            outstanding += (grant - returned - arrived) & 16'h3FFF;
            waiting[s] += real'((requested - grant) & 16'h3FFF);
            granted[s] += (grant - (last_grant.exists(key) ? last_grant[key] : 0)) & 16'h3FFF;
            granted_all += (grant - (last_grant.exists(key) ? last_grant[key] : 0)) & 16'h3FFF;
            last_grant[key] = grant;
          end
          held[s] += real'(outstanding);
          if (outstanding > held_max[s]) held_max[s] = outstanding;
        end
      end
      for (int s = 0; s < env.num_fi; s++)
        env.note($sformatf(
                 "fi%0d granted fi%0d %0d cells (%.4f of its grants) over %0d samples; fi%0d held %.1f credits on average, at most %0d (SOURCE_CAP %0d), and waited for %.1f cells",
                 dest,
                 s,
                 granted[s],
                 real'(granted[s]) / real'(granted_all > 0 ? granted_all : 1),
                 samples,
                 s,
                 held[s] / real'(samples > 0 ? samples : 1),
                 held_max[s],
                 cap,
                 waiting[s] / real'(samples > 0 ? samples : 1)
                 ));
    endtask

    // Data cells, chunks and host backpressure from now on
    longint link_cells_base[2][64];
    longint link_chunks_base[2][64];
    longint host_beats_base[256];

    function void link_use_start();
      for (int k = 0; k < env.num_fi * env.num_planes; k++) begin
        link_cells_base[0][k]  = env.up[k].cells_in;
        link_chunks_base[0][k] = env.up[k].chunks_in;
        link_cells_base[1][k]  = env.down[k].cells_in;
        link_chunks_base[1][k] = env.down[k].chunks_in;
      end
      for (int i = 0; i < env.num_fi * PORTS; i++) begin
        env.sources[i].clear_stop_record();
        host_beats_base[i] = env.sources[i].beats_sent;
      end
    endfunction

    // Each plane link carries at most four data cells per 33-cycle frame
    function void link_use_report(longint cycles);
      for (int fi = 0; fi < env.num_fi; fi++) begin
        longint cells[2];
        longint chunks[2];
        longint beats;
        longint waits;
        int backlog;
        for (int dir = 0; dir < 2; dir++) begin
          cells[dir]  = 0;
          chunks[dir] = 0;
        end
        for (int plane = 0; plane < env.num_planes; plane++) begin
          int k;
          k = env.link_index(fi, plane);
          cells[0]  += env.up[k].cells_in - link_cells_base[0][k];
          chunks[0] += env.up[k].chunks_in - link_chunks_base[0][k];
          cells[1]  += env.down[k].cells_in - link_cells_base[1][k];
          chunks[1] += env.down[k].chunks_in - link_chunks_base[1][k];
        end
        beats   = 0;
        waits   = 0;
        backlog = 0;
        for (int port = 0; port < PORTS; port++) begin
          beats += env.sources[fi*PORTS+port].beats_sent - host_beats_base[fi*PORTS+port];
          waits += env.sources[fi*PORTS+port].ready_wait_cycles;
          backlog += env.sources[fi*PORTS+port].queue.size();
        end
        env.note($sformatf(
                 "fi%0d: up links %.4f of their cell slots with %.4f of chunks used, down links %.4f with %.4f; hosts passed %.4f beats per port-cycle, met tready low on %0d cycles, %0d packets waiting",
                 fi,
                 real'(cells[0]) * 33.0 / (4.0 * real'(env.num_planes) * real'(cycles)),
                 real'(chunks[0]) / (15.0 * real'(cells[0] > 0 ? cells[0] : 1)),
                 real'(cells[1]) * 33.0 / (4.0 * real'(env.num_planes) * real'(cycles)),
                 real'(chunks[1]) / (15.0 * real'(cells[1] > 0 ? cells[1] : 1)),
                 real'(beats) / (real'(PORTS) * real'(cycles)),
                 waits,
                 backlog
                 ));
      end
    endfunction

    // Bytes the egress ports have passed so far, by source host port
    function void egress_bytes(ref longint bytes[256]);
      foreach (bytes[k]) bytes[k] = 0;
      for (int i = 0; i < env.num_fi * PORTS; i++)
      foreach (bytes[k]) bytes[k] += env.sinks[i].bytes_by_source[k];
    endfunction

    // Bytes each source has passed at FI 0 port 0 so far, and their sum
    function longint fairness_bytes(ref longint bytes[4]);
      longint now[256];
      longint total;
      egress_bytes(now);
      total = 0;
      foreach (bytes[s]) begin
        bytes[s] = now[PORTS*s];
        total += bytes[s];
      end
      return total;
    endfunction

    // Print the counts of every source to FI 0 port 0 at a set period, from
    // the host's beats to the egress bytes, to trace where a share is lost
    task fairness_trace(int period, longint stop_cycle);
      while (env.ctrl.cycle < stop_cycle) begin
        longint bytes[4];
        env.cycles(period);
        void'(fairness_bytes(bytes));
        for (int s = 0; s < env.num_fi; s++) begin
          int key;
          key = 8 * s;
          env.note($sformatf(
                   "trace: cycle %0d fi%0d beats %0d waits %0d requested %0d granted %0d sent %0d arrived %0d bytes %0d",
                   env.ctrl.cycle, s,
                   env.sources[PORTS*s].beats_sent,
                   env.sources[PORTS*s].ready_wait_cycles,
                   ats_fab_lane::flow_req_total.exists(key) ? ats_fab_lane::flow_req_total[key] : -1,
                   ats_fab_lane::flow_grant_total.exists(key) ? ats_fab_lane::flow_grant_total[key] : -1,
                   ats_fab_lane::flow_cells_sent.exists(key) ? ats_fab_lane::flow_cells_sent[key] : -1,
                   ats_fab_lane::flow_cells_arrived.exists(key) ? ats_fab_lane::flow_cells_arrived[key] : -1,
                   bytes[s]));
        end
      end
    endtask

    // Four sources at full rate into one output, weights 1:1:2:4. Shares
    // are counted in bytes per transfer at the egress port over 20,000
    // cells from the end of the warm-up, and each 4,000-cell block is
    // reported on the way.
    task fairness();
      ats_fab_stream_traffic traffic;
      int weights[4];
      longint base[4];
      longint block_base[4];
      longint bytes[4];
      real shares[4];
      longint total;
      longint block_total;
      longint window_bytes;
      longint block_bytes;
      int weight_sum;
      int blocks;

      weights = '{1, 1, 2, 4};
      weight_sum = 8;
      window_bytes = plusarg_int("cells", 20000) * CELL_PAYLOAD_CHUNKS * 16;
      block_bytes = plusarg_int("block_cells", 4000) * CELL_PAYLOAD_CHUNKS * 16;
      traffic = new(env.seed, env.num_fi);
      for (int fi = 0; fi < env.num_fi; fi++) traffic.set(fi, 0, 0, 0, 9216, 9216);
      random_hosts(868, 868, 0, 1000);

      // Set each source's offered rate
      for (int s = 0; s < env.num_fi; s++)
        env.sources[PORTS*s].rate_permille =
            plusarg_int(s == 0 ? "fi0_permille" : "other_permille", 868);
      env.bring_up();
      for (int s = 0; s < env.num_fi; s++)
        env.fi_apb[0].table_write(TBL_SOURCE_WEIGHT, 8 * s + 0, weights[s]);

      // Write credit limits only when given, because the register accesses
      // would otherwise move the start of traffic
      if ($test$plusargs("fi_credit_pool") || $test$plusargs("fi_total_limit") ||
          $test$plusargs("fi_source_cap") || $test$plusargs("fi_class_limit"))
        limit_overrides();
      env.set_traffic(traffic);

      // Offer on a fixed schedule where asked
      for (int s = 0; s < env.num_fi; s++)
        if (plusarg_int(s == 0 ? "fi0_schedule" : "other_schedule", 0) != 0)
          env.sources[PORTS*s].start_offers();
      if (plusarg_int("trace_period", 0) > 0)
        fork
          fairness_trace(plusarg_int("trace_period", 0),
                         env.ctrl.cycle + plusarg_int("trace_cycles", 20000));
          begin
          end
        join_any
      env.cycles(plusarg_int("warmup", 5000));

      // Count the window from the end of the warm-up
      void'(fairness_bytes(base));
      block_base = base;
      blocks = 0;
      env.note($sformatf("fairness: measuring %0d bytes of payload from cycle %0d",
                         window_bytes, env.ctrl.cycle));
      start_control_use();
      sampling = 1'b1;
      fork
        begin
          while (1) begin
            env.cycles(100);
            total = fairness_bytes(bytes) - (base[0] + base[1] + base[2] + base[3]);

            // Report each block as it closes
            block_total = 0;
            foreach (bytes[s]) block_total += bytes[s] - block_base[s];
            if (block_total >= block_bytes || total >= window_bytes) begin
              foreach (shares[s]) shares[s] = real'(bytes[s] - block_base[s]) / real'(block_total);
              env.note($sformatf(
                       "fairness: block %0d of %0d bytes to cycle %0d, shares %.4f %.4f %.4f %.4f",
                       blocks, block_total, env.ctrl.cycle,
                       shares[0], shares[1], shares[2], shares[3]));
              block_base = bytes;
              blocks++;
            end
            if (total >= window_bytes) break;
          end
          foreach (shares[s]) shares[s] = real'(bytes[s] - base[s]) / real'(total);
          sampling = 1'b0;
        end
        source_use(0);
      join
      env.note($sformatf(
               "fairness: %0d bytes at fi0 port 0 over %0d cycles",
               total,
               env.ctrl.cycle - control_up.start_cycle
               ));
      report_control_use();
      for (int s = 0; s < env.num_fi; s++) begin
        real target;
        target = real'(weights[s]) / real'(weight_sum);
        env.note($sformatf(
                 "fairness: source fi%0d weight %0d share %.4f, target %.4f",
                 s,
                 weights[s],
                 shares[s],
                 target
                 ));
        env.check(shares[s] >= target * 0.98 && shares[s] <= target * 1.02, $sformatf(
                  "fi%0d share %.4f is not within 2%% of %.4f", s, shares[s], target));
      end
      env.stop_traffic();
      env.drain(30000);
    endtask

    // One output oversubscribed fourfold; the run is repeated without it.
    // Every source offers on a fixed schedule, so a flow that the fabric
    // holds back falls behind its offers, and its throughput is the bytes
    // its egress ports passed in the window over the bytes it offered in it.
    // The hosts honour the stop vector after 32 cycles, as the specification
    // expects of a host that must not meet tready low (+honour_stop=0 turns
    // this off).
    task isolation();
      longint p99[2];
      real ratio_worst[2];
      for (int phase = 0; phase < 2; phase++) begin
        ats_fab_stream_traffic traffic;
        longint latencies[$];
        longint fabric_latencies[$];
        longint ideal[$];
        longint base[256];
        longint now[256];
        longint start;
        longint stop;
        longint ready_waits[256];
        int window;
        int worst;
        traffic = new(env.seed, env.num_fi);
        traffic.class_skip = 1;
        for (int fi = 0; fi < env.num_fi; fi++)
        for (int port = 0; port < PORTS; port++)
        if (port == 1) begin
          if (phase == 1) traffic.set(fi, port, 0, 1, 1000, 9216);
        end else traffic.set(fi, port, -1, -1, 64, 9216);
        for (int i = 0; i < env.num_fi * PORTS; i++) begin
          env.sources[i].rate_permille = (i % PORTS == 1) ? 1000 : 500;
          env.sources[i].log_offers = 1'b1;
          env.sources[i].honour_stop = plusarg_int("honour_stop", 1) != 0;
          env.sources[i].stop_delay = plusarg_int("stop_delay", 32);
          env.sinks[i].set_ready(READY_ALWAYS);
        end
        env.sb = new($sformatf("isolation %0d", phase), env.model);
        for (int i = 0; i < env.num_fi * PORTS; i++) begin
          env.sources[i].listener = env.sb.ingress;
          env.sinks[i].listener   = env.sb;
          env.sources[i].offer_log_cycle.delete();
          env.sources[i].offer_log_bytes.delete();
        end
        env.note($sformatf("isolation run %0d %s the hotspot", phase, phase ? "with" : "without"));
        ats_fab_lane::clear_flows();
        env.bring_up();
        limit_overrides();
        env.set_traffic(traffic);
        for (int i = 0; i < env.num_fi * PORTS; i++) env.sources[i].start_offers();
        window = plusarg_int("window", 30000);
        env.cycles(plusarg_int("warmup", 5000));
        start = env.ctrl.cycle;
        egress_bytes(base);
        for (int i = 0; i < env.num_fi * PORTS; i++) begin
          env.sources[i].clear_stop_record();
          env.sources[i].ready_wait_cycles = 0;
        end
        credit_use(window, 1'b1);
        stop = env.ctrl.cycle;
        egress_bytes(now);
        for (int i = 0; i < env.num_fi * PORTS; i++) ready_waits[i] = env.sources[i].ready_wait_cycles;
        env.cycles(3000);
        env.stop_traffic();
        env.drain(20000);

        // Throughput of every flow but the hotspot's
        ratio_worst[phase] = 1.0;
        worst = -1;
        for (int i = 0; i < env.num_fi * PORTS; i++) begin
          longint offered;
          longint delivered;
          if (i % PORTS == 1) continue;
          offered   = env.sources[i].offered_between(start, stop);
          delivered = now[i] - base[i];
          if (offered > 0 && real'(delivered) / real'(offered) < ratio_worst[phase]) begin
            ratio_worst[phase] = real'(delivered) / real'(offered);
            worst = i;
          end
        end

        // Latency from the scheduled offer to the last transfer at the egress
        foreach (env.sb.delivered_log[k]) begin
          if (env.sb.delivered_log[k].pkt.src_port == 1) continue;
          if (env.sb.delivered_log[k].pkt.offer_cycle < start ||
              env.sb.delivered_log[k].pkt.offer_cycle >= stop)
            continue;
          latencies.push_back(
              env.sb.delivered_log[k].deliver_cycle - env.sb.delivered_log[k].pkt.offer_cycle);
          fabric_latencies.push_back(env.sb.delivered_log[k].latency);
          ideal.push_back(env.sb.delivered_log[k].ideal_latency);
        end
        p99[phase] = percentile(latencies, 99);
        env.note($sformatf(
                 "isolation run %0d: worst flow (fi%0d port %0d) passed %.4f of its offered bytes; p99 latency %0d cycles from offer, %0d from the host's last transfer (ideal output-queued switch %0d), over %0d packets",
                 phase,
                 worst / PORTS,
                 worst % PORTS,
                 ratio_worst[phase],
                 p99[phase],
                 percentile(
                     fabric_latencies, 99
                 ),
                 percentile(
                     ideal, 99
                 ),
                 latencies.size()
                 ));
        isolation_breakdown(start, stop, worst, ready_waits);
        if (env.sb.final_check() != 0) env.fail($sformatf("isolation run %0d mismatches", phase));
        for (int i = 0; i < env.num_fi * PORTS; i++) env.sources[i].offer_ahead = 1'b0;
      end
      isolation_verdict(ratio_worst[1], p99);
    endtask

    // Throughput of the worst other flow with the hotspot, and the p99
    // latency of the other flows without and with it
    function void isolation_verdict(real ratio_worst, longint p99[2]);
      env.check(ratio_worst >= 0.99, $sformatf(
                "a flow kept %.4f of its offered throughput with the hotspot, target 0.99",
                ratio_worst));
      env.check(real'(p99[1]) <= 1.2 * real'(p99[0]), $sformatf(
                "p99 latency %0d with the hotspot against %0d without, target within 1.2 times",
                p99[1],
                p99[0]
                ));
    endfunction

    // One destination FI oversubscribed fourfold by host ports that also
    // send to the other FIs; the run is repeated without the hotspot. A
    // flow is a source host port and a destination FI. The hot FI's host
    // ports take a transfer on a share of cycles, and every host honours the
    // stop vector.
    task isolation_mixed();
      longint p99[2];
      real ratio_worst[2];
      real ratios[2][4][256];
      int worst_flow[2];
      int hot_fi;
      int hot_permille;
      int rate;
      int ready;
      hot_fi = 0;
      hot_permille = plusarg_int("hot_permille", 250);
      rate = plusarg_int("rate", 600);

      // Offered to the hot FI over what its ports take: 16 rate hot / 4 ready
      ready = (PORTS * env.num_fi * rate * hot_permille) / (4 * PORTS * 1000);
      for (int phase = 0; phase < 2; phase++) begin
        ats_fab_hotspot_traffic traffic;
        longint latencies[$];
        longint base[4][256];
        longint now[4][256];
        longint offered[4][256];
        longint start;
        longint stop;
        int window;
        int worst;
        int worst_dest;
        traffic = new(env.seed, env.num_fi, hot_fi, hot_permille, phase == 1,
                      plusarg_int("min_length", 64), plusarg_int("max_length", 2048));
        for (int i = 0; i < env.num_fi * PORTS; i++) begin
          env.sources[i].rate_permille = rate;
          env.sources[i].log_offers = 1'b1;
          env.sources[i].honour_stop = plusarg_int("honour_stop", 1) != 0;
          env.sources[i].stop_delay = plusarg_int("stop_delay", 32);
          if (i / PORTS == hot_fi) env.sinks[i].set_ready(READY_RANDOM, ready);
          else env.sinks[i].set_ready(READY_ALWAYS);
        end
        env.sb = new($sformatf("isolation %0d", phase), env.model);
        for (int i = 0; i < env.num_fi * PORTS; i++) begin
          env.sources[i].listener = env.sb.ingress;
          env.sinks[i].listener   = env.sb;
          env.sources[i].offer_log_cycle.delete();
          env.sources[i].offer_log_bytes.delete();
        end
        env.note($sformatf(
                 "isolation run %0d %s the hotspot: every port offers %0d per thousand, %0d per thousand of it to fi%0d, whose ports take %0d per thousand",
                 phase, phase ? "with" : "without", rate, hot_permille, hot_fi, ready));
        ats_fab_lane::clear_flows();
        env.bring_up();
        limit_overrides();
        env.set_traffic(traffic);
        for (int i = 0; i < env.num_fi * PORTS; i++) env.sources[i].start_offers();
        window = plusarg_int("window", 30000);
        env.cycles(plusarg_int("warmup", 10000));
        start = env.ctrl.cycle;
        for (int d = 0; d < env.num_fi; d++)
          for (int k = 0; k < 256; k++) begin
            base[d][k] = 0;
            for (int port = 0; port < PORTS; port++)
              base[d][k] += env.sinks[d*PORTS+port].bytes_by_source[k];
          end
        for (int i = 0; i < env.num_fi * PORTS; i++) begin
          env.sources[i].clear_stop_record();
          env.sources[i].ready_wait_cycles = 0;
        end
        env.note("measuring");
        credit_use(window);
        stop = env.ctrl.cycle;
        for (int d = 0; d < env.num_fi; d++)
          for (int k = 0; k < 256; k++) begin
            now[d][k] = 0;
            for (int port = 0; port < PORTS; port++)
              now[d][k] += env.sinks[d*PORTS+port].bytes_by_source[k];
          end
        env.cycles(3000);
        env.stop_traffic();
        for (int i = 0; i < env.num_fi * PORTS; i++)
          if (i / PORTS == hot_fi) env.sinks[i].set_ready(READY_ALWAYS);
        env.drain(40000);

        // Bytes offered in the window by flow
        for (int d = 0; d < env.num_fi; d++) for (int k = 0; k < 256; k++) offered[d][k] = 0;
        foreach (traffic.offered[i]) begin
          ats_fab_packet pkt;
          pkt = traffic.offered[i];
          if (pkt.offer_cycle >= start && pkt.offer_cycle < stop)
            offered[pkt.dest][PORTS*pkt.src_fi+pkt.src_port] += pkt.length;
        end

        // Throughput of every flow to the other FIs
        ratio_worst[phase] = 1.0;
        worst = -1;
        worst_dest = -1;
        for (int d = 0; d < env.num_fi; d++) begin
          longint hot_offered;
          longint hot_delivered;
          hot_offered = 0;
          hot_delivered = 0;
          for (int k = 0; k < env.num_fi * PORTS; k++) begin
            real ratio;
            if (d == hot_fi) begin
              hot_offered += offered[d][k];
              hot_delivered += now[d][k] - base[d][k];
              continue;
            end
            if (offered[d][k] == 0) begin
              env.fail($sformatf("fi%0d.p%0d offered nothing to fi%0d in the window", k / PORTS,
                                 k % PORTS, d));
              continue;
            end
            ratio = real'(now[d][k] - base[d][k]) / real'(offered[d][k]);
            ratios[phase][d][k] = ratio;
            if (ratio < ratio_worst[phase]) begin
              ratio_worst[phase] = ratio;
              worst = k;
              worst_dest = d;
            end
          end
          if (d == hot_fi && phase == 1)
            env.note($sformatf("isolation run 1: the hot fi%0d passed %.4f of the bytes offered to it",
                               hot_fi, real'(hot_delivered) / real'(hot_offered)));
        end

        // Latency from the scheduled offer to the last transfer at the egress
        foreach (env.sb.delivered_log[k]) begin
          if (env.sb.delivered_log[k].pkt.dest == hot_fi) continue;
          if (env.sb.delivered_log[k].pkt.offer_cycle < start ||
              env.sb.delivered_log[k].pkt.offer_cycle >= stop)
            continue;
          latencies.push_back(
              env.sb.delivered_log[k].deliver_cycle - env.sb.delivered_log[k].pkt.offer_cycle);
        end
        p99[phase] = percentile(latencies, 99);
        env.note($sformatf(
                 "isolation run %0d: worst flow (fi%0d port %0d to fi%0d) passed %.4f of its offered bytes; p50 latency %0d, p99 %0d cycles from offer over %0d packets",
                 phase,
                 worst / PORTS,
                 worst % PORTS,
                 worst_dest,
                 ratio_worst[phase],
                 percentile(
                     latencies, 50
                 ),
                 p99[phase],
                 latencies.size()
                 ));
        worst_flow[phase] = 256 * worst_dest + worst;
        if (env.sb.final_check() != 0) env.fail($sformatf("isolation run %0d mismatches", phase));
        for (int i = 0; i < env.num_fi * PORTS; i++) env.sources[i].offer_ahead = 1'b0;
      end

      // Each run's worst flow in the other run, which offers the same packets
      for (int phase = 0; phase < 2; phase++) begin
        int d;
        int k;
        d = worst_flow[phase] / 256;
        k = worst_flow[phase] % 256;
        if (d >= 0 && d < 4 && k >= 0)
          env.note($sformatf(
                   "fi%0d port %0d to fi%0d passed %.4f of its offered bytes without the hotspot and %.4f with it",
                   k / PORTS, k % PORTS, d, ratios[0][d][k], ratios[1][d][k]));
      end
      isolation_verdict(ratio_worst[1], p99);
    endtask

    // One class-0 flow from FI 1 port 0 to FI 0, whose egress port 0 is
    // otherwise idle, beside class-1 traffic from port 1 of FIs 1 to 3 that
    // feeds FI 0's port 1 threefold. The run is repeated without the class-1
    // traffic, and the flow must keep the isolation target. The class-1
    // cells that wait in FI 0's egress count against the total limit that
    // the class-0 flow shares, so its grants wait for port 1 to drain.
    task shared_room();
      longint p99[2];
      real ratio[2];
      int flow;
      flow = PORTS * 1 + 0;
      for (int phase = 0; phase < 2; phase++) begin
        ats_fab_stream_traffic traffic;
        longint latencies[$];
        longint base[256];
        longint now[256];
        longint start;
        longint stop;
        traffic = new(env.seed, env.num_fi);
        traffic.set(1, 0, 0, 0, 64, 9216);
        if (phase == 1) for (int fi = 1; fi < env.num_fi; fi++) traffic.set(fi, 1, 0, 1, 1000, 9216);
        for (int i = 0; i < env.num_fi * PORTS; i++) begin
          env.sources[i].rate_permille = (i % PORTS == 1) ? 1000 : plusarg_int("rate", 300);
          env.sources[i].log_offers = 1'b1;
          env.sources[i].honour_stop = 1'b1;
          env.sources[i].stop_delay = plusarg_int("stop_delay", 32);
          env.sinks[i].set_ready(READY_ALWAYS);
        end
        env.sb = new($sformatf("shared room %0d", phase), env.model);
        for (int i = 0; i < env.num_fi * PORTS; i++) begin
          env.sources[i].listener = env.sb.ingress;
          env.sinks[i].listener   = env.sb;
          env.sources[i].offer_log_cycle.delete();
          env.sources[i].offer_log_bytes.delete();
        end
        env.note($sformatf("shared room run %0d %s the class-1 traffic to fi0 port 1", phase,
                           phase ? "with" : "without"));
        ats_fab_lane::clear_flows();
        env.bring_up();
        limit_overrides();
        env.set_traffic(traffic);
        for (int i = 0; i < env.num_fi * PORTS; i++) env.sources[i].start_offers();
        env.cycles(plusarg_int("warmup", 5000));
        start = env.ctrl.cycle;
        egress_bytes(base);
        credit_use(plusarg_int("window", 20000), 1'b1);
        stop = env.ctrl.cycle;
        egress_bytes(now);
        env.cycles(3000);
        env.stop_traffic();
        env.drain(20000);

        // Bytes and latency of the class-0 flow
        ratio[phase] = real'(now[flow] - base[flow]) / real'(env.sources[flow].offered_between(start, stop));
        foreach (env.sb.delivered_log[k]) begin
          ats_fab_packet pkt;
          pkt = env.sb.delivered_log[k].pkt;
          if (PORTS * pkt.src_fi + pkt.src_port != flow) continue;
          if (pkt.offer_cycle < start || pkt.offer_cycle >= stop) continue;
          latencies.push_back(env.sb.delivered_log[k].deliver_cycle - pkt.offer_cycle);
        end
        p99[phase] = percentile(latencies, 99);
        env.note($sformatf(
                 "shared room run %0d: fi1 port 0 to fi0 passed %.4f of its offered bytes; p50 latency %0d, p99 %0d cycles from offer over %0d packets",
                 phase,
                 ratio[phase],
                 percentile(
                     latencies, 50
                 ),
                 p99[phase],
                 latencies.size()
                 ));
        if (env.sb.final_check() != 0) env.fail($sformatf("shared room run %0d mismatches", phase));
        for (int i = 0; i < env.num_fi * PORTS; i++) env.sources[i].offer_ahead = 1'b0;
      end
      isolation_verdict(ratio[1], p99);
    endtask

    // Latency and delivery of the other flows by destination, with the hot
    // destination and class apart, and the cycles their hosts met tready low
    function void isolation_breakdown(longint start, longint stop, int worst,
                                      longint ready_waits[256]);
      longint latencies[16][$];
      longint offered[16];
      longint delivered[16];
      longint waits;
      foreach (offered[g]) begin
        offered[g]   = 0;
        delivered[g] = 0;
      end
      foreach (env.sb.delivered_log[k]) begin
        ats_fab_packet pkt;
        int group;
        pkt = env.sb.delivered_log[k].pkt;
        if (pkt.src_port == 1 || pkt.offer_cycle < start || pkt.offer_cycle >= stop) continue;
        group = 2 * pkt.dest + ((pkt.dest == 0 && pkt.traffic_class == 1) ? 1 : 0);
        latencies[group].push_back(env.sb.delivered_log[k].deliver_cycle - pkt.offer_cycle);
        offered[group] += pkt.length;
        if (env.sb.delivered_log[k].deliver_cycle < stop) delivered[group] += pkt.length;
      end
      for (int group = 0; group < 2 * env.num_fi; group++) begin
        if (latencies[group].size() == 0) continue;
        env.note($sformatf(
                 "  to fi%0d%s: %0d packets, p50 %0d, p99 %0d cycles from offer, %.4f of bytes delivered by the window end",
                 group / 2,
                 (group % 2) ? " class 1" : (group == 0 ? " other classes" : ""),
                 latencies[group].size(),
                 percentile(
                     latencies[group], 50
                 ),
                 percentile(
                     latencies[group], 99
                 ),
                 real'(delivered[group]) / real'(offered[group])
                 ));
      end
      waits = 0;
      for (int i = 0; i < env.num_fi * PORTS; i++) if (i % PORTS != 1) waits += ready_waits[i];
      env.note($sformatf(
               "  other hosts met tready low on %0d cycles in all, the worst flow's host on %0d",
               waits,
               worst >= 0 ? ready_waits[worst] : 0
               ));
    endfunction

    // Uniform random destinations at 100% offered load. The hosts offer on a
    // fixed schedule whether or not the ports take the packets, and the
    // delivered bytes are counted per transfer at the egress ports.
    task throughput();
      ats_fab_stream_traffic traffic;
      longint base[256];
      longint now[256];
      longint start;
      longint stop;
      longint offered;
      longint delivered;
      real ratio;
      real floor;
      string floor_text;
      ats_fab_loop_probe loop;
      traffic = new(env.seed, env.num_fi);

      // Only the ports of the first sending_fi FIs offer, so that +sending_fi=1
      // loads one source against destinations that grant it alone
      for (int i = 0; i < plusarg_int("sending_fi", env.num_fi) * PORTS; i++)
        traffic.set(i / PORTS, i % PORTS, -1, 0, plusarg_int("min_length", 64), plusarg_int(
                    "max_length", 9216));
      for (int i = 0; i < env.num_fi * PORTS; i++) begin
        env.sources[i].rate_permille = 868;
        env.sources[i].back_to_back = plusarg_int("back_to_back", 0) != 0;
        env.sources[i].log_offers = 1'b1;
        env.sinks[i].set_ready(READY_ALWAYS);
      end
      loop = new();
      ats_fab_loop_probe::probe = loop;
      env.bring_up();
      limit_overrides();
      env.set_traffic(traffic);
      for (int i = 0; i < env.num_fi * PORTS; i++) env.sources[i].start_offers();
      env.cycles(plusarg_int("warmup", 20000));
      start = env.ctrl.cycle;
      egress_bytes(base);
      start_control_use();
      link_use_start();
      loop.measuring = 1'b1;
      env.note("measuring throughput");
      credit_use(plusarg_int("window", 100000));
      stop = env.ctrl.cycle;
      loop.measuring = 1'b0;
      egress_bytes(now);
      report_control_use();
      link_use_report(stop - start);
      loop.report("throughput");
      offered = 0;
      for (int i = 0; i < env.num_fi * PORTS; i++)
        offered += env.sources[i].offered_between(start, stop);
      delivered = 0;
      foreach (now[k]) delivered += now[k] - base[k];
      ratio = real'(delivered) / real'(offered);
      env.note($sformatf(
               "throughput: %0d of %0d offered bytes delivered over %0d cycles, %.4f",
               delivered,
               offered,
               stop - start,
               ratio
               ));
      env.check(ratio >= 0.97, $sformatf("throughput %.4f, target 0.97", ratio));

      // Hold the figure that the known issues give for a missed target
      if ($value$plusargs("floor=%s", floor_text)) begin
        floor = floor_text.atoreal();
        if (floor <= 0.0) env.fail($sformatf("+floor=%s is no throughput figure", floor_text));
        env.check(ratio >= floor, $sformatf("throughput %.4f is below the floor of %.4f", ratio, floor));
      end
      env.cycles(3000);
      env.stop_traffic();
      env.drain(30000);
    endtask

    // Light unicast load to random destinations, with the legs of the credit
    // loop timed at the FIs' ports from the first packet to the drain
    task loop_latency();
      ats_fab_stream_traffic traffic;
      ats_fab_loop_probe loop;
      traffic = new(env.seed, env.num_fi);
      for (int i = 0; i < env.num_fi * PORTS; i++) begin
        traffic.set(i / PORTS, i % PORTS, -1, 0, plusarg_int("min_length", 64),
                    plusarg_int("max_length", 1500));
        env.sources[i].rate_permille = plusarg_int("rate", 30);
        env.sinks[i].set_ready(READY_ALWAYS);
      end
      loop = new();
      ats_fab_loop_probe::probe = loop;
      env.bring_up();
      env.note($sformatf("every host port offers %0d transfers per thousand cycles for %0d cycles",
                         plusarg_int("rate", 30), plusarg_int("window", 20000)));
      loop.measuring = 1'b1;
      env.set_traffic(traffic);
      env.cycles(plusarg_int("window", 20000));
      env.stop_traffic();
      env.drain(20000);
      loop.measuring = 1'b0;
      loop.report("loop_latency");
      expect_all_delivered();

      // Check that every leg was timed
      env.check(loop.request_leg.size() > 0, "no request was timed");
      env.check(loop.grant_leg.size() > 0, "no grant was timed");
      env.check(loop.source_leg.size() > 0, "no grant was timed to its first cell");
      env.check(loop.cell_leg.size() > 0, "no cell was timed");
      env.check(loop.egress_leg.size() > 0, "no packet was timed from its last cell");
      env.check(loop.round_trip.size() > 0, "no request was timed to its grant");
      env.check(loop.credit_loop.size() > 0, "no grant was timed to its first cell's arrival");

      // Check the credit protocol as the links carry it
      env.check(loop.unanswered() == 0, $sformatf("%0d requests were never answered",
                                                  loop.unanswered()));
      env.check(loop.unmatched_cells == 0, $sformatf(
                "%0d cells were sent beyond the grants their source received", loop.unmatched_cells));

      // Check the loop against the lifetime that the pool is sized for
      env.check(percentile(loop.round_trip, 100) <= CREDIT_LIFETIME_CYCLES, $sformatf(
                "a request waited %0d cycles for its grant, above %0d",
                percentile(loop.round_trip, 100), CREDIT_LIFETIME_CYCLES));
      env.check(percentile(loop.credit_loop, 100) <= CREDIT_LIFETIME_CYCLES, $sformatf(
                "a grant's first cell arrived %0d cycles after the grant left, above %0d",
                percentile(loop.credit_loop, 100), CREDIT_LIFETIME_CYCLES));
      ats_fab_loop_probe::probe = null;
    endtask
  endclass

endpackage
