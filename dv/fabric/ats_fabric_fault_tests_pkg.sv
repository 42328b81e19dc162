// Fabric fault tests

package ats_fabric_fault_tests_pkg;
  import ats_pkg::*;
  import ats_fabric_pkg::*;
  import ats_fabric_bfm_pkg::*;
  import ats_fabric_sb_pkg::*;
  import ats_fabric_env_pkg::*;
  import ats_fabric_tests_pkg::*;
  import ats_fabric_feature_tests_pkg::*;

  class ats_fabric_fault_tests extends ats_fabric_feature_tests;

    function new(ats_fabric_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "strict_hold": strict_hold();
        "dest_down": dest_down();
        "control_loss": control_loss();
        default: super.run(name);
      endcase
    endtask

    // No FI saw its credit count go below zero
    task check_credit_counts();
      logic [31:0] value;
      for (int fi = 0; fi < env.num_fi; fi++) begin
        env.read_counter(1'b0, fi, REG_ERR_STATUS, value);
        env.check(!value[ERR_FI_CREDIT_UNDERFLOW], $sformatf(
                  "fi%0d: ERR_STATUS %h, a credit count went below zero", fi, value));
      end
    endtask

    // -------------------------------------------------------------------
    // Granted class-0 cells held at their source behind strict-priority
    // traffic for longer than the loss timeout and the grant lifetime.
    // Host ports 1 to 3 of FI 1 flood FIs 2 and 3 in classes 6 and 7, and
    // port 0 then sends class-0 packets to the idle FI 0, which grants them
    // at once. FI 0 must declare none of them lost while FI 1 holds them,
    // and FI 1 returns the credit it cannot use.
    // -------------------------------------------------------------------
    task strict_hold();
      ats_fab_list_traffic traffic;
      int strict_packets;
      int held_packets;
      longint held_from;
      longint longest;
      int returned;
      logic [31:0] value;

      strict_packets = plusarg_int("strict_packets", 60);
      held_packets = plusarg_int("held_packets", 4);
      traffic = new();
      for (int port = 1; port < PORTS; port++)
        for (int n = 0; n < strict_packets; n++) begin
          ats_fab_packet pkt;
          pkt = new(1, port, (n % 2) ? 7 : 6, 1'b0, (n % 2) ? 2 : 3, 9216);
          traffic.add(pkt);
        end
      for (int i = 0; i < env.num_fi * PORTS; i++) begin
        env.sources[i].rate_permille = 1000;
        env.sinks[i].set_ready(READY_ALWAYS);
      end
      env.bring_up();

      // Keep the strict classes to a part of the VOQ buffer, so that the
      // class-0 packets are taken while the flood lasts
      env.fi_apb[1].write(REG_CLASS_THRESHOLD0 + 16'(4 * 6), TB_VOQ_CELLS / 4);
      env.fi_apb[1].write(REG_CLASS_THRESHOLD0 + 16'(4 * 7), TB_VOQ_CELLS / 4);
      env.set_traffic(traffic);
      env.cycles(plusarg_int("lead", 1500));

      held_from = env.ctrl.cycle;
      for (int n = 0; n < held_packets; n++) begin
        ats_fab_packet pkt;
        pkt = new(1, 0, 0, 1'b0, 0, 9216);
        env.sources[PORTS*1+0].send(pkt);
      end
      env.note($sformatf(
               "%0d class-0 packets to fi0 queued behind %0d strict packets per port",
               held_packets,
               strict_packets
               ));
      env.drain(30000);
      expect_all_delivered();

      // The class-0 packets waited at the source for longer than the loss
      // timeout, and FI 1 returned credit unused
      longest = 0;
      foreach (env.sb.delivered_log[k])
        if (env.sb.delivered_log[k].pkt.src_fi == 1 && env.sb.delivered_log[k].pkt.traffic_class == 0)
          if (env.sb.delivered_log[k].latency > longest) longest = env.sb.delivered_log[k].latency;
      env.note($sformatf(
               "longest class-0 latency from the host's last transfer: %0d cycles", longest));
      env.check(longest > 4096, $sformatf(
                "the class-0 packets waited at most %0d cycles, not past the loss timeout of 4096",
                longest
                ));
      returned = 0;
      for (int plane = 0; plane < env.num_planes; plane++)
        if (env.up[env.link_index(1, plane)].status_ret_total.exists(8))
          returned = env.up[env.link_index(
              1, plane
          )].status_ret_total[8] > returned ? env.up[env.link_index(
              1, plane
          )].status_ret_total[8] : returned;
      env.note($sformatf("fi1 reported %0d class-0 credits to fi0 returned unused", returned));
      env.check(returned > 0, "fi1 returned no credit of the class-0 grants it held");
      env.read_counter(1'b0, 0, REG_ERR_STATUS, value);
      env.check(!value[ERR_FI_CELL_LOST], $sformatf(
                "fi0: ERR_STATUS %h, a cell declared lost", value));
      check_credit_counts();
      env.check_clean_links();
    endtask

    // -------------------------------------------------------------------
    // Every plane link of FI 2 down for twice the loss timeout in
    // mid-traffic, then back. The quiet time is raised above the outage,
    // so that no session ends. Packets to and from FI 2 near the outage may
    // be lost; no packet may arrive twice, and every flow carries traffic
    // again afterwards.
    // -------------------------------------------------------------------
    task dest_down();
      ats_fab_random_traffic traffic;
      longint from;
      longint to_cycle;
      int loss_timeout;
      int after;
      bit ok;

      loss_timeout = 4096;
      traffic = new(env.seed, env.num_fi, -1);
      traffic.max_length = 4000;
      random_hosts(500, 900, 10, 900);
      env.faults_active = 1'b1;
      env.bring_up();
      for (int fi = 0; fi < env.num_fi; fi++) begin
        env.fi_apb[fi].write(REG_LOSS_TIMEOUT, loss_timeout);
        env.fi_apb[fi].write(REG_QUIET_TIME, 6 * loss_timeout);
      end
      env.set_traffic(traffic);
      env.cycles(3000);

      from = env.ctrl.cycle + 10;
      to_cycle = from + 2 * loss_timeout;
      for (int plane = 0; plane < env.num_planes; plane++) begin
        env.up[env.link_index(2, plane)].set_down(from, to_cycle);
        env.down[env.link_index(2, plane)].set_down(from, to_cycle);
      end
      env.sb.expose_link(2, from, to_cycle);
      env.note($sformatf("every link of fi2 down from cycle %0d to %0d", from, to_cycle));
      env.cycles(int'(to_cycle - env.ctrl.cycle) + 10);
      env.wait_chip_up(1'b0, 2, 5000, ok);
      env.check(ok, "the links of fi2 did not come back UP");
      env.cycles(8000);
      env.stop_traffic();
      env.drain(30000);

      after = delivered_touching_after(2, to_cycle + 2000);
      env.note($sformatf("%0d copies to or from fi2 sent after the outage delivered", after));
      env.check(after > 0, "no traffic to or from fi2 after the outage");
      for (int fi = 0; fi < env.num_fi; fi++)
        if (fi != 2) begin
          int count;
          count = 0;
          foreach (env.sb.delivered_log[k])
          if (env.sb.delivered_log[k].pkt.done_cycle > to_cycle + 2000 &&
            ((env.sb.delivered_log[k].fi == 2 && env.sb.delivered_log[k].pkt.src_fi == fi) ||
             (env.sb.delivered_log[k].fi == fi && env.sb.delivered_log[k].pkt.src_fi == 2)))
            count++;
          env.check(count > 0, $sformatf("no packet between fi2 and fi%0d after the outage", fi));
        end
      check_credit_counts();
    endtask

    // -------------------------------------------------------------------
    // One control beat in eight corrupted on every link in both directions
    // under full load. The CRC error limit is raised, so that no link goes
    // down, and every packet must still arrive.
    // -------------------------------------------------------------------
    task control_loss();
      ats_fab_random_traffic traffic;
      int every;
      logic [31:0] value;

      every   = plusarg_int("every", 8);
      traffic = new(env.seed, env.num_fi, -1);
      random_hosts(868, 1000, 0, 1000);
      env.faults_active = 1'b1;
      env.bring_up();
      for (int fi = 0; fi < env.num_fi; fi++) env.fi_apb[fi].write(REG_LINK_CFG, 32'h0400_FF00);
      for (int plane = 0; plane < env.num_planes; plane++)
        env.pe_apb[plane].write(REG_LINK_CFG, 32'h0400_FF00);
      env.set_traffic(traffic);
      env.cycles(2000);
      for (int i = 0; i < env.num_fi * env.num_planes; i++) begin
        env.up[i].corrupt_control_every   = every;
        env.down[i].corrupt_control_every = every;
      end
      env.note($sformatf("one control beat in %0d corrupted on every link", every));
      env.cycles(plusarg_int("window", 20000));
      for (int i = 0; i < env.num_fi * env.num_planes; i++) begin
        env.up[i].corrupt_control_every   = 0;
        env.down[i].corrupt_control_every = 0;
      end
      env.note("corruption stopped");
      begin
        int corrupted;
        corrupted = 0;
        for (int i = 0; i < env.num_fi * env.num_planes; i++)
        corrupted += env.up[i].controls_corrupted + env.down[i].controls_corrupted;
        env.note($sformatf("%0d control beats corrupted", corrupted));
      end
      env.cycles(2000);
      env.stop_traffic();
      env.drain(30000);
      expect_all_delivered();
      for (int fi = 0; fi < env.num_fi; fi++)
        for (int plane = 0; plane < env.num_planes; plane++) check_link_counters(fi, plane);
      check_credit_counts();
    endtask
  endclass

endpackage
