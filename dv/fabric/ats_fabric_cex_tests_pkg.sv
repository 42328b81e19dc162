// Credit protocol counterexample tests

package ats_fabric_cex_tests_pkg;
  import ats_pkg::*;
  import ats_fabric_pkg::*;
  import ats_fabric_bfm_pkg::*;
  import ats_fabric_sb_pkg::*;
  import ats_fabric_env_pkg::*;
  import ats_fabric_tests_pkg::*;
  import ats_fabric_feature_tests_pkg::*;
  import ats_fabric_fault_tests_pkg::*;

  localparam int LOSS_TIMEOUT_RESET = 4096;
  localparam int CREDIT_POOL_PER_LINK = 44;
  localparam int SOURCE_CAP_RESET = 264;
  localparam int TOTAL_LIMIT_HELD = 512;
  localparam logic [15:0] REG_CLASS_COUNTERS = 16'h3000;
  localparam int CLASS_FIELD_DISCARDED = 3;
  localparam int CLASS_FIELD_LOST = 4;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF;

  class ats_fabric_cex_tests extends ats_fabric_fault_tests;
    ats_fab_credit_monitor monitor;

    // Cells in flight toward one FI, watched every cycle
    bit watching;
    int watch_dest[$];
    int watch_base[$];
    int watch_limit[$];
    int watch_most[$];

    function new(ats_fabric_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "cex_block_timer": cex_block_timer();
        "cex_reorder_window": cex_reorder_window();
        "cex_double_restart": cex_double_restart();
        "cex_whole_segment": cex_whole_segment();
        "cex_reset_hold_down": cex_reset_hold_down();
        "cex_reclaim_restart": cex_reclaim_restart();
        default: super.run(name);
      endcase
    endtask

    // -------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------

    // Check every GRANT an FI sends against the requests of its source
    function void attach_monitor();
      monitor = new();
      for (int i = 0; i < env.num_fi * env.num_planes; i++) env.up[i].monitor = monitor;
    endfunction

    function void check_monitor();
      env.note($sformatf(
               "grant check: %0d REQUEST entries seen, %0d GRANT totals checked, %0d not a requested total or segment end",
               monitor.requests_seen,
               monitor.grants_checked,
               monitor.violations
               ));
      env.check(monitor.grants_checked > 0, "no GRANT entry was checked");
      env.check(monitor.violations == 0, $sformatf(
                "%0d GRANT totals stop at no requested total or segment end", monitor.violations));
    endfunction

    // Intact unicast cells that entered a plane toward dest and have not
    // left the planes at dest
    function int inflight_to(int dest);
      int total;
      total = 0;
      for (int i = 0; i < env.num_fi * env.num_planes; i++) total += env.up[i].cells_passed_to[dest];
      for (int plane = 0; plane < env.num_planes; plane++)
        total -= env.down[env.link_index(dest, plane)].cells_passed_to[dest];
      return total;
    endfunction

    // Count from now on, and fail at once above limit
    task watch_inflight(int dest, int limit);
      watch_dest.push_back(dest);
      watch_base.push_back(inflight_to(dest));
      watch_limit.push_back(limit);
      watch_most.push_back(0);
      if (watching) return;
      watching = 1'b1;
      fork
        while (watching) begin
          @(posedge env.ctrl.clk);
          foreach (watch_dest[w]) begin
            int count;
            count = inflight_to(watch_dest[w]) - watch_base[w];
            if (count > watch_most[w]) begin
              watch_most[w] = count;
              if (count == watch_limit[w] + 1)
                env.fail($sformatf(
                         "%0d cells in flight toward fi%0d, above CREDIT_POOL %0d",
                         count,
                         watch_dest[w],
                         watch_limit[w]
                         ));
            end
          end
        end
        begin
        end
      join_any
    endtask

    function void report_inflight();
      foreach (watch_dest[w])
      env.note($sformatf(
               "at most %0d cells in flight toward fi%0d while watched (limit %0d)",
               watch_most[w],
               watch_dest[w],
               watch_limit[w]
               ));
    endfunction

    // First session entry from src to dst after a cycle, on src's links
    function longint first_session(int src, int dst, longint after);
      longint first;
      first = -1;
      for (int plane = 0; plane < env.num_planes; plane++) begin
        ats_fab_lane lane;
        longint sent[$];
        lane = env.up[env.link_index(src, plane)];
        if (!lane.session_cycles.exists(64 * src + dst)) continue;
        sent = lane.session_cycles[64*src+dst];
        foreach (sent[i]) if (sent[i] > after && (first < 0 || sent[i] < first)) first = sent[i];
      end
      return first;
    endfunction

    function int sessions_between(int src, int dst, longint from, longint to_cycle);
      int count;
      count = 0;
      for (int plane = 0; plane < env.num_planes; plane++) begin
        ats_fab_lane lane;
        longint sent[$];
        lane = env.up[env.link_index(src, plane)];
        if (!lane.session_cycles.exists(64 * src + dst)) continue;
        sent = lane.session_cycles[64*src+dst];
        foreach (sent[i]) if (sent[i] >= from && sent[i] < to_cycle) count++;
      end
      return count;
    endfunction

    // Last entry from src to dst without flags, which only an UP session sends
    function longint last_plain(int src, int dst);
      longint last;
      last = -1;
      for (int plane = 0; plane < env.num_planes; plane++) begin
        ats_fab_lane lane;
        lane = env.up[env.link_index(src, plane)];
        if (lane.plain_last.exists(64 * src + dst) && lane.plain_last[64*src+dst] > last)
          last = lane.plain_last[64*src+dst];
      end
      return last;
    endfunction

    // Wait until src sends an UP-session entry to dst after a cycle
    task wait_session_up(int src, int dst, longint after, int max_cycles, output longint seen);
      int waited;
      waited = 0;
      while (last_plain(src, dst) <= after && waited < max_cycles) begin
        env.cycles(1);
        waited++;
      end
      seen = last_plain(src, dst);
      if (seen <= after) begin
        seen = -1;
        env.fail($sformatf("fi%0d sent no entry of an UP session to fi%0d within %0d cycles", src,
                           dst, max_cycles));
      end
    endtask

    // Lock low on every link of an FI, both directions
    function void links_down(int fi, longint from, longint to_cycle);
      for (int plane = 0; plane < env.num_planes; plane++) begin
        env.up[env.link_index(fi, plane)].add_down(from, to_cycle);
        env.down[env.link_index(fi, plane)].add_down(from, to_cycle);
      end
    endfunction

    task read_lost(int fi, int traffic_class, output longint value);
      env.read_counter64(1'b0, fi, REG_CLASS_COUNTERS + 16'(64 * traffic_class + 8 * CLASS_FIELD_LOST),
                         value);
    endtask

    task wait_pe_link_up(int plane, int link, int max_reads, output bit ok);
      logic [31:0] mask;
      mask = 32'h3 << (2 * link);
      env.pe_apb[plane].poll(REG_LINK_STATE0, mask, 32'(STATE_UP) << (2 * link), max_reads, ok);
    endtask

    function bit delivered(ats_fab_packet pkt);
      ats_fab_expect copies[$];
      if (!env.sb.copies.exists(pkt.id)) return 1'b0;
      copies = env.sb.copies[pkt.id];
      foreach (copies[i]) if (copies[i].delivered) return 1'b1;
      return 1'b0;
    endfunction

    // Bytes a probe port delivered to FI 0 in a window, over what its rate
    // offers in that time. A probe held back at its host offers nothing
    // that the schedule could count, so the rate stands in for the offer.
    function real probe_share(int fi, int rate, longint from, longint to_cycle);
      longint got;
      real due;
      got = env.sb.delivered_bytes(fi, 0, 0, from, to_cycle);
      due = real'(rate) / 1000.0 * real'(PORT_BYTES) * real'(to_cycle - from);
      env.note($sformatf(
               "fi%0d.p0 to fi0: %0d bytes delivered in cycles %0d to %0d, %.4f of its rate",
               fi,
               got,
               from,
               to_cycle,
               real'(got) / due
               ));
      return real'(got) / due;
    endfunction

    function void hosts_at_full_rate();
      for (int i = 0; i < env.num_fi * PORTS; i++) begin
        env.sources[i].rate_permille = 1000;
        env.sources[i].gap_max = 0;
        env.sinks[i].set_ready(READY_ALWAYS);
      end
    endfunction

    // -------------------------------------------------------------------
    // Blocked timer restart. Three one-cell packets of one flow from FI 0
    // to FI 1, cells n, n + 1 and n + 2: the link models into FI 1 drop n
    // and hold n + 1, and n + 2 passes. Cell n + 1 is sent a gap after n,
    // so that it is still held when n is declared lost and the flow then
    // waits for it afresh.
    // -------------------------------------------------------------------
    task cex_block_timer();
      ats_fab_packet warm;
      ats_fab_packet first;
      ats_fab_packet second;
      ats_fab_packet third;
      ats_fab_cell_rule drop_rule;
      ats_fab_cell_rule hold_rule;
      int traffic_class;
      int hold;
      int gap;
      longint lost_before;
      longint lost_after;
      longint declared;
      longint deadline;
      logic [31:0] value;

      traffic_class = 1;
      hold = plusarg_int("hold", LOSS_TIMEOUT_RESET - 100);
      gap = plusarg_int("gap", 1000);
      hosts_at_full_rate();
      env.faults_active = 1'b1;
      env.bring_up();
      env.fi_apb[0].write(REG_SEG_LEN, 1);

      // Warm the flow up, so that n is not the first number
      for (int n = 0; n < 3; n++) begin
        warm = new(0, 0, traffic_class, 1'b0, 1, 200);
        env.sources[0].send(warm);
      end
      env.drain(4000);
      env.check(env.sb.copies_delivered == 3, "the three warm-up packets were not delivered");
      read_lost(1, traffic_class, lost_before);

      first = new(0, 0, traffic_class, 1'b0, 1, 200);
      second = new(0, 0, traffic_class, 1'b0, 1, 200);
      third = new(0, 0, traffic_class, 1'b0, 1, 200);
      drop_rule = new(CELL_DROP, 0, 1, traffic_class, -1, first.id);
      hold_rule = new(CELL_HOLD, 0, 1, traffic_class, -1, second.id, hold);
      for (int plane = 0; plane < env.num_planes; plane++) begin
        env.down[env.link_index(1, plane)].rules.push_back(drop_rule);
        env.down[env.link_index(1, plane)].rules.push_back(hold_rule);
      end
      env.note($sformatf(
               "drop %s and hold %s for %0d cycles on the links into fi1, then send %s",
               first.describe(),
               second.describe(),
               hold,
               third.describe()
               ));
      env.sources[0].send(first);
      env.cycles(gap);
      env.sources[0].send(second);
      env.sources[0].send(third);

      // Time the loss of n from the class counter
      declared = -1;
      deadline = env.ctrl.cycle + hold + 2 * LOSS_TIMEOUT_RESET + 4000;
      while (env.ctrl.cycle < deadline) begin
        longint lost;
        read_lost(1, traffic_class, lost);
        if (lost != lost_before) begin
          declared = env.ctrl.cycle;
          break;
        end
        env.cycles(20);
      end
      env.check(declared > 0, "no loss was declared at fi1");
      while (hold_rule.released_cycle < 0 && env.ctrl.cycle < deadline) env.cycles(50);
      env.drain(LOSS_TIMEOUT_RESET + 4000);
      read_lost(1, traffic_class, lost_after);

      env.check(drop_rule.fired && hold_rule.fired, "the link models did not find both cells");
      env.check(hold_rule.fired_seq == (drop_rule.fired_seq + 1) % 4096, $sformatf(
                "the held cell is number %0d, the dropped one %0d",
                hold_rule.fired_seq,
                drop_rule.fired_seq
                ));
      env.note($sformatf(
               "cell %0d dropped on %s, cell %0d held on %s from cycle %0d to %0d",
               drop_rule.fired_seq,
               drop_rule.fired_on,
               hold_rule.fired_seq,
               hold_rule.fired_on,
               hold_rule.fired_cycle,
               hold_rule.released_cycle
               ));
      env.note($sformatf(
               "loss declared by cycle %0d; class %0d losses at fi1 went from %0d to %0d",
               declared,
               traffic_class,
               lost_before,
               lost_after
               ));
      if (declared > 0 && declared < hold_rule.released_cycle)
        env.note("the held cell came after the loss, so the flow waited for it afresh");
      else begin
        env.note("the held cell came before the loss, so the restart of the wait was not reached");
        env.check(plusarg_int("require_restart", 0) == 0,
                  "the stimulus did not reach a wait on the held cell");
      end
      env.check(lost_after - lost_before == 1, $sformatf(
                "%0d numbers declared lost, expected exactly 1", lost_after - lost_before));
      env.check(!delivered(first), "the dropped cell's packet was delivered");
      env.check(delivered(second), "the held cell's packet was not delivered");
      env.check(delivered(third), "the packet after the held one was not delivered");
      env.read_counter(1'b0, 1, REG_ERR_STATUS, value);
      env.check(value[ERR_FI_CELL_LOST], $sformatf(
                "fi1: ERR_STATUS %h without the cell-lost bit", value));
      check_credit_counts();
    endtask

    // -------------------------------------------------------------------
    // Reorder window. Host port 0 of FI 0 sends class 0 to FI 1 at full
    // rate. The link model of plane 2 into FI 1 holds one cell for 2,000
    // cycles, and the later cells of the flow on that plane wait behind it,
    // while the other planes carry the rest. One port leaves each plane
    // link room to send the cells held behind it once the hold ends; four
    // would fill the links, and the model's queue would never drain.
    // -------------------------------------------------------------------
    task cex_reorder_window();
      ats_fab_stream_traffic traffic;
      ats_fab_cell_rule hold_rule;
      ats_fab_lane held_lane;
      int hold;
      int deepest;
      int beyond;
      int waited;
      int held_flow;
      longint lost;
      logic [31:0] value;

      hold = plusarg_int("hold", 2000);
      traffic = new(env.seed, env.num_fi);
      traffic.set(0, 0, 1, 0, 1024, 9216);
      hosts_at_full_rate();
      env.bring_up();

      // Keep fi1's limits well under the sequence window, so that a cell
      // sent past them would show within the half window counted below
      env.fi_apb[1].write(REG_TOTAL_LIMIT, TOTAL_LIMIT_HELD);
      env.fi_apb[1].write(REG_CLASS_LIMIT0, TOTAL_LIMIT_HELD);
      env.set_traffic(traffic);
      env.cycles(3000);

      for (int plane = 0; plane < env.num_planes; plane++)
        env.down[env.link_index(1, plane)].log_cells = 1'b1;
      held_lane = env.down[env.link_index(1, 2)];
      hold_rule = new(CELL_HOLD, 0, 1, 0, -1, 0, hold, 1'b1);
      held_lane.rules.push_back(hold_rule);
      waited = 0;
      while (!hold_rule.fired && waited < 2000) begin
        env.cycles(1);
        waited++;
      end
      env.check(hold_rule.fired, "no cell of the flow came on plane 2");
      env.note($sformatf(
               "cell %0d held on %s for %0d cycles, with the flow's later cells on that plane",
               hold_rule.fired_seq,
               held_lane.name,
               hold
               ));
      env.cycles(hold);
      waited = 0;
      while (held_lane.held_count() > 0 && waited < 20000) begin
        env.cycles(10);
        waited += 10;
      end
      env.check(held_lane.held_count() == 0, $sformatf(
                "%0d cells still held on plane 2", held_lane.held_count()));
      env.note($sformatf(
               "cell %0d went on at cycle %0d, %0d cells were held in all",
               hold_rule.fired_seq,
               hold_rule.released_cycle,
               held_lane.cells_held
               ));
      env.cycles(2000);
      env.stop_traffic();
      env.drain(30000);
      expect_all_delivered();

      // How far ahead of the held cell the other planes went
      held_flow = 512 * 0 + 8 * 1 + 0;
      deepest = 0;
      beyond = 0;
      for (int plane = 0; plane < env.num_planes; plane++) begin
        ats_fab_lane lane;
        if (plane == 2) continue;
        lane = env.down[env.link_index(1, plane)];
        foreach (lane.logged_seq[i]) begin
          int ahead;
          if (lane.logged_flow[i] != held_flow) continue;
          if (lane.logged_cycle[i] < hold_rule.fired_cycle) continue;
          if (lane.logged_cycle[i] > hold_rule.released_cycle) continue;
          ahead = (lane.logged_seq[i] - hold_rule.fired_seq + 4096) % 4096;
          if (ahead >= 2048) continue;
          if (ahead > deepest) deepest = ahead;
          if (ahead >= TOTAL_LIMIT_HELD) beyond++;
        end
      end
      env.note($sformatf(
               "while it was held, the other planes carried cells up to %0d ahead of it (TOTAL_LIMIT %0d, SOURCE_CAP %0d)",
               deepest,
               TOTAL_LIMIT_HELD,
               SOURCE_CAP_RESET
               ));
      env.check(deepest > SOURCE_CAP_RESET, $sformatf(
                "the flow got only %0d cells ahead of the held one, not past SOURCE_CAP", deepest));
      env.check(beyond == 0, $sformatf(
                "%0d cells were sent TOTAL_LIMIT or more ahead of a cell still in flight", beyond));
      read_lost(1, 0, lost);
      env.check(lost == 0, $sformatf("fi1 declared %0d class-0 numbers lost", lost));
      env.read_counter(1'b0, 1, REG_ERR_STATUS, value);
      env.check(!value[ERR_FI_CELL_LOST], $sformatf("fi1: ERR_STATUS %h, a cell declared lost",
                                                     value));
      check_credit_counts();
    endtask

    // -------------------------------------------------------------------
    // Double restart within the quiet time. QUIET_TIME is just above twice
    // the transit bound taken for the test, the session delay plus what the
    // plain path adds. FI 1 is reset, and reset again 100 cycles after its
    // session with FI 0 comes up, while the link models hold every session
    // entry of FI 0 to FI 1 for the session delay.
    // -------------------------------------------------------------------
    task cex_double_restart();
      ats_fab_stream_traffic traffic;
      int delay;
      int transit;
      int quiet;
      longint from;
      longint links_up;
      longint session_up;
      longint settled;
      longint up_again;
      longint up_back;
      int after;
      bit ok;

      delay = plusarg_int("delay", 1000);
      transit = delay + plusarg_int("path", 150);
      quiet = 2 * transit + 100;
      traffic = new(env.seed, env.num_fi);
      traffic.set(0, 1, 1, 1, 256, 4000);
      traffic.set(1, 1, 0, 1, 256, 4000);
      traffic.set(2, 0, 1, 2, 256, 4000);
      traffic.set(3, 0, 0, 3, 256, 4000);
      random_hosts(300, 500, 20, 1000);
      attach_monitor();
      env.bring_up();
      for (int fi = 0; fi < env.num_fi; fi++) env.fi_apb[fi].write(REG_QUIET_TIME, quiet);
      for (int plane = 0; plane < env.num_planes; plane++) begin
        env.up[env.link_index(0, plane)].delay_session_src = 0;
        env.up[env.link_index(0, plane)].delay_session_dst = 1;
        env.up[env.link_index(0, plane)].delay_session_cycles = delay;
      end
      env.note($sformatf(
               "QUIET_TIME %0d for a transit bound of %0d; session entries of fi0 to fi1 held %0d cycles",
               quiet,
               transit,
               delay
               ));
      env.set_traffic(traffic);
      env.cycles(3000);

      // First restart, up to fi1's session with fi0
      from = env.ctrl.cycle;
      env.note("reset fi1");
      env.reset_chip(1'b0, 1);
      env.cycles(3);
      env.configure_chip(1'b0, 1);
      env.fi_apb[1].write(REG_QUIET_TIME, quiet);
      env.wait_chip_up(1'b0, 1, 40000, ok);
      env.check(ok, "fi1 links not UP after the first reset");
      links_up = env.ctrl.cycle;
      wait_session_up(1, 0, links_up, 3 * REFRESH_RESET, session_up);
      env.note($sformatf(
               "fi1 links UP at cycle %0d, its session with fi0 UP by cycle %0d",
               links_up,
               session_up
               ));

      // Second restart within 200 cycles of that
      env.cycles(100);
      env.note("reset fi1 again");
      env.reset_chip(1'b0, 1);
      env.cycles(3);
      env.configure_chip(1'b0, 1);
      env.fi_apb[1].write(REG_QUIET_TIME, quiet);
      env.wait_chip_up(1'b0, 1, 40000, ok);
      env.check(ok, "fi1 links not UP after the second reset");
      up_again = env.ctrl.cycle;
      watch_inflight(0, CREDIT_POOL_PER_LINK * env.num_planes);
      watch_inflight(1, CREDIT_POOL_PER_LINK * env.num_planes);
      wait_session_up(1, 0, up_again, 3 * REFRESH_RESET, up_back);
      wait_session_up(0, 1, up_again, 3 * REFRESH_RESET, session_up);
      if (session_up > up_back) up_back = session_up;
      env.note($sformatf(
               "fi1 links UP again at cycle %0d, both sessions UP by cycle %0d", up_again, up_back));
      env.sb.expose_link(1, from, up_back + quiet);

      // One session: after the settle time no session entry passes
      // between the two
      settled = env.ctrl.cycle + quiet;
      env.cycles(quiet + 2 * REFRESH_RESET);
      env.check(sessions_between(0, 1, settled, env.ctrl.cycle) == 0 &&
                  sessions_between(1, 0, settled, env.ctrl.cycle) == 0,
                $sformatf(
                "session entries between fi0 and fi1 after cycle %0d: %0d from fi0, %0d from fi1",
                settled,
                sessions_between(0, 1, settled, env.ctrl.cycle),
                sessions_between(1, 0, settled, env.ctrl.cycle)
                ));
      env.stop_traffic();
      env.drain(30000);
      watching = 1'b0;

      after = 0;
      foreach (env.sb.delivered_log[k]) begin
        ats_fab_expect copy;
        copy = env.sb.delivered_log[k];
        if (copy.pkt.done_cycle <= up_back + quiet) continue;
        if ((copy.pkt.src_fi == 0 && copy.fi == 1) || (copy.pkt.src_fi == 1 && copy.fi == 0)) after++;
      end
      env.note($sformatf("%0d packets between fi0 and fi1 sent after the restart delivered", after));
      env.check(after > 0, "no traffic between fi0 and fi1 after the restart");
      check_monitor();
      report_inflight();
      check_credit_counts();
    endtask

    // -------------------------------------------------------------------
    // Whole-segment grants under a full limit. FI 0 has a pool and a total
    // limit of 64, every FI a request window of 64 and segments of one
    // packet, and every FI sends 9,216-byte packets (39-cell segments) in
    // class 2 to FI 0, whose host ports hold tready low for 5,000 cycles.
    // Only one segment fits, so exactly 39 cells may arrive in that time.
    // -------------------------------------------------------------------
    task cex_whole_segment();
      ats_fab_list_traffic traffic;
      int limit;
      int packets;
      int segment;
      int stall;
      int arrived;
      int lengths[$];

      limit = 64;
      packets = plusarg_int("packets", 3);
      stall = plusarg_int("stall", 5000);
      lengths = '{9216};
      segment = env.model.cells_for(lengths);
      traffic = new();
      for (int fi = 0; fi < env.num_fi; fi++)
        for (int n = 0; n < packets; n++) begin
          ats_fab_packet pkt;
          pkt = new(fi, 0, 2, 1'b0, 0, 9216);
          traffic.add(pkt);
        end
      hosts_at_full_rate();
      for (int port = 0; port < PORTS; port++) env.sinks[port].set_ready(READY_NEVER);
      attach_monitor();
      env.bring_up();
      for (int fi = 0; fi < env.num_fi; fi++) begin
        env.fi_apb[fi].write(REG_SEG_LEN, 1);
        env.fi_apb[fi].write(REG_REQUEST_WINDOW, limit);
      end
      env.fi_apb[0].write(REG_CREDIT_POOL, limit / env.num_planes);
      env.fi_apb[0].write(REG_TOTAL_LIMIT, limit);
      env.fi_apb[0].write(REG_SOURCE_CAP, limit);
      env.note($sformatf(
               "CREDIT_POOL, TOTAL_LIMIT, SOURCE_CAP and REQUEST_WINDOW %0d, segments of %0d cells, fi0 egress stalled for %0d cycles",
               limit,
               segment,
               stall
               ));

      arrived = 0;
      for (int plane = 0; plane < env.num_planes; plane++)
        arrived -= env.down[env.link_index(0, plane)].cells_passed_to[0];
      env.set_traffic(traffic);
      env.cycles(stall);
      for (int plane = 0; plane < env.num_planes; plane++)
        arrived += env.down[env.link_index(0, plane)].cells_passed_to[0];
      env.note($sformatf("%0d cells reached fi0 while its egress was stalled", arrived));
      env.check(arrived > 0 && arrived <= limit && arrived % segment == 0, $sformatf(
                "%0d cells reached fi0 while stalled, expected whole %0d-cell segments within %0d",
                arrived,
                segment,
                limit
                ));

      for (int port = 0; port < PORTS; port++) env.sinks[port].set_ready(READY_ALWAYS);
      env.note("fi0 egress ports ready");
      env.drain(30000);
      expect_all_delivered();
      check_monitor();
      check_credit_counts();
    endtask

    // -------------------------------------------------------------------
    // Reset hold-down. FI 2 sends class 0 to FI 0 at full rate, so it holds
    // grants with cells in flight, and FI 0 is reset in mid-traffic.
    // -------------------------------------------------------------------
    task cex_reset_hold_down();
      ats_fab_stream_traffic traffic;
      longint from;
      longint released;
      longint active;
      longint resync;
      longint flush_by;
      longint up_cycle;
      int inflight;
      int after;
      bit ok;

      traffic = new(env.seed, env.num_fi);
      traffic.set(2, 0, 0, 0, 2000, 9216);
      traffic.set(2, 1, 0, 0, 2000, 9216);
      traffic.set(1, 0, 0, 1, 256, 4000);
      traffic.set(3, 0, 2, 2, 256, 4000);
      traffic.set(0, 0, 3, 0, 256, 4000);
      hosts_at_full_rate();
      env.bring_up();
      env.set_traffic(traffic);
      env.cycles(3000);

      inflight = inflight_to(0);
      env.note($sformatf("%0d cells in flight toward fi0; reset fi0", inflight));
      env.check(inflight > 0, "no cell was in flight toward fi0 at the reset");
      for (int plane = 0; plane < env.num_planes; plane++) begin
        env.up[env.link_index(0, plane)].hello_mark = env.ctrl.cycle;
        env.up[env.link_index(0, plane)].hello_active_first = -1;
      end
      from = env.ctrl.cycle;
      env.reset_chip(1'b0, 0);
      released = env.ctrl.cycle;
      env.cycles(3);
      env.configure_chip(1'b0, 0);
      env.wait_chip_up(1'b0, 0, 40000, ok);
      env.check(ok, "fi0 links not UP after its reset");
      watch_inflight(0, CREDIT_POOL_PER_LINK * env.num_planes);
      up_cycle = env.ctrl.cycle;

      // Hold-down, seen in the HELLO entries fi0 sends
      active = -1;
      for (int plane = 0; plane < env.num_planes; plane++) begin
        longint first;
        first = env.up[env.link_index(0, plane)].hello_active_first;
        if (first >= 0 && (active < 0 || first < active)) active = first;
      end
      env.note($sformatf(
               "rst_n of fi0 rose at cycle %0d, its first link left DOWN at cycle %0d, %0d cycles later",
               released,
               active,
               active - released
               ));
      env.check(active >= released + 2 * QUIET_TIME_RESET, $sformatf(
                "fi0 links left DOWN %0d cycles after reset, before twice QUIET_TIME (%0d)",
                active - released,
                2 * QUIET_TIME_RESET
                ));

      // FI 2 flushed before that: it is quiet for QUIET_TIME after the
      // flush, so the flush came at least that long before its next
      // session entry
      env.cycles(QUIET_TIME_RESET + QUIET_TIME_RESET / 16 + SESSION_UP_CYCLES);
      resync = first_session(2, 0, from);
      env.check(resync > 0, "fi2 sent no session entry to fi0 after the reset");
      flush_by = resync - QUIET_TIME_RESET;
      env.note($sformatf(
               "fi2 sent its first session entry to fi0 at cycle %0d, so it flushed by cycle %0d",
               resync,
               flush_by
               ));
      env.check(resync > 0 && flush_by < active, $sformatf(
                "fi2 flushed its session with fi0 no earlier than cycle %0d, after fi0's links left DOWN at %0d",
                flush_by,
                active
                ));
      env.sb.expose_link(0, from, up_cycle + QUIET_TIME_RESET + SESSION_UP_CYCLES);
      env.cycles(3000);
      env.stop_traffic();
      env.drain(30000);
      watching = 1'b0;

      after = delivered_touching_after(0, up_cycle + QUIET_TIME_RESET + SESSION_UP_CYCLES);
      env.note($sformatf("%0d packets to or from fi0 sent after its restart delivered", after));
      env.check(after > 0, "no traffic to or from fi0 after its restart");
      report_inflight();
      check_credit_counts();
    endtask

    // -------------------------------------------------------------------
    // Reclaim timer restart. FI 3 sends class 0 to FI 0 at full rate and its
    // link models drop every cell, so that it comes to hold FI 0's whole
    // pool, and FIs 1 and 2 send probes that get little credit. FI 0
    // declares nothing lost (LOSS_TIMEOUT 0) and FI 3 returns nothing
    // (GRANT_LIFETIME at its top), so only the reclaim frees the pool. All
    // links of FI 3 go down for QUIET_TIME / 2, come back UP at both ends,
    // and go down for good 100 cycles later. FI 3 gets no grant in time to
    // send in those 100 cycles, so its link model holds its first cell from
    // the start and lets it go 70 cycles into them.
    // -------------------------------------------------------------------
    task cex_reclaim_restart();
      ats_fab_stream_traffic flood;
      ats_fab_timed_traffic probes;
      ats_fab_port_traffic traffic;
      ats_fab_cell_rule hold_rule;
      longint first_down;
      longint second_down;
      longint start;
      longint discarded_before;
      longint discarded;
      real ratio;
      int rate;
      int tick;
      bit ok;

      rate = 300;
      tick = QUIET_TIME_RESET / 16 + 24;
      flood = new(env.seed, env.num_fi);
      flood.set(3, 0, 0, 0, 9216, 9216);
      probes = new(env.seed);
      traffic = new();
      traffic.set(3, 0, flood);
      traffic.set(1, 0, probes);
      traffic.set(2, 0, probes);
      hosts_at_full_rate();
      env.sb.window_lead = 64'h7FFF_FFFF;
      env.sb.expose_link(3, 0, NEVER);
      env.bring_up();
      env.fi_apb[0].write(REG_SOURCE_CAP, CREDIT_POOL_PER_LINK * env.num_planes);
      env.fi_apb[0].write(REG_LOSS_TIMEOUT, 0);
      env.fi_apb[3].write(REG_GRANT_LIFETIME, 16'hFFFF);
      hold_rule = new(CELL_HOLD, 3, 0, 0, -1, 0, 1000000);
      for (int plane = 0; plane < env.num_planes; plane++) begin
        env.up[env.link_index(3, plane)].rules.push_back(hold_rule);
        env.up[env.link_index(3, plane)].drop_cells = 1000000;
      end
      watch_inflight(0, CREDIT_POOL_PER_LINK * env.num_planes);
      env.set_traffic(traffic);
      env.cycles(3000);
      probes.set(1, 0, 0, -1, 1'b0, 0, 256, 1024, rate);
      probes.set(2, 0, 0, -1, 1'b0, 0, 256, 1024, rate);
      env.cycles(1000);
      start = env.ctrl.cycle;
      env.cycles(2000);
      ratio = probe_share(1, rate, start, env.ctrl.cycle);
      env.check(ratio < 0.5, $sformatf(
                "fi1 kept %.4f of its rate to fi0 while fi3 held the pool", ratio));

      env.check(hold_rule.fired, "no cell of fi3 to fi0 was held");
      env.note($sformatf("cell %0d of fi3 held on %s", hold_rule.fired_seq, hold_rule.fired_on));

      first_down = env.ctrl.cycle + 10;
      links_down(3, first_down, first_down + QUIET_TIME_RESET / 2);
      env.note($sformatf(
               "every link of fi3 down from cycle %0d for %0d cycles",
               first_down,
               QUIET_TIME_RESET / 2
               ));
      env.cycles(int'(first_down + QUIET_TIME_RESET / 2 - env.ctrl.cycle));
      env.wait_chip_up(1'b0, 3, 5000, ok);
      env.check(ok, "fi3 links not UP after the first outage");
      for (int plane = 0; plane < env.num_planes; plane++) begin
        wait_pe_link_up(plane, 3, 5000, ok);
        env.check(ok, $sformatf("pe%0d link 3 not UP after the first outage", plane));
      end
      env.note("every link of fi3 UP again at both ends");
      env.cycles(70);
      for (int plane = 0; plane < env.num_planes; plane++)
        env.up[env.link_index(3, plane)].release_all();
      env.cycles(30);
      second_down = env.ctrl.cycle + 1;
      links_down(3, second_down, NEVER);
      env.note($sformatf(
               "every link of fi3 down for good from cycle %0d; its held cell went on at cycle %0d",
               second_down,
               hold_rule.released_cycle
               ));
      env.check(hold_rule.released_cycle > 0 && hold_rule.released_cycle < second_down,
                "the held cell of fi3 was not on its way at the second outage");
      env.read_counter64(1'b0, 0, REG_CLASS_COUNTERS + 16'(8 * CLASS_FIELD_DISCARDED),
                         discarded_before);

      // Starved until QUIET_TIME after the second outage; a reclaim timed
      // from the first outage would free the pool in this window
      env.cycles(int'(second_down + QUIET_TIME_RESET / 2 + 1000 - env.ctrl.cycle));
      start = env.ctrl.cycle;
      env.cycles(int'(second_down + QUIET_TIME_RESET - 200 - env.ctrl.cycle));
      ratio = probe_share(1, rate, start, env.ctrl.cycle);
      env.check(ratio < 0.5, $sformatf(
                "fi1 got %.4f of its rate to fi0 before QUIET_TIME had passed since the second outage, so fi0 reclaimed early",
                ratio));
      ratio = probe_share(2, rate, start, env.ctrl.cycle);
      env.check(ratio < 0.5, $sformatf(
                "fi2 got %.4f of its rate to fi0 before QUIET_TIME had passed since the second outage, so fi0 reclaimed early",
                ratio));

      // Served once the reclaim time, a refresh and a crossing have passed
      env.cycles(int'(second_down + QUIET_TIME_RESET + tick + REFRESH_RESET + 2000 - env.ctrl.cycle));
      start = env.ctrl.cycle;
      env.cycles(8000);
      ratio = probe_share(1, rate, start, env.ctrl.cycle);
      env.check(ratio >= 0.9, $sformatf(
                "fi1 got only %.4f of its rate to fi0 after the reclaim time", ratio));
      ratio = probe_share(2, rate, start, env.ctrl.cycle);
      env.check(ratio >= 0.9, $sformatf(
                "fi2 got only %.4f of its rate to fi0 after the reclaim time", ratio));
      env.read_counter64(1'b0, 0, REG_CLASS_COUNTERS + 16'(8 * CLASS_FIELD_DISCARDED),
                         discarded);
      env.note($sformatf(
               "fi0 discarded %0d class-0 packets after the second outage", discarded -
               discarded_before));
      probes.stop_all();
      env.stop_traffic();
      env.drain(20000);
      watching = 1'b0;
      report_inflight();
      check_credit_counts();
    endtask
  endclass

endpackage
