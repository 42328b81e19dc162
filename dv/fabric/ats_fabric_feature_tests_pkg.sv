// Fabric tests of the stop vector, multicast, faults and statistics

package ats_fabric_feature_tests_pkg;
  import ats_pkg::*;
  import ats_fabric_pkg::*;
  import ats_fabric_bfm_pkg::*;
  import ats_fabric_sb_pkg::*;
  import ats_fabric_env_pkg::*;
  import ats_fabric_tests_pkg::*;

  // Packets offered on a schedule of their own, to a list of destinations in
  // turn. A source that falls behind finds the packets whose time has come.
  class ats_fab_timed_traffic extends ats_fab_traffic;
    ats_fab_random rng;
    bit enabled[64];
    bit started[64];
    int rate_permille[64];
    real next_time[64];
    int dests[64][$];
    bit mcast_of[64];
    int class_of[64];
    int length_lo[64];
    int length_hi[64];
    int turn[64];
    ats_fab_packet offered[$];

    function new(longint unsigned seed);
      rng = new(seed);
    endfunction

    // Packets go to dest, or to dest and other_dest in turn
    function void set(int fi, int port, int dest, int other_dest, bit mcast, int traffic_class,
                      int lo, int hi, int rate);
      int index;
      index = fi * PORTS + port;
      enabled[index] = 1'b1;
      started[index] = 1'b0;
      dests[index].delete();
      dests[index].push_back(dest);
      if (other_dest >= 0) dests[index].push_back(other_dest);
      mcast_of[index] = mcast;
      class_of[index] = traffic_class;
      length_lo[index] = lo;
      length_hi[index] = hi;
      rate_permille[index] = rate;
      turn[index] = 0;
    endfunction

    function void stop(int fi, int port);
      enabled[fi*PORTS+port] = 1'b0;
    endfunction

    function void stop_all();
      foreach (enabled[i]) enabled[i] = 1'b0;
    endfunction

    virtual function ats_fab_packet next(int fi, int port, longint cycle);
      ats_fab_packet pkt;
      int index;
      int dest;
      index = fi * PORTS + port;
      if (!enabled[index]) return null;
      if (!started[index]) begin
        started[index] = 1'b1;
        next_time[index] = real'(cycle);
      end
      if (real'(cycle) < next_time[index]) return null;
      dest = dests[index][turn[index]];
      turn[index] = (turn[index] + 1) % dests[index].size();
      pkt = new(fi, port, class_of[index], mcast_of[index], dest,
                rng.range(length_lo[index], length_hi[index]));
      pkt.offer_cycle = longint'(next_time[index]);
      next_time[index] += real'(pkt.beats()) * 1000.0 / real'(rate_permille[index]);
      offered.push_back(pkt);
      return pkt;
    endfunction

    // Bytes offered by one source port to one destination in [from, to_cycle)
    function longint offered_bytes(int fi, int port, int dest, longint from, longint to_cycle);
      longint total;
      total = 0;
      foreach (offered[i]) begin
        if (offered[i].src_fi != fi || offered[i].src_port != port) continue;
        if (offered[i].dest != dest) continue;
        if (offered[i].offer_cycle >= from && offered[i].offer_cycle < to_cycle)
          total += offered[i].length;
      end
      return total;
    endfunction
  endclass

  // Random unicast and multicast from chosen ports, a count per port
  class ats_fab_mixed_traffic extends ats_fab_traffic;
    ats_fab_random rng;
    int left[64];
    int groups[$];
    int unicast_dests[$];
    int mcast_permille;
    int bad_permille;
    int min_length;
    int max_length;

    function new(longint unsigned seed, int per_port);
      rng = new(seed);
      foreach (left[i]) left[i] = per_port;
      mcast_permille = 600;
      min_length = 64;
      max_length = 4000;
    endfunction

    function void silence(int fi);
      for (int port = 0; port < PORTS; port++) left[fi*PORTS+port] = 0;
    endfunction

    virtual function ats_fab_packet next(int fi, int port, longint cycle);
      ats_fab_packet pkt;
      packet_kind_e kind;
      int index;
      int length;
      bit mcast;
      int dest;
      index = fi * PORTS + port;
      if (left[index] == 0) return null;
      if (left[index] > 0) left[index]--;
      mcast = groups.size() > 0 && rng.chance(mcast_permille);
      dest = mcast ? groups[rng.range(0, groups.size() - 1)] :
          unicast_dests[rng.range(0, unicast_dests.size() - 1)];
      length = rng.range(min_length, max_length);
      kind = PKT_GOOD;
      if (rng.chance(bad_permille)) begin
        kind = rng.chance(500) ? PKT_SHORT : PKT_KEEP_HOLE;
        if (kind == PKT_SHORT) length = rng.range(1, 63);
      end
      pkt = new(fi, port, rng.range(0, 7), mcast, dest, length, kind);
      return pkt;
    endfunction
  endclass

  // A traffic pattern of its own for each host port
  class ats_fab_port_traffic extends ats_fab_traffic;
    ats_fab_traffic by_port[64];

    function void set(int fi, int port, ats_fab_traffic traffic);
      by_port[fi*PORTS+port] = traffic;
    endfunction

    virtual function ats_fab_packet next(int fi, int port, longint cycle);
      if (by_port[fi*PORTS+port] == null) return null;
      return by_port[fi*PORTS+port].next(fi, port, cycle);
    endfunction
  endclass

  class ats_fabric_feature_tests extends ats_fabric_tests;

    function new(ats_fabric_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "stop_honoured": stop_isolation(1'b1);
        "stop_ignored": stop_isolation(1'b0);
        "voq_port_share": voq_port_share();
        "mcast_groups": mcast_groups();
        "mcast_fi_off": mcast_fi_off();
        "mcast_egress_stall": mcast_egress_stall();
        "mcast_slow_member": mcast_slow_member();
        "mcast_plane_fail": mcast_plane_fail();
        "mcast_cut": mcast_cut();
        "fi_power_off": fi_power_off();
        "fi_double_reset": fi_double_reset();
        "pe_reset_in_restart": pe_reset_in_restart();
        "plane_flap": plane_flap();
        "statistics": statistics();
        "registers_unmapped": registers_unmapped();
        default: super.run(name);
      endcase
    endtask

    // Delivered over offered bytes of one flow, both taken in one window
    function real flow_ratio(ats_fab_timed_traffic traffic, int fi, int port, int dest,
                             longint from, longint to_cycle);
      longint offered;
      longint delivered;
      offered = traffic.offered_bytes(fi, port, dest, from, to_cycle);
      delivered = env.sb.delivered_bytes(fi, port, dest, from, to_cycle);
      env.note($sformatf(
               "fi%0d.p%0d to fi%0d: %0d of %0d offered bytes delivered in cycles %0d to %0d",
               fi,
               port,
               dest,
               delivered,
               offered,
               from,
               to_cycle
               ));
      if (offered == 0) begin
        env.fail($sformatf("fi%0d.p%0d offered nothing to fi%0d in the window", fi, port, dest));
        return 0.0;
      end
      return real'(delivered) / real'(offered);
    endfunction

    // Wait until one of an FI's links has carried a number of cells of one
    // multicast segment, which is still open, and give that link's plane
    task wait_mcast_cells(int fi, int count, output int plane, output bit found);
      int cells;
      found = 1'b0;
      plane = -1;
      cells = 0;
      for (int i = 0; i < 40000 && !found; i++) begin
        env.cycles(1);
        for (int p = 0; p < env.num_planes && !found; p++) begin
          ats_fab_lane lane;
          lane = env.up[env.link_index(fi, p)];
          if (plane == p && !lane.mcast_open) plane = -1;
          else if (plane == p && lane.cells_in >= cells + count - 1) found = 1'b1;
          else if (plane < 0 && lane.mcast_open) begin
            plane = p;
            cells = lane.cells_in;
          end
        end
      end
    endtask

    function bit mcast_senders_idle();
      for (int fi = 1; fi <= 2; fi++)
      for (int port = 1; port < PORTS; port++) if (!env.sources[fi*PORTS+port].idle()) return 1'b0;
      return 1'b1;
    endfunction

    function int copies_at_sender();
      int count;
      count = 0;
      foreach (env.sb.delivered_log[k])
      if (env.sb.delivered_log[k].pkt.mcast && env.sb.delivered_log[k].fi ==
          env.sb.delivered_log[k].pkt.src_fi)
        count++;
      return count;
    endfunction

    function int delivered_mcast_after(longint from);
      int count;
      count = 0;
      foreach (env.sb.delivered_log[k])
      if (env.sb.delivered_log[k].pkt.mcast && env.sb.delivered_log[k].pkt.done_cycle > from)
        count++;
      return count;
    endfunction

    // Copies delivered that a host finished sending after a cycle, to or
    // from one FI
    function int delivered_touching_after(int fi, longint from);
      int count;
      count = 0;
      foreach (env.sb.delivered_log[k])
      if ((env.sb.delivered_log[k].fi == fi || env.sb.delivered_log[k].pkt.src_fi == fi) &&
          env.sb.delivered_log[k].pkt.done_cycle > from)
        count++;
      return count;
    endfunction

    // -------------------------------------------------------------------
    // Host port 0 of FI 0 alternates packets to a hot FI 1 and an idle
    // FI 2. FIs 2 and 3 flood FI 1, whose host ports take one transfer in
    // ten, so FI 0's queue to FI 1 reaches its limit.
    // -------------------------------------------------------------------
    task stop_isolation(bit honour);
      ats_fab_timed_traffic traffic;
      ats_fab_host_source host;
      int hot_bit;
      int idle_bit;
      longint start;
      longint stop;
      real ratio;

      traffic = new(env.seed);
      traffic.set(0, 0, 1, 2, 1'b0, 1, 256, 1024, 500);
      for (int fi = 2; fi < env.num_fi; fi++)
        for (int port = 0; port < PORTS; port++)
          traffic.set(fi, port, 1, -1, 1'b0, 1, 1000, 9216, 1000);
      for (int i = 0; i < env.num_fi * PORTS; i++) begin
        env.sources[i].rate_permille = 1000;
        if (i / PORTS == 1) env.sinks[i].set_ready(READY_RANDOM, 100);
        else env.sinks[i].set_ready(READY_ALWAYS);
      end
      host = env.sources[0];
      host.honour_stop = honour;
      host.stop_delay = plusarg_int("stop_delay", 32);
      hot_bit = 8 * 1 + 1;
      idle_bit = 8 * 2 + 1;

      env.bring_up();
      env.note($sformatf("host 0.0 %s the stop vector, reaction time %0d cycles",
                         honour ? "honours" : "ignores", host.stop_delay));
      env.set_traffic(traffic);
      env.cycles(plusarg_int("warmup", 5000));
      host.clear_stop_record();
      start = env.ctrl.cycle;

      // Take a window long enough that the packets in flight at its two
      // edges, about one 1,024-byte packet, move the ratio by well under 1%
      env.cycles(plusarg_int("window", 60000));
      stop = env.ctrl.cycle;
      ratio = flow_ratio(traffic, 0, 0, 2, start, stop);
      env.note($sformatf(
               "idle flow kept %.4f of its offered rate; host 0.0 met tready low on %0d cycles, longest %0d; stop raised on %0d cycles",
               ratio,
               host.ready_wait_cycles,
               host.ready_wait_longest,
               host.stop_cycles
               ));

      if (honour) begin
        env.check(host.stop_seen[hot_bit] === 1'b1,
                  "the stop bit of FI 1 class 1 was never raised toward FI 0's hosts");
        env.check(ratio >= 0.99, $sformatf(
                  "the flow to idle FI 2 kept %.4f of its offered rate, target 0.99", ratio));
        env.check(host.ready_wait_longest <= 16, $sformatf(
                  "a host that honours the stop met tready low for %0d cycles in a row",
                  host.ready_wait_longest));
      end else begin
        env.check(host.ready_wait_longest > 16, $sformatf(
                  "a host that ignores the stop was never held by tready (longest %0d cycles)",
                  host.ready_wait_longest));
      end
      env.check(host.stop_seen[idle_bit] !== 1'b1, "the stop bit of idle FI 2 class 1 was raised");

      // Drain at full rate, then every stop bit must have fallen
      traffic.stop_all();
      for (int port = 0; port < PORTS; port++) env.sinks[1*PORTS+port].set_ready(READY_ALWAYS);
      env.drain(40000);
      expect_all_delivered();
      env.cycles(100);
      env.check(host.vif.stop == '0, $sformatf(
                "stop bits still raised after the drain: %h", host.vif.stop));
    endtask

    // -------------------------------------------------------------------
    // One host port alone fills more than a quarter of the VOQ buffer
    // when its thresholds allow it
    // -------------------------------------------------------------------
    task voq_port_share();
      ats_fab_list_traffic traffic;
      longint last_beats;
      longint quiet;
      longint sent_cells;
      longint held;
      int packets;

      packets = plusarg_int("packets", 40);
      traffic = new();
      for (int n = 0; n < packets; n++) begin
        ats_fab_packet pkt;
        pkt = new(0, 0, 0, 1'b0, 1, 9216);
        traffic.add(pkt);
      end
      random_hosts(1000, 1000, 0, 1000);
      for (int port = 0; port < PORTS; port++) env.sinks[1*PORTS+port].set_ready(READY_NEVER);
      env.bring_up();
      env.fi_apb[0].write(REG_VOQ_ALPHA, 0);
      env.note($sformatf("host 0.0 sends %0d packets of 9,216 bytes to FI 1, whose ports are stalled",
                         packets));
      env.set_traffic(traffic);

      // Wait until the port is held for good
      last_beats = 0;
      quiet = 0;
      while (quiet < 3000 && env.ctrl.cycle < 60000) begin
        env.cycles(100);
        if (env.sources[0].beats_sent != last_beats) begin
          last_beats = env.sources[0].beats_sent;
          quiet = 0;
        end else quiet += 100;
      end

      // Cells taken from the host, less the two transfers its input slice
      // may hold, the open cell and the cells that left on the planes
      sent_cells = 0;
      for (int plane = 0; plane < env.num_planes; plane++)
        sent_cells += env.up[env.link_index(0, plane)].cells_in;
      held = (env.sources[0].beats_sent * 4 - 8) / CELL_PAYLOAD_CHUNKS - 1 - sent_cells;
      env.note($sformatf(
               "host 0.0 stopped after %0d transfers, %0d cells left FI 0, at least %0d held in its VOQ buffer",
               env.sources[0].beats_sent,
               sent_cells,
               held
               ));
      env.check(held > TB_VOQ_CELLS / 4, $sformatf(
                "one host port held %0d cells, not more than a quarter of %0d", held,
                TB_VOQ_CELLS));

      for (int port = 0; port < PORTS; port++) env.sinks[1*PORTS+port].set_ready(READY_ALWAYS);
      env.drain(30000);
      expect_all_delivered();
    endtask

    // -------------------------------------------------------------------
    // Multicast to groups of one, two and every FI, mixed with unicast,
    // with groups that hold the sender
    // -------------------------------------------------------------------
    task mcast_groups();
      ats_fab_mixed_traffic traffic;
      int per_port;

      per_port = plusarg_int("packets", 8);
      env.model.group_members[1] = 64'h2;
      env.model.group_members[2] = 64'h5;
      env.model.group_members[3] = 64'hF;
      env.model.group_members[700] = 64'h8;
      env.model.group_members[4095] = 64'h3;
      traffic = new(env.seed, per_port);
      traffic.groups = '{1, 2, 3, 700, 4095};
      traffic.unicast_dests = '{0, 1, 2, 3};
      random_hosts(600, 1000, 10, 800);
      env.bring_up();
      env.note($sformatf("%0d packets per port, 60%% multicast to five groups", per_port));
      env.set_traffic(traffic);
      env.drain(30000);
      expect_all_delivered();
      env.check(copies_at_sender() > 0, "no multicast copy reached its own sender");
      env.note($sformatf("%0d multicast copies reached their own sender", copies_at_sender()));
    endtask

    // -------------------------------------------------------------------
    // FI 3 held in reset for the whole run while the others multicast to
    // groups without it
    // -------------------------------------------------------------------
    task mcast_fi_off();
      ats_fab_mixed_traffic traffic;

      env.model.group_members[10] = 64'h3;
      env.model.group_members[11] = 64'h6;
      env.model.group_members[12] = 64'h7;
      env.model.group_members[13] = 64'h1;
      traffic = new(env.seed, plusarg_int("packets", 8));
      traffic.groups = '{10, 11, 12, 13};
      traffic.unicast_dests = '{0, 1, 2};
      traffic.silence(3);
      random_hosts(600, 1000, 10, 900);
      env.bring_up(3);
      env.note("FI 3 held in reset with its links silent");
      env.set_traffic(traffic);
      env.drain(30000);
      expect_all_delivered();
    endtask

    // -------------------------------------------------------------------
    // FI 0's host ports stalled while unicast holds its limit, then every
    // plane delivers 39-cell and 54-cell multicast segments back to back.
    // With corrupt_every above zero, one control beat in that many is
    // corrupted on every link until 2,000 cycles after the release.
    // -------------------------------------------------------------------
    task mcast_egress_stall(int corrupt_every = 0);
      ats_fab_list_traffic traffic;
      int groups[8];
      bit seen39;
      bit seen54;

      for (int g = 0; g < 8; g++) begin
        groups[g] = 200 + g;
        env.model.group_members[groups[g]] = 64'h1 | (64'h1 << (1 + g % 3));
      end
      traffic = new();
      for (int fi = 1; fi < env.num_fi; fi++)
        for (int n = 0; n < 12; n++) begin
          ats_fab_packet pkt;
          pkt = new(fi, 0, 0, 1'b0, 0, 9216);
          traffic.add(pkt);
        end

      // FI 1 closes a segment at every packet end, so a 9,216-byte packet is
      // 39 cells. FI 2 closes at 40 cells, so 9,216 and 3,600 bytes make 54.
      for (int port = 1; port < PORTS; port++)
        for (int n = 0; n < 4; n++) begin
          ats_fab_packet pkt;
          pkt = new(1, port, 2, 1'b1, groups[(port+2*n)%8], 9216);
          traffic.add(pkt);
          pkt = new(2, port, 2, 1'b1, groups[(port+2*n+1)%8], 9216);
          traffic.add(pkt);
          pkt = new(2, port, 2, 1'b1, groups[(port+2*n+1)%8], 3600);
          traffic.add(pkt);
        end
      random_hosts(1000, 1000, 0, 1000);
      for (int port = 0; port < PORTS; port++) env.sinks[port].set_ready(READY_NEVER);
      env.bring_up();
      env.fi_apb[1].write(REG_SEG_LEN, 1);
      env.fi_apb[2].write(REG_SEG_LEN, 40);
      if (corrupt_every > 0) begin
        for (int fi = 0; fi < env.num_fi; fi++) env.fi_apb[fi].write(REG_LINK_CFG, 32'h0400_FF00);
        for (int plane = 0; plane < env.num_planes; plane++)
          env.pe_apb[plane].write(REG_LINK_CFG, 32'h0400_FF00);
        for (int i = 0; i < env.num_fi * env.num_planes; i++) begin
          env.up[i].corrupt_control_every   = corrupt_every;
          env.down[i].corrupt_control_every = corrupt_every;
        end
        env.note($sformatf("one control beat in %0d corrupted on every link", corrupt_every));
      end
      env.note("FI 0's host ports stalled; unicast to its limit and long multicast segments");
      env.set_traffic(traffic);
      for (int i = 0; i < 40000 && !mcast_senders_idle(); i += 100) env.cycles(100);
      env.check(mcast_senders_idle(), "the multicast senders did not finish while FI 0 stalled");
      env.cycles(plusarg_int("stall", 4000));

      env.note("FI 0's host ports released");
      for (int port = 0; port < PORTS; port++) env.sinks[port].set_ready(READY_ALWAYS);
      if (corrupt_every > 0) begin
        int corrupted;
        env.cycles(2000);
        corrupted = 0;
        for (int i = 0; i < env.num_fi * env.num_planes; i++) begin
          env.up[i].corrupt_control_every   = 0;
          env.down[i].corrupt_control_every = 0;
          corrupted += env.up[i].controls_corrupted + env.down[i].controls_corrupted;
        end
        env.note($sformatf("corruption stopped, %0d control beats corrupted", corrupted));
        env.check(corrupted > 0, "no control beat was corrupted");
      end
      env.drain(30000);
      expect_all_delivered();

      // The stimulus must have made the segments it is about
      seen39 = 1'b0;
      seen54 = 1'b0;
      for (int i = 0; i < env.num_fi * env.num_planes; i++) begin
        if (env.down[i].mcast_segment_lengths.exists(39)) seen39 = 1'b1;
        if (env.down[i].mcast_segment_lengths.exists(54)) seen54 = 1'b1;
      end
      env.check(seen39 && seen54, $sformatf(
                "segments of 39 and 54 cells were not both seen (39: %0d, 54: %0d)", seen39,
                seen54));
    endtask

    // -------------------------------------------------------------------
    // Five sources send 9,216-byte multicast packets in one class to groups
    // that include FI 3, whose host ports are slow. Unicast probes in the
    // same class to other FIs must keep their rate.
    // -------------------------------------------------------------------
    task mcast_slow_member();
      ats_fab_list_traffic mcast_list;
      ats_fab_timed_traffic probes;
      ats_fab_port_traffic traffic;
      int senders[5];
      longint start;
      longint stop;
      longint refused;
      longint missing;
      real ratio;

      env.model.group_members[30] = 64'h9;
      env.model.group_members[31] = 64'hA;
      env.model.group_members[32] = 64'hC;
      env.model.group_members[33] = 64'hF;
      senders = '{0 * PORTS + 0, 0 * PORTS + 1, 1 * PORTS + 0, 1 * PORTS + 1, 2 * PORTS + 0};
      mcast_list = new();
      foreach (senders[s])
        for (int n = 0; n < 6; n++) begin
          ats_fab_packet pkt;
          pkt = new(senders[s] / PORTS, senders[s] % PORTS, 2, 1'b1, 30 + (s + n) % 4, 9216);
          mcast_list.add(pkt);
        end
      probes = new(env.seed);
      probes.set(2, 3, 0, -1, 1'b0, 2, 256, 1024, 200);
      probes.set(0, 3, 1, -1, 1'b0, 2, 256, 1024, 200);
      traffic = new();
      foreach (senders[s]) traffic.set(senders[s] / PORTS, senders[s] % PORTS, mcast_list);
      traffic.set(2, 3, probes);
      traffic.set(0, 3, probes);

      random_hosts(1000, 1000, 0, 1000);
      for (int port = 0; port < PORTS; port++) env.sinks[3*PORTS+port].set_ready(READY_RANDOM, 200);
      env.bring_up();
      env.fi_apb[3].write(REG_MCAST_PAUSE, 1);
      env.fi_apb[3].write(REG_MCAST_RESUME, 1);
      env.fi_apb[3].write(REG_MCAST_TOTAL_PAUSE, 1);
      env.fi_apb[3].write(REG_MCAST_TOTAL_RESUME, 1);
      env.note("five multicast senders to groups with slow FI 3, pause thresholds at their minimum");
      env.set_traffic(traffic);
      env.cycles(plusarg_int("warmup", 3000));
      start = env.ctrl.cycle;
      env.cycles(plusarg_int("window", 20000));
      stop = env.ctrl.cycle;
      ratio = flow_ratio(probes, 2, 3, 0, start, stop);
      env.check(ratio >= 0.99, $sformatf("probe fi2 to fi0 kept %.4f of its rate, target 0.99",
                                         ratio));
      ratio = flow_ratio(probes, 0, 3, 1, start, stop);
      env.check(ratio >= 0.99, $sformatf("probe fi0 to fi1 kept %.4f of its rate, target 0.99",
                                         ratio));
      probes.stop_all();
      env.drain(40000);

      // Copies may be missing at slow FI 3 alone, as many as were refused
      refused = 0;
      for (int plane = 0; plane < env.num_planes; plane++)
        for (int fi = 0; fi < env.num_fi; fi++) begin
          longint value;
          env.read_counter64(1'b1, plane, 16'(REG_PE_OUT_REFUSED + 64 * fi + 8 * 2), value);
          if (value != 0)
            env.note($sformatf("pe%0d: OUT_REFUSED of output %0d class 2 is %0d", plane, fi, value));
          if (fi == 3) refused += value;
        end
      missing = env.sb.missing_mcast_cells(3, 2);
      env.note($sformatf(
               "fi3 misses multicast copies of %0d cells, the PEs refused %0d cells toward it",
               missing, refused));
      env.check(missing == refused, $sformatf(
                "fi3 misses copies of %0d cells against %0d cells refused", missing, refused));
      env.sb.allow_refused(3, 2, refused);
    endtask

    // -------------------------------------------------------------------
    // A plane fails while a multicast segment crosses it, and comes back
    // -------------------------------------------------------------------
    task mcast_plane_fail();
      ats_fab_mixed_traffic traffic;
      longint from;
      longint to_cycle;
      int plane;
      bit found;

      env.model.group_members[40] = 64'hE;
      env.model.group_members[41] = 64'h5;
      env.model.group_members[42] = 64'hF;
      traffic = new(env.seed, -1);
      traffic.groups = '{40, 41, 42};
      traffic.unicast_dests = '{0, 1, 2, 3};
      traffic.max_length = 6000;
      random_hosts(500, 900, 10, 900);
      env.faults_active = 1'b1;
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(2500);

      // Wait for a plane with a multicast segment in the middle of a link
      found = 1'b0;
      plane = 0;
      for (int i = 0; i < 20000 && !found; i++) begin
        env.cycles(1);
        for (int fi = 0; fi < env.num_fi && !found; fi++)
          for (int p = 0; p < env.num_planes && !found; p++)
            if (env.up[env.link_index(fi, p)].mcast_open) begin
              found = 1'b1;
              plane = p;
            end
      end
      env.check(found, "no multicast segment was seen on a plane link");
      from = env.ctrl.cycle + 1;
      to_cycle = from + 3000;
      for (int fi = 0; fi < env.num_fi; fi++) begin
        env.up[env.link_index(fi, plane)].set_down(from, to_cycle);
        env.down[env.link_index(fi, plane)].set_down(from, to_cycle);
      end
      env.sb.expose_link(-1, from, to_cycle);
      env.note($sformatf("plane %0d down from cycle %0d to %0d, mid-segment", plane, from,
                         to_cycle));
      env.cycles(int'(to_cycle - env.ctrl.cycle) + 6000);
      env.stop_traffic();
      env.drain(30000);
      env.check(delivered_mcast_after(to_cycle + 2000) > 0,
                "no multicast packet sent after the plane came back was delivered");
    endtask

    // -------------------------------------------------------------------
    // FI 1's own link to a plane fails in the middle of a multicast
    // segment, and the PE replicates the part it has. Once the traffic has
    // drained, the members pause multicast while they hold any multicast
    // cell, so probes in another class arrive only once the partial segment
    // is freed, which a cut note must do long before MCAST_TIMEOUT.
    // -------------------------------------------------------------------
    task mcast_cut();
      ats_fab_list_traffic traffic;
      int timeout;
      int probes;
      int members[3];
      int base[3];
      int plane;
      int link;
      longint from;
      longint deadline;
      bit found;
      bit arrived;
      logic [31:0] value;

      timeout = 32000;
      probes = 4;
      members = '{0, 2, 3};
      env.model.group_members[60] = 64'hD;
      traffic = new();
      for (int n = 0; n < 12; n++) begin
        ats_fab_packet pkt;
        pkt = new(1, 0, 2, 1'b1, 60, rng.range(1200, 2000));
        traffic.add(pkt);
      end
      random_hosts(1000, 1000, 0, 1000);
      env.faults_active = 1'b1;
      env.bring_up();
      for (int fi = 0; fi < env.num_fi; fi++) env.fi_apb[fi].write(REG_MCAST_TIMEOUT, timeout);
      env.set_traffic(traffic);

      wait_mcast_cells(1, 2, plane, found);
      env.check(found, "no multicast segment of two cells was seen on a link of fi1");
      link = env.link_index(1, plane);
      from = env.ctrl.cycle + 1;
      env.up[link].set_down(from, 64'h7FFF_FFFF_FFFF);
      env.down[link].set_down(from, 64'h7FFF_FFFF_FFFF);
      env.sb.expose_link(1, from, from + 3000);
      env.note($sformatf("fi1 plane %0d down for good from cycle %0d, mid-segment", plane, from));

      // Members pause multicast while they hold a multicast cell
      env.cycles(2000);
      foreach (members[m]) begin
        env.fi_apb[members[m]].write(REG_MCAST_TOTAL_PAUSE, 1);
        env.fi_apb[members[m]].write(REG_MCAST_TOTAL_RESUME, 1);
      end
      foreach (members[m]) base[m] = env.sinks[members[m] * PORTS + 1].packets_received;
      for (int n = 0; n < probes; n++) begin
        ats_fab_packet pkt;
        pkt = new(1, 1, 5, 1'b1, 60, 256);
        traffic.add(pkt);
      end
      deadline = from + timeout / 4;
      arrived = 1'b0;
      while (!arrived && env.ctrl.cycle < deadline) begin
        env.cycles(1);
        arrived = 1'b1;
        foreach (members[m])
          if (env.sinks[members[m] * PORTS + 1].packets_received < base[m] + probes)
            arrived = 1'b0;
      end
      env.check(arrived, $sformatf(
                "probes not delivered to every member by cycle %0d, a quarter of MCAST_TIMEOUT after the cut",
                deadline));
      env.note($sformatf("probes delivered %0d cycles after the cut", env.ctrl.cycle - from));
      foreach (members[m]) begin
        env.read_counter(1'b0, members[m], REG_ERR_STATUS, value);
        env.check(!value[ERR_FI_MCAST_TIMEOUT], $sformatf(
                  "fi%0d: a multicast segment timed out (ERR_STATUS %h)", members[m], value));
      end
      env.drain(20000);
    endtask

    // -------------------------------------------------------------------
    // FI 3 holds all of FI 0's credit and is powered off. Its link models
    // drop every cell it sends, so its credits stay outstanding with no
    // cell behind them that could get them declared lost. FIs 1 and 2 must
    // send to FI 0 at full rate once FI 0 has reclaimed the credit.
    // -------------------------------------------------------------------
    task fi_power_off();
      ats_fab_list_traffic held;
      ats_fab_timed_traffic probes;
      ats_fab_port_traffic traffic;
      longint off_cycle;
      longint deadline;
      longint start;
      longint stop;
      real ratio;

      held = new();
      for (int n = 0; n < 60; n++) begin
        ats_fab_packet pkt;
        pkt = new(3, 0, 0, 1'b0, 0, 9216);
        held.add(pkt);
      end
      probes = new(env.seed);
      traffic = new();
      traffic.set(3, 0, held);
      traffic.set(1, 0, probes);
      traffic.set(2, 0, probes);
      random_hosts(1000, 1000, 0, 1000);

      // FI 3's packets are lost from the start
      env.sb.window_lead = 64'h7FFF_FFFF;
      env.sb.expose_link(3, 0, 64'h7FFF_FFFF_FFFF);
      env.bring_up();

      // One source may hold the whole pool
      env.fi_apb[0].write(REG_SOURCE_CAP, 352);
      for (int plane = 0; plane < env.num_planes; plane++)
        env.up[env.link_index(3, plane)].drop_cells = 1000000;
      env.note("FI 3 sends class 0 to FI 0, and its link models drop every cell");
      env.set_traffic(traffic);
      env.cycles(3000);
      probes.set(1, 0, 0, -1, 1'b0, 0, 256, 1024, 300);
      probes.set(2, 0, 0, -1, 1'b0, 0, 256, 1024, 300);
      env.cycles(1000);
      start = env.ctrl.cycle;
      env.cycles(2000);
      ratio = flow_ratio(probes, 1, 0, 0, start, env.ctrl.cycle);
      env.check(ratio < 0.5, $sformatf(
                "FI 1 kept %.4f of its rate to FI 0 while FI 3 held the pool", ratio));

      // Power off
      off_cycle = env.ctrl.cycle + 1;
      env.power_off(3);
      deadline = off_cycle + LINK_SILENCE_CYCLES + QUIET_TIME_RESET + REFRESH_RESET + 2000;
      env.note($sformatf("FI 3 powered off; FI 0 must reclaim its credit by cycle %0d", deadline));
      env.cycles(int'(deadline - env.ctrl.cycle));
      start = env.ctrl.cycle;
      env.cycles(plusarg_int("window", 20000));
      stop = env.ctrl.cycle;
      ratio = flow_ratio(probes, 1, 0, 0, start, stop);
      env.check(ratio >= 0.99, $sformatf(
                "FI 1 kept %.4f of its rate to FI 0 after the reclaim time, target 0.99", ratio));
      ratio = flow_ratio(probes, 2, 0, 0, start, stop);
      env.check(ratio >= 0.99, $sformatf(
                "FI 2 kept %.4f of its rate to FI 0 after the reclaim time, target 0.99", ratio));
      probes.stop_all();
      env.stop_traffic();
      env.drain(20000);
    endtask

    // -------------------------------------------------------------------
    // FI 2 reset twice in quick succession in mid-traffic
    // -------------------------------------------------------------------
    task fi_double_reset();
      ats_fab_random_traffic traffic;
      longint from;
      longint up_cycle;
      bit ok;

      traffic = new(env.seed, env.num_fi, -1);
      traffic.max_length = 4000;
      random_hosts(400, 700, 20, 900);
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(2500);
      from = env.ctrl.cycle;
      env.note("reset fi2, and again 300 cycles after it leaves reset");
      env.reset_chip(1'b0, 2);
      env.cycles(300);
      env.reset_chip(1'b0, 2);
      env.cycles(3);
      env.configure_chip(1'b0, 2);
      env.wait_chip_up(1'b0, 2, 40000, ok);
      env.check(ok, "fi2 links not UP again");
      up_cycle = env.ctrl.cycle;
      env.note($sformatf("fi2 links UP again at cycle %0d", up_cycle));
      env.sb.expose_link(2, from, up_cycle + QUIET_TIME_RESET);
      env.cycles(QUIET_TIME_RESET + 6000);
      env.stop_traffic();
      env.drain(30000);
      env.check(delivered_touching_after(2, up_cycle + QUIET_TIME_RESET) > 0,
                "no packet to or from fi2 was delivered after its restart");
    endtask

    // -------------------------------------------------------------------
    // PE 2 reset while FI 1 is restarting
    // -------------------------------------------------------------------
    task pe_reset_in_restart();
      ats_fab_random_traffic traffic;
      longint from;
      longint pe_from;
      longint up_cycle;
      bit ok;

      traffic = new(env.seed, env.num_fi, -1);
      traffic.max_length = 4000;
      random_hosts(400, 700, 20, 900);
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(2500);
      from = env.ctrl.cycle;
      env.note("reset fi1");
      env.reset_chip(1'b0, 1);
      env.cycles(3);
      env.configure_chip(1'b0, 1);
      env.cycles(4000);
      pe_from = env.ctrl.cycle;
      env.note("reset pe2 during fi1's restart");
      env.reset_chip(1'b1, 2);
      env.cycles(3);
      env.configure_chip(1'b1, 2);
      env.wait_chip_up(1'b0, 1, 40000, ok);
      env.check(ok, "fi1 links not UP again");
      env.wait_all_up(20000);
      up_cycle = env.ctrl.cycle;
      env.sb.expose_link(1, from, up_cycle + QUIET_TIME_RESET);
      env.sb.expose_link(-1, pe_from, up_cycle);
      env.cycles(QUIET_TIME_RESET + 6000);
      env.stop_traffic();
      env.drain(30000);
      env.check(delivered_touching_after(1, up_cycle + QUIET_TIME_RESET) > 0,
                "no packet to or from fi1 was delivered after its restart");
    endtask

    // -------------------------------------------------------------------
    // One link and then a whole plane lost and restored repeatedly under
    // load
    // -------------------------------------------------------------------
    task plane_flap();
      ats_fab_random_traffic traffic;
      longint from;
      longint to_cycle;
      int flaps;
      logic [31:0] value;
      bit ok;

      flaps = plusarg_int("flaps", 3);
      traffic = new(env.seed, env.num_fi, -1);
      traffic.max_length = 4000;
      random_hosts(500, 900, 10, 900);
      env.faults_active = 1'b1;
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(1500);
      for (int n = 0; n < 2 * flaps; n++) begin
        bit whole;
        whole = n >= flaps;
        from = env.ctrl.cycle + 10;
        to_cycle = from + 1500;
        for (int fi = 0; fi < env.num_fi; fi++) begin
          if (!whole && fi != 1) continue;
          env.up[env.link_index(fi, 2)].set_down(from, to_cycle);
          env.down[env.link_index(fi, 2)].set_down(from, to_cycle);
        end
        env.sb.expose_link(whole ? -1 : 1, from, to_cycle);
        env.note($sformatf("%s down from cycle %0d to %0d", whole ? "plane 2" : "fi1 plane 2",
                           from, to_cycle));
        env.cycles(int'(to_cycle - env.ctrl.cycle) + 10);
        env.wait_chip_up(1'b1, 2, 5000, ok);
        env.check(ok, "pe2 links did not come back UP");
        env.cycles(2500);
      end
      env.stop_traffic();
      env.drain(30000);
      for (int fi = 0; fi < env.num_fi; fi++) begin
        int expected;
        expected = (fi == 1) ? 2 * flaps : flaps;
        env.read_counter(1'b0, fi, REG_LINK_DOWN + 16'(16 * 2), value);
        env.check(value == expected, $sformatf(
                  "fi%0d plane 2: LINK_DOWN %0d, expected %0d", fi, value, expected));
        env.read_counter(1'b1, 2, REG_LINK_DOWN + 16'(16 * fi), value);
        env.check(value == expected, $sformatf(
                  "pe2 link %0d: LINK_DOWN %0d, expected %0d", fi, value, expected));
      end
    endtask

    // -------------------------------------------------------------------
    // Counters of both chips against the model after random unicast and
    // multicast with faults
    // -------------------------------------------------------------------
    task statistics();
      ats_fab_mixed_traffic traffic;
      logic [31:0] value;

      env.model.group_members[50] = 64'h6;
      env.model.group_members[51] = 64'hF;
      traffic = new(env.seed, plusarg_int("packets", 10));
      traffic.groups = '{50, 51};
      traffic.unicast_dests = '{0, 1, 2, 3};
      traffic.mcast_permille = plusarg_int("mcast_permille", 300);
      traffic.bad_permille = 100;
      random_hosts(600, 1000, 10, 900);
      env.faults_active = 1'b1;
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(800);
      env.up[env.link_index(0, 1)].corrupt_cells = 1;
      env.up[env.link_index(0, 1)].drop_cells = 1;
      env.down[env.link_index(2, 3)].corrupt_cells = 1;
      env.up[env.link_index(3, 0)].corrupt_controls = 2;
      env.down[env.link_index(1, 2)].corrupt_controls = 1;
      env.drain(30000);
      env.cycles(200);

      for (int fi = 0; fi < env.num_fi; fi++) begin
        env.read_counter(1'b0, fi, REG_PKT_DROP, value);
        env.check(value == env.sb.drops_per_fi[fi], $sformatf(
                  "fi%0d: PKT_DROP %0d, model %0d", fi, value, env.sb.drops_per_fi[fi]));
        for (int plane = 0; plane < env.num_planes; plane++)
          check_link_counters(fi, plane);
      end
      for (int plane = 0; plane < env.num_planes; plane++) begin
        env.read_counter(1'b1, plane, REG_HDR_DROP, value);
        env.check(value == 0, $sformatf("pe%0d: HDR_DROP %0d, model 0", plane, value));
        check_pe_counters(plane);
      end
      env.note("link and drop counters compared on every chip");
    endtask

    // The statistics counters of one PE against its link models: per input
    // link the good cells and the CRC and framing drops, per output link
    // the cells sent, and per output and class the cells sent
    task check_pe_counters(int plane);
      for (int link = 0; link < env.num_fi; link++) begin
        ats_fab_lane up;
        ats_fab_lane down;
        longint value;
        longint expected;
        up = env.up[env.link_index(link, plane)];
        down = env.down[env.link_index(link, plane)];

        env.read_counter64(1'b1, plane, pe_link_counter(link, 1), value);
        expected = up.cells_in - up.cells_dropped - up.cells_corrupted - up.cells_cut;
        env.check(value == expected, $sformatf(
                  "pe%0d link %0d: cells received %0d, model %0d", plane, link, value, expected));
        env.read_counter64(1'b1, plane, pe_link_counter(link, 4), value);
        expected = up.cells_corrupted + up.cells_cut + up.controls_corrupted;
        env.check(value == expected, $sformatf(
                  "pe%0d link %0d: CRC and framing drops %0d, model %0d", plane, link, value,
                  expected));
        env.read_counter64(1'b1, plane, pe_link_counter(link, 0), value);
        env.check(value == down.cells_in, $sformatf(
                  "pe%0d link %0d: cells sent %0d, model %0d", plane, link, value, down.cells_in));
        for (int c = 0; c < 8; c++) begin
          env.read_counter64(1'b1, plane, 16'(REG_PE_OUT_CELLS + 64 * link + 8 * c), value);
          env.check(value == down.cells_by_class[c], $sformatf(
                    "pe%0d output %0d class %0d: OUT_CELLS %0d, model %0d", plane, link, c,
                    value, down.cells_by_class[c]));
        end
      end
      env.note($sformatf("pe%0d link and output counters compared", plane));
    endtask

    function logic [15:0] pe_link_counter(int link, int field);
      return 16'(REG_LINK_COUNTERS + 128 * link + 8 * field);
    endfunction

    // Both ends of one plane link against what its two link models saw
    task check_link_counters(int fi, int plane);
      ats_fab_lane up;
      ats_fab_lane down;
      logic [15:0] fi_base;
      logic [15:0] pe_base;
      logic [31:0] value;
      int good;

      up = env.up[env.link_index(fi, plane)];
      down = env.down[env.link_index(fi, plane)];
      fi_base = 16'(16 * plane);
      pe_base = 16'(16 * fi);

      env.read_counter(1'b0, fi, REG_LINK_CELLS_TX + fi_base, value);
      env.check(value == up.cells_in, $sformatf(
                "fi%0d plane %0d: LINK_CELLS_TX %0d, model %0d", fi, plane, value, up.cells_in));
      good = up.cells_in - up.cells_dropped - up.cells_corrupted - up.cells_cut;
      env.read_counter(1'b1, plane, REG_LINK_CELLS_RX + pe_base, value);
      env.check(value == good, $sformatf(
                "pe%0d link %0d: LINK_CELLS_RX %0d, model %0d", plane, fi, value, good));
      good = up.cells_corrupted + up.cells_cut + up.controls_corrupted;
      env.read_counter(1'b1, plane, REG_LINK_CRC_ERR + pe_base, value);
      env.check(value == good, $sformatf(
                "pe%0d link %0d: LINK_CRC_ERR %0d, model %0d", plane, fi, value, good));

      env.read_counter(1'b1, plane, REG_LINK_CELLS_TX + pe_base, value);
      env.check(value == down.cells_in, $sformatf(
                "pe%0d link %0d: LINK_CELLS_TX %0d, model %0d", plane, fi, value, down.cells_in));
      good = down.cells_in - down.cells_dropped - down.cells_corrupted - down.cells_cut;
      env.read_counter(1'b0, fi, REG_LINK_CELLS_RX + fi_base, value);
      env.check(value == good, $sformatf(
                "fi%0d plane %0d: LINK_CELLS_RX %0d, model %0d", fi, plane, value, good));
      good = down.cells_corrupted + down.cells_cut + down.controls_corrupted;
      env.read_counter(1'b0, fi, REG_LINK_CRC_ERR + fi_base, value);
      env.check(value == good, $sformatf(
                "fi%0d plane %0d: LINK_CRC_ERR %0d, model %0d", fi, plane, value, good));

      env.read_counter(1'b0, fi, REG_LINK_DOWN + fi_base, value);
      env.check(value == 0, $sformatf("fi%0d plane %0d: LINK_DOWN %0d, model 0", fi, plane,
                                      value));
      env.read_counter(1'b1, plane, REG_LINK_DOWN + pe_base, value);
      env.check(value == 0, $sformatf("pe%0d link %0d: LINK_DOWN %0d, model 0", plane, fi,
                                      value));
    endtask

    // ---------------------------------------------------------------------
    // Reads of unmapped addresses. The Registers chapter of the
    // specification: a read of an unmapped address returns zero with
    // pslverr high. Every chip is read at addresses between registers, past
    // the last link, link field, class, host port and queue of its counter
    // arrays, and at the registers and arrays of the other chip. Each read
    // is followed by a read of ID, which must give the chip's value. The
    // reads are made once the fabric is up, while traffic flows, and after
    // it has drained, when the counters next to these addresses hold
    // counts.
    // ---------------------------------------------------------------------
    function void unmapped_addresses(bit is_pe, ref logic [15:0] list[$]);
      int links;
      int fields;
      links  = is_pe ? TB_PE_LINKS : FABRIC_PLANES;
      fields = is_pe ? 13 : 7;
      list   = '{16'h018, 16'h01C, 16'h034, 16'h03C, 16'h050, 16'h0FC, 16'h1FC, 16'h21C, 16'h2FC,
                 16'h30C, 16'h0FFC, 16'hFFFC};
      list.push_back(16'(16'h400 + 16 * links));
      list.push_back(16'(REG_LINK_COUNTERS + 128 * links));
      list.push_back(16'(REG_LINK_COUNTERS + 8 * fields));
      if (is_pe) begin
        list.push_back(16'h120);
        list.push_back(REG_PKT_DROP);
        list.push_back(16'h3000);
        list.push_back(REG_VOQ_ENQ);
        list.push_back(16'(16'h4000 + 64 * links));
        list.push_back(16'(16'h5000 + 64 * links));
        list.push_back(16'(16'h6000 + 64 * links));
        list.push_back(16'h7000);
      end else begin
        list.push_back(16'h10C);
        list.push_back(16'h1C8);
        list.push_back(REG_HDR_DROP);
        list.push_back(16'(16'h3000 + 8 * 6));
        list.push_back(16'(REG_HOST_COUNTERS + 64 * NUM_HOST_PORTS));
        list.push_back(16'(REG_VOQ_ENQ + 8 * 520));
        list.push_back(16'(REG_VOQ_DEQ + 8 * 520));
        list.push_back(16'(16'hC000 + 8 * 520));
        list.push_back(16'h4000);
      end
    endfunction

    task read_unmapped(bit is_pe, int index, string when);
      logic [15:0] list[$];
      logic [31:0] data;
      bit slverr;
      string chip;

      unmapped_addresses(is_pe, list);
      chip = $sformatf("%s%0d", is_pe ? "pe" : "fi", index);
      foreach (list[k]) begin
        if (is_pe) env.pe_apb[index].access(1'b0, list[k], 0, data, slverr);
        else env.fi_apb[index].access(1'b0, list[k], 0, data, slverr);
        env.check(data === 32'h0 && slverr, $sformatf(
                  "%s %s: read of unmapped 0x%04h gave 0x%08h with pslverr %0d, expected zero with pslverr 1",
                  chip, when, list[k], data, slverr));
        if (is_pe) env.pe_apb[index].expect_read(REG_ID, ID_PE);
        else env.fi_apb[index].expect_read(REG_ID, ID_FI);
      end
    endtask

    task read_unmapped_all(string when);
      for (int fi = 0; fi < env.num_fi; fi++) read_unmapped(1'b0, fi, when);
      for (int plane = 0; plane < env.num_planes; plane++) read_unmapped(1'b1, plane, when);
    endtask

    task registers_unmapped();
      ats_fab_random_traffic traffic;
      logic [31:0] value;

      random_hosts(600, 1000, 20, 700);
      env.bring_up();
      read_unmapped_all("once up");
      traffic = new(env.seed, env.num_fi, 6);
      env.set_traffic(traffic);
      env.cycles(1500);
      read_unmapped_all("in traffic");
      env.drain(30000);
      expect_all_delivered();
      env.read_counter(1'b0, 0, REG_LINK_COUNTERS, value);
      env.check(value != 0, "fi0 link 0 sent no cells, so the counters hold no counts");
      read_unmapped_all("after traffic");
      env.note("reads of unmapped addresses made at every chip in three phases");
    endtask
  endclass

endpackage
