// Fabric tests of the third review's multicast and pool cases

package ats_fabric_review_tests_pkg;
  import ats_pkg::*;
  import ats_fabric_pkg::*;
  import ats_fabric_bfm_pkg::*;
  import ats_fabric_sb_pkg::*;
  import ats_fabric_env_pkg::*;
  import ats_fabric_tests_pkg::*;
  import ats_fabric_feature_tests_pkg::*;
  import ats_fabric_fault_tests_pkg::*;
  import ats_fabric_cex_tests_pkg::*;

  localparam int CLASS_FIELD_MCAST_DROP = 5;
  localparam int ERR_FI_MCAST_ROOM = 10;

  // Unicast from ports 0 to 2 to a set of FIs in every class but the
  // multicast one, and 9,216-byte multicast from port 3 to a set of groups
  class ats_fab_cap_traffic extends ats_fab_traffic;
    ats_fab_random rng;
    int unicast_dests[$];
    int groups[$];
    int mcast_class;
    bit every_class;

    function new(longint unsigned seed);
      rng = new(seed);
      mcast_class = 2;
    endfunction

    virtual function ats_fab_packet next(int fi, int port, longint cycle);
      ats_fab_packet pkt;
      int traffic_class;
      if (port == PORTS - 1) begin
        pkt = new(fi, port, mcast_class, 1'b1, groups[rng.range(0, groups.size() - 1)], 9216);
        return pkt;
      end
      traffic_class = rng.range(0, every_class ? 6 : 4);
      if (traffic_class >= mcast_class) traffic_class++;
      pkt = new(fi, port, traffic_class, 1'b0, unicast_dests[rng.range(0, unicast_dests.size() - 1)],
                rng.range(64, 9216));
      return pkt;
    endfunction
  endclass

  class ats_fabric_review_tests extends ats_fabric_cex_tests;

    function new(ats_fabric_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "mcast_cap_plane_fail": mcast_cap_plane_fail();
        "plane_fail_classes": plane_fail_classes();
        "mcast_session": mcast_session();
        "mcast_stall_control_loss": mcast_stall_control_loss();
        default: super.run(name);
      endcase
    endtask

    // Multicast segments one PE dropped without allowance, over its links
    task no_allowance_sum(int plane, output longint total);
      total = 0;
      for (int link = 0; link < env.num_fi; link++) begin
        longint value;
        env.read_counter64(1'b1, plane,
                           16'(REG_LINK_COUNTERS + 128 * link + 8 * LINK_FIELD_NO_ALLOWANCE), value);
        total += value;
      end
    endtask

    // Unicast cells every PE dropped for a full buffer, by its output and
    // link counters and its error status
    task check_no_full_drop();
      for (int plane = 0; plane < env.num_planes; plane++) begin
        longint drops;
        longint link_drops;
        logic [31:0] status;
        drops = 0;
        link_drops = 0;
        for (int link = 0; link < env.num_fi; link++) begin
          longint value;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            env.read_counter64(1'b1, plane, 16'(REG_PE_OUT_FULL_DROP + 64 * link + 8 * c), value);
            drops += value;
          end
          env.read_counter64(1'b1, plane, 16'(REG_LINK_COUNTERS + 128 * link + 8 * LINK_FIELD_FULL_DROP),
                             value);
          link_drops += value;
        end
        env.read_counter(1'b1, plane, REG_ERR_STATUS, status);
        env.note($sformatf("pe%0d: OUT_FULL_DROP %0d, link field 10 %0d, ERR_STATUS %h", plane,
                           drops, link_drops, status));
        env.check(drops == 0 && link_drops == 0 && !status[ERR_PE_FULL_DROP], $sformatf(
                  "pe%0d dropped unicast cells for a full buffer (OUT_FULL_DROP %0d, link field 10 %0d)",
                  plane, drops, link_drops));
      end
    endtask

    // -------------------------------------------------------------------
    // Plane 1 fails for 15,000 cycles while ports 0 to 2 of every FI send
    // unicast at full rate to FIs 0 and 1 and port 3 sends multicast at full
    // rate to groups of every FI, to keep every PE at its multicast cap
    // -------------------------------------------------------------------
    task mcast_cap_plane_fail();
      ats_fab_cap_traffic traffic;
      longint from;
      longint to_cycle;
      int plane;
      int held_most[8];

      plane = 1;
      traffic = new(env.seed);
      traffic.unicast_dests = '{0, 1};
      for (int g = 0; g < 4; g++) begin
        env.model.group_members[80+g] = 64'hF;
        traffic.groups.push_back(80 + g);
      end
      random_hosts(1000, 1000, 0, 1000);
      env.faults_active = 1'b1;
      env.sb.window_lead = 12000;
      env.bring_up();
      if (plusarg_int("trace", 0) != 0) env.trace_pe_cells();

      // Keep multicast to a quarter of each VOQ buffer, so unicast keeps its ports
      for (int fi = 0; fi < env.num_fi; fi++)
        env.fi_apb[fi].write(16'(REG_CLASS_THRESHOLD0 + 4 * traffic.mcast_class), 256);
      env.note("full unicast to fi0 and fi1, full multicast to four groups of every FI");
      env.set_traffic(traffic);
      env.cycles(plusarg_int("warmup", 5000));

      from = env.ctrl.cycle + 1;
      to_cycle = from + plusarg_int("down", 15000);
      for (int fi = 0; fi < env.num_fi; fi++) begin
        env.up[env.link_index(fi, plane)].set_down(from, to_cycle);
        env.down[env.link_index(fi, plane)].set_down(from, to_cycle);
      end
      env.sb.expose_link(-1, from, from + 100);
      env.sb.expose_link(-1, to_cycle, to_cycle + 100);
      env.note($sformatf("plane %0d down from cycle %0d to %0d", plane, from, to_cycle));

      // Multicast cells into each PE less a quarter of the copies out, which
      // is the cells held while no copy is refused, since every group has
      // all four FIs
      foreach (held_most[p]) held_most[p] = 0;
      while (env.ctrl.cycle < to_cycle) begin
        env.cycles(100);
        for (int p = 0; p < env.num_planes; p++) begin
          int cells_in;
          int copies_out;
          cells_in = 0;
          copies_out = 0;
          for (int fi = 0; fi < env.num_fi; fi++) begin
            cells_in += env.up[env.link_index(fi, p)].mcast_cells_in;
            copies_out += env.down[env.link_index(fi, p)].mcast_cells_in;
          end
          if (cells_in - copies_out / 4 > held_most[p]) held_most[p] = cells_in - copies_out / 4;
        end
      end
      for (int p = 0; p < env.num_planes; p++)
        env.note($sformatf(
                 "pe%0d: multicast cells in less a quarter of the copies out reached %0d while plane %0d was down", p,
                 held_most[p], plane));
      check_no_full_drop();

      env.cycles(5000);
      env.stop_traffic();
      env.drain(40000);
      check_no_full_drop();

      // Copies refused at a member's multicast threshold may be lost
      for (int fi = 0; fi < env.num_fi; fi++) begin
        longint refused;
        refused = 0;
        for (int p = 0; p < env.num_planes; p++) begin
          longint value;
          env.read_counter64(1'b1, p,
                             16'(REG_PE_OUT_REFUSED + 64 * fi + 8 * traffic.mcast_class), value);
          refused += value;
        end
        env.note($sformatf("fi%0d: the PEs refused %0d multicast cells toward it", fi, refused));
        env.sb.allow_refused(fi, traffic.mcast_class, refused);
      end
      if (plusarg_int("trace", 0) != 0) env.check_pe_trace(4000, 3000);
    endtask

    // Unicast copies of one class delivered whose packets were done after a cycle
    function int delivered_unicast_after(int traffic_class, longint from);
      int count;
      count = 0;
      foreach (env.sb.delivered_log[k])
        if (!env.sb.delivered_log[k].pkt.mcast && env.sb.delivered_log[k].pkt.traffic_class == traffic_class &&
            env.sb.delivered_log[k].pkt.done_cycle > from)
          count++;
      return count;
    endfunction

    // -------------------------------------------------------------------
    // Plane 1 fails and comes back twice while ports 0 to 2 of every FI send
    // unicast of every class but the multicast one at full rate to FIs 0
    // and 1, and port 3 sends 9,216-byte multicast to groups of every FI.
    // Every PE's cells are traced, so a copy that a PE did not send outside
    // the link faults must be one it counted, and no output may idle with
    // an old cell.
    // -------------------------------------------------------------------
    task plane_fail_classes();
      ats_fab_cap_traffic traffic;
      longint from;
      longint to_cycle;
      longint recovered;
      int plane;
      int downs;
      int down_cycles;
      bit ok;

      plane = plusarg_int("plane", 1);
      downs = plusarg_int("downs", 2);
      down_cycles = plusarg_int("down", 3000);
      traffic = new(env.seed);
      traffic.every_class = 1'b1;
      traffic.unicast_dests = '{0, 1};
      for (int g = 0; g < 4; g++) begin
        env.model.group_members[80+g] = 64'hF;
        traffic.groups.push_back(80 + g);
      end
      random_hosts(1000, 1000, 0, 1000);
      env.faults_active = 1'b1;
      env.sb.window_lead = 12000;
      env.bring_up();
      env.trace_pe_cells();

      // Keep multicast to a quarter of each VOQ buffer, as the cap test does
      for (int fi = 0; fi < env.num_fi; fi++)
        env.fi_apb[fi].write(16'(REG_CLASS_THRESHOLD0 + 4 * traffic.mcast_class), 256);
      env.note("full unicast of seven classes to fi0 and fi1, full multicast to four groups of every FI");
      env.set_traffic(traffic);
      env.cycles(plusarg_int("warmup", 4000));

      // Take the plane down and wait for it to come back, each time
      recovered = 0;
      for (int n = 0; n < downs; n++) begin
        from = env.ctrl.cycle + 1;
        to_cycle = from + down_cycles;
        for (int fi = 0; fi < env.num_fi; fi++) begin
          env.up[env.link_index(fi, plane)].add_down(from, to_cycle);
          env.down[env.link_index(fi, plane)].add_down(from, to_cycle);
        end
        env.sb.expose_link(-1, from, from + 100);
        env.sb.expose_link(-1, to_cycle, to_cycle + 100);
        env.note($sformatf("plane %0d down from cycle %0d to %0d", plane, from, to_cycle));
        env.cycles(int'(to_cycle - env.ctrl.cycle) + 10);
        env.wait_chip_up(1'b1, plane, 5000, ok);
        env.check(ok, $sformatf("pe%0d links did not come back UP", plane));
        recovered = env.ctrl.cycle;
        env.note($sformatf("plane %0d UP again", plane));
        env.cycles(plusarg_int("after", 5000));
      end
      env.stop_traffic();
      env.drain(20000);
      check_no_full_drop();

      // Copies refused at a member's multicast threshold may be lost. The
      // counter also holds unicast cells of the class refused, but each of
      // those loses a unicast packet, which the scoreboard never allows.
      for (int fi = 0; fi < env.num_fi; fi++) begin
        longint refused;
        refused = 0;
        for (int p = 0; p < env.num_planes; p++) begin
          longint value;
          env.read_counter64(1'b1, p,
                             16'(REG_PE_OUT_REFUSED + 64 * fi + 8 * traffic.mcast_class), value);
          refused += value;
        end
        env.note($sformatf("fi%0d: the PEs refused %0d cells of class %0d toward it", fi, refused,
                           traffic.mcast_class));
        env.sb.allow_refused(fi, traffic.mcast_class, refused);
      end
      env.check_pe_trace(4000, 3000);

      // Traffic of every class kept flowing after the last recovery
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int count;
        if (c == traffic.mcast_class) continue;
        count = delivered_unicast_after(c, recovered + env.sb.window_margin);
        env.note($sformatf("class %0d: %0d unicast copies done after cycle %0d delivered", c, count,
                           recovered + env.sb.window_margin));
        env.check(count > 0, $sformatf("no unicast packet of class %0d sent after the last recovery arrived", c));
      end
      env.check(delivered_mcast_after(recovered + env.sb.window_margin) > 0,
                "no multicast packet sent after the last recovery arrived");
    endtask

    // -------------------------------------------------------------------
    // The egress stall of FI 0 with one control beat in three corrupted on
    // every link. The egress must drop no multicast cell, so a lost beat
    // must not delay a pause past the egress's multicast reserve.
    // -------------------------------------------------------------------
    task mcast_stall_control_loss();
      mcast_egress_stall(plusarg_int("every", 3));
      for (int fi = 0; fi < env.num_fi; fi++) begin
        longint dropped;
        logic [31:0] status;
        dropped = 0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          longint value;
          env.read_counter64(1'b0, fi, 16'(REG_CLASS_COUNTERS + 64 * c + 8 * CLASS_FIELD_MCAST_DROP),
                             value);
          dropped += value;
        end
        env.read_counter(1'b0, fi, REG_ERR_STATUS, status);
        env.note($sformatf("fi%0d: %0d multicast cells dropped for lack of room, ERR_STATUS %h", fi,
                           dropped, status));
        env.check(dropped == 0 && !status[ERR_FI_MCAST_ROOM], $sformatf(
                  "fi%0d dropped %0d multicast cells for lack of egress room", fi, dropped));
      end
    endtask

    // -------------------------------------------------------------------
    // FI 1 sends long multicast segments beside random unicast, and in the
    // middle of one of them FI 1 is reset (+event=fi_reset), the PE that
    // takes the segment is reset (pe_reset), or that link goes down for
    // 3,000 cycles (link_down). Packets sent after recovery must all
    // arrive. Then, with every PE's MCAST_CAP at its smallest value, 77-cell
    // segments from every sender must still get through, which leaves no
    // room for allowance or held cells that the event leaked.
    // -------------------------------------------------------------------
    task mcast_session();
      ats_fab_mixed_traffic unicast;
      ats_fab_mixed_traffic mcast;
      ats_fab_port_traffic traffic;
      ats_fab_list_traffic burst;
      string event_name;
      longint from;
      longint recovered;
      longint no_allowance[8];
      int plane;
      int expected;
      int delivered;
      bit found;
      bit ok;

      if (!$value$plusargs("event=%s", event_name)) event_name = "fi_reset";
      env.model.group_members[90] = 64'hF;
      env.model.group_members[91] = 64'hD;
      env.model.group_members[92] = 64'hB;
      unicast = new(env.seed, -1);
      unicast.unicast_dests = '{0, 1, 2, 3};
      mcast = new(env.seed + 1, -1);
      mcast.groups = '{90, 91, 92};
      mcast.mcast_permille = 1000;
      mcast.min_length = 9216;
      mcast.max_length = 9216;
      traffic = new();
      for (int fi = 0; fi < env.num_fi; fi++)
        for (int port = 0; port < PORTS; port++)
          traffic.set(fi, port, (fi == 1 && port < 2) ? mcast : unicast);
      random_hosts(400, 700, 20, 900);
      env.faults_active = 1'b1;
      env.sb.window_margin = 12000;
      env.bring_up();
      env.fi_apb[1].write(REG_SEG_LEN, 40);
      env.set_traffic(traffic);
      env.cycles(3000);

      wait_mcast_cells(1, 3, plane, found);
      env.check(found, "no multicast segment of three cells was seen on a link of fi1");
      if (!found) return;

      from = env.ctrl.cycle;
      case (event_name)
        "fi_reset": begin
          env.note($sformatf("fi1 reset in a multicast segment on plane %0d", plane));
          env.reset_chip(1'b0, 1);
          env.cycles(3);
          env.configure_chip(1'b0, 1);
          env.wait_chip_up(1'b0, 1, 40000, ok);
          env.check(ok, "fi1's links not UP again");
          env.sb.expose_link(1, from, env.ctrl.cycle);
        end
        "pe_reset": begin
          env.note($sformatf("pe%0d reset in a multicast segment of fi1", plane));
          env.reset_chip(1'b1, plane);
          env.cycles(3);
          env.configure_chip(1'b1, plane);
          env.wait_chip_up(1'b1, plane, 40000, ok);
          env.check(ok, $sformatf("pe%0d's links not UP again", plane));
          env.sb.expose_link(-1, from, env.ctrl.cycle);
        end
        "link_down": begin
          env.note($sformatf("fi1's link to plane %0d down for 3,000 cycles in a multicast segment",
                             plane));
          env.up[env.link_index(1, plane)].set_down(from + 1, from + 3000);
          env.down[env.link_index(1, plane)].set_down(from + 1, from + 3000);
          env.cycles(3000);
          env.wait_chip_up(1'b0, 1, 40000, ok);
          env.check(ok, "fi1's links not UP again");
          env.sb.expose_link(1, from, env.ctrl.cycle);
        end
        default: begin
          env.fail($sformatf("unknown event %s", event_name));
          return;
        end
      endcase
      recovered = env.ctrl.cycle + env.sb.window_margin;
      env.note($sformatf("every packet done after cycle %0d must arrive", recovered));
      while (env.ctrl.cycle < recovered + 8000) env.cycles(100);
      env.stop_traffic();
      env.drain(40000);
      env.check(delivered_mcast_after(recovered) > 0,
                "no multicast packet sent after recovery was delivered");
      env.note($sformatf("%0d multicast copies sent after recovery delivered",
                         delivered_mcast_after(recovered)));

      // Smallest cap, and segments as long as the senders make
      for (int p = 0; p < env.num_planes; p++) begin
        env.pe_apb[p].write(REG_ERR_STATUS, 32'hFFFF_FFFF);
        env.pe_apb[p].write(REG_MCAST_CAP, 127);
        no_allowance_sum(p, no_allowance[p]);
      end
      burst = new();
      for (int fi = 0; fi < env.num_fi; fi++) begin
        env.fi_apb[fi].write(REG_SEG_LEN, 40);
        for (int n = 0; n < 4; n++) begin
          ats_fab_packet pkt;
          pkt = new(fi, 2, 3, 1'b1, 90 + (fi + n) % 3, 9216);
          burst.add(pkt);
        end
      end
      env.note("MCAST_CAP 127 in every PE; 77-cell segments from every FI");
      expected = env.sb.copies_expected;
      delivered = env.sb.copies_delivered;
      env.set_traffic(burst);
      env.drain(40000);
      expected = env.sb.copies_expected - expected;
      delivered = env.sb.copies_delivered - delivered;
      env.check(expected > 0 && delivered == expected, $sformatf(
                "%0d of the %0d copies sent at the smallest cap delivered", delivered, expected));
      for (int p = 0; p < env.num_planes; p++) begin
        longint count;
        logic [31:0] status;
        no_allowance_sum(p, count);
        env.read_counter(1'b1, p, REG_ERR_STATUS, status);
        env.check(count == no_allowance[p] && !status[ERR_PE_MCAST_DROP], $sformatf(
                  "pe%0d dropped multicast segments after recovery (link field 11 from %0d to %0d, ERR_STATUS %h)",
                  p, no_allowance[p], count, status));
      end
    endtask
  endclass

endpackage
