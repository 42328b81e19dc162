// PE top tests

package ats_pe_top_tests_pkg;
  import ats_fabric_pkg::*;
  import ats_pe_top_pkg::*;
  import ats_pe_top_env_pkg::*;

  class ats_pe_top_tests;
    ats_pe_top_env env;
    int window;

    function new(ats_pe_top_env env);
      this.env = env;
      window   = env.num_links > 8 ? 2000 : 4000;
    endfunction

    // Cells each output sent in a window must be near the link rate
    task measure_rate(string when, int cycles, int permille, bit only_loaded = 1'b0);
      longint count_before[TB_LINKS];
      longint sent;
      real expected;
      for (int link = 0; link < env.num_links; link++) count_before[link] = cell_total(link);
      env.run(cycles);
      expected = real'(cycles) * 4.0 / real'(FRAME) * real'(permille) / 1000.0;
      for (int link = 0; link < env.num_links; link++) begin
        sent = cell_total(link) - count_before[link];
        if (real'(sent) < expected)
          env.fail($sformatf(
                   "%s: output %0d sent %0d cells in %0d cycles, expected at least %0.1f",
                   when,
                   link,
                   sent,
                   cycles,
                   expected
                   ));
      end
      $display("[%0d] %s: every output sent at least %0.1f cells in %0d cycles", env.now(), when,
               expected, cycles);
    endtask

    function longint cell_total(int link);
      longint total;
      total = 0;
      for (int c = 0; c < CLASSES; c++) total += env.sb.out_cells[link][c];
      return total;
    endfunction

    // Unicast from every input to every output in turn, at the link rate
    task unicast_all();
      env.start();
      env.pattern = PATTERN_ROTATE;
      env.sb.idle_check = 1'b1;
      env.traffic(1'b1);
      env.run(1000);
      measure_rate("all to all", window, 970);
      env.drain("all to all");
      env.finish();
    endtask

    // Every input to one output each, for several permutations in turn
    task permutation();
      int perms;
      env.start();
      env.pattern = PATTERN_PERMUTATION;
      env.sb.idle_check = 1'b1;
      env.traffic(1'b1);
      perms = 6;
      for (int p = 0; p < perms; p++) begin
        string name;
        case (p)
          0: name = "identity";
          1: name = "reverse";
          2: name = "shift by one";
          3: name = "shift by half";
          4: name = "shift by eight";
          default: name = "random";
        endcase
        for (int link = 0; link < env.num_links; link++) begin
          case (p)
            0: env.permutation[link] = link;
            1: env.permutation[link] = env.num_links - 1 - link;
            2: env.permutation[link] = (link + 1) % env.num_links;
            3: env.permutation[link] = (link + env.num_links / 2) % env.num_links;
            4: env.permutation[link] = (link + 8) % env.num_links;
            default: env.permutation[link] = link;
          endcase
        end
        if (p == perms - 1) begin
          for (int link = env.num_links - 1; link > 0; link--) begin
            int other;
            int keep;
            other = env.rng.range(0, link);
            keep = env.permutation[link];
            env.permutation[link] = env.permutation[other];
            env.permutation[other] = keep;
          end
        end
        $display("[%0d] permutation %s", env.now(), name);
        env.run(600);
        measure_rate(name, window / 2, 970);
      end
      env.drain("permutations");
      env.finish();
    endtask

    // One random permutation held from the start, with the FI frames where
    // the seed puts them, and the idle rule judged in every phase slot
    task one_permutation();
      int traffic_cycles;
      int empty_before[TB_LINKS];
      longint sent_before[TB_LINKS];
      longint traffic_start;
      real expected;
      string order;
      if (!$value$plusargs("traffic_cycles=%d", traffic_cycles)) traffic_cycles = 9000;
      env.start();

      // Shuffle the outputs
      for (int link = env.num_links - 1; link > 0; link--) begin
        int other;
        int keep;
        other = env.rng.range(0, link);
        keep = env.permutation[link];
        env.permutation[link] = env.permutation[other];
        env.permutation[other] = keep;
      end
      order = "";
      for (int link = 0; link < env.num_links; link++)
        order = {order, $sformatf(" %0d", env.permutation[link])};
      $display("[%0d] outputs of inputs 0 to %0d:%s", env.now(), env.num_links - 1, order);

      // Full rate in every class for the whole window
      env.pattern = PATTERN_PERMUTATION;
      env.sb.phase_check = 1'b1;
      for (int link = 0; link < env.num_links; link++) begin
        empty_before[link] = env.fi[link].phase_slots_empty;
        sent_before[link]  = cell_total(link);
      end
      traffic_start = env.now();
      env.traffic(1'b1);
      for (int done = 0; done < traffic_cycles; done += 1000) begin
        env.run(traffic_cycles - done < 1000 ? traffic_cycles - done : 1000);
        $display("[%0d] %0d of %0d cycles: %0d phase slots checked, %0d broke the idle rule",
                 env.now(), env.now() - traffic_start, traffic_cycles,
                 env.sb.phase_slots_checked, env.sb.phase_slots_missed);
      end

      // Every input must have sent in each of its phase slots
      for (int link = 0; link < env.num_links; link++) begin
        if (env.fi[link].phase_slots_empty != empty_before[link])
          env.fail($sformatf(
                   "FI %0d left %0d phase slots without a cell",
                   link,
                   env.fi[link].phase_slots_empty - empty_before[link]
                   ));
      end

      // Every output must keep 97% of the link rate, less the first frames
      expected = real'(traffic_cycles - 2 * FRAME) * 4.0 / real'(FRAME) * 0.97;
      for (int link = 0; link < env.num_links; link++) begin
        if (real'(cell_total(link) - sent_before[link]) < expected)
          env.fail($sformatf(
                   "output %0d sent %0d cells in %0d cycles, expected at least %0.1f",
                   link,
                   cell_total(link) - sent_before[link],
                   traffic_cycles,
                   expected
                   ));
      end
      env.drain("permutation");

      // Judge the idle rule as a whole
      $display("[%0d] %0d phase slots checked on %0d outputs, %0d with a cell started",
               env.now(), env.sb.phase_slots_checked, env.num_links, env.sb.phase_slots_sent);
      $display("[%0d] oldest cell held at a phase slot: %0d cycles", env.now(),
               env.sb.oldest_at_phase);
      if (env.sb.phase_slots_checked == 0) env.fail("no phase slot was checked");
      if (env.sb.phase_slots_missed > 0)
        env.fail($sformatf(
                 "%0d phase slots broke the idle rule, the worst on output %0d in phase slot %0d at cycle %0d, holding a cell %0d cycles old",
                 env.sb.phase_slots_missed,
                 env.sb.worst_output,
                 env.sb.worst_slot,
                 env.sb.worst_cycle,
                 env.sb.worst_age
                 ));
      else $display("[%0d] no phase slot broke the idle rule", env.now());
      env.finish();
    endtask

    // Addressed entries from every input to every destination, with cells
    task entries();
      env.start();
      env.pattern = PATTERN_ROTATE;
      env.sb.idle_check = 1'b1;
      env.traffic(1'b1);
      env.entries_on = 1'b1;
      env.entry_permille = 1000;
      env.entry_unrouted_permille = 50;
      env.run(window);

      // The last FI loses its route for a while
      $display("[%0d] route of FI %0d removed", env.now(), env.num_links - 1);
      env.quiet_route_write(env.num_links - 1, 1'b0, env.num_links - 1);
      env.run(REACH_SETTLE);
      env.check_reach("route removed");
      env.run(window / 2);
      env.quiet_route_write(env.num_links - 1, 1'b1, env.num_links - 1);
      env.run(REACH_SETTLE);
      env.check_reach("route back");
      env.run(window / 2);
      env.drain("entries");
      for (int source = 0; source < env.num_links; source++)
        for (int output_link = 0; output_link < env.num_links; output_link++)
          if (env.sb.entry_pairs[source][output_link] == 0)
            env.fail($sformatf("no entry from %0d reached FI %0d", source, output_link));
      if (env.sb.entry_drops == 0) env.fail("no unrouted entry was dropped");
      env.finish();
    endtask

    // Cells that fail the header check, bad CRCs, and a bad table command
    task header_drops();
      bit error;
      env.start();
      env.route_write(1, 1'b0, 1);
      env.route_write(2, 1'b1, 63);
      env.unroutable_dest = '{1, 2};
      env.run(REACH_SETTLE);
      env.check_reach("routes changed");
      env.pattern = PATTERN_RANDOM;
      env.load_permille = 700;
      env.bad_permille = 80;
      env.crc_permille = 3;
      env.traffic(1'b1);
      env.entries_on = 1'b1;
      env.entry_permille = 500;
      env.entry_unrouted_permille = 200;
      for (int k = 0; k < 4; k++) begin
        int link;
        env.run(window / 4);
        link = env.rng.range(0, env.num_links - 1);
        env.fi[link].bad_controls += 2;
        env.bad_controls_sent += 2;
      end
      env.apb.table_command(7, 0, 1'b1, 32'h1, 32'h0, error);
      if (!error) env.fail("a command to table 7 did not set TBL_STATUS.ERROR");
      env.table_error_expected = 1'b1;
      env.drain("header drops");
      env.route_write(1, 1'b1, 1);
      env.route_write(2, 1'b1, 2);
      env.run(REACH_SETTLE);
      env.check_reach("routes restored");
      $display("[%0d] %0d bad cells and %0d bad control beats sent", env.now(), env.bad_cells_sent,
               env.bad_controls_sent);
      if (env.sb.header_drops == 0) env.fail("no cell failed the header check");
      env.finish();
    endtask

    // One link down and up again while every other link is loaded
    task link_down();
      int victim;
      longint wait_start;
      env.start();
      env.pattern = PATTERN_ROTATE;
      env.sb.idle_check = 1'b1;
      env.traffic(1'b1);
      env.run(1000);
      victim = env.num_links - 2;

      // The victim stops sending cells first, so that no cell is cut
      env.traffic_on[victim] = 1'b0;
      wait_start = env.now();
      while (!env.fi[victim].idle() && env.now() - wait_start < 200) env.run(1);
      env.run(20);
      $display("[%0d] link %0d down", env.now(), victim);
      env.link_down(victim, 900);
      env.run(8);
      env.sb.down_certain[victim] = 1'b1;
      env.run(REACH_SETTLE);
      env.check_reach("link down");
      wait_start = env.now();
      while (env.up_lane[victim].lock_low_until > env.ctrl.cycle) env.run(1);
      env.sb.down_certain[victim] = 1'b0;
      $display("[%0d] link %0d lock back", env.now(), victim);
      env.wait_all_up("recovery", 3000);
      env.run(40);
      env.sb.out_up[victim] = 1'b1;
      env.sb.lossy_until[victim] = env.now() + 40;
      env.traffic_on[victim] = 1'b1;
      env.run(REACH_SETTLE);
      env.check_reach("link back");
      measure_rate("after recovery", window / 2, 900);
      env.drain("link down");
      if (env.sb.not_up_drops == 0) env.fail("no cell was dropped for the link that was down");
      env.finish();
    endtask

    // Multicast to groups of one, two and every FI, mixed with unicast
    task mcast();
      logic [63:0] all;
      int refused;
      int started;
      int turns;
      longint wait_start;
      env.start();
      all = (64'd1 << env.num_links) - 1;
      env.group_write(10, 64'd1 << 1);
      env.group_write(20, (64'd1 << 0) | (64'd1 << (env.num_links - 1)));
      env.group_write(77, (64'd1 << 2) | (64'd1 << 3));
      env.group_write(4095, all);
      env.mcast_groups = '{10, 20, 77, 4095};
      env.run(REACH_SETTLE);
      env.pattern = PATTERN_ROTATE;
      env.load_permille = 400;
      env.traffic(1'b1);
      env.mcast_permille = env.num_links > 8 ? 12 : 30;
      env.check_class_counters = 1'b1;
      for (int link = 0; link < env.num_links; link++) begin
        env.mcast_on[link] = 1'b1;
        env.sb.refusal_allowed[link] = 1'b1;
      end
      env.run(2 * window);

      // Links hold windows in turn, as many at a time as the cap holds
      turns = env.allow_wait(env.pe_cells / 4);
      wait_start = env.now();
      do begin
        started = 0;
        for (int link = 0; link < env.num_links; link++)
          if (env.fi[link].mcast_cells_started > 0) started++;
        if (started < env.num_links) env.run(100);
      end while (started < env.num_links && env.now() - wait_start < turns);
      $display("[%0d] %0d of %0d FIs started multicast", env.now(), started, env.num_links);
      env.drain("multicast", turns);
      for (int link = 0; link < env.num_links; link++) begin
        if (env.fi[link].mcast_cells_started == 0)
          env.fail($sformatf(
                   "FI %0d started no multicast cell, its ALLOW total is %0d",
                   link,
                   env.fi[link].allow_total
                   ));
      end
      env.sb.settle();
      refused = 0;
      for (int link = 0; link < env.num_links; link++)
        for (int c = 0; c < CLASSES; c++) refused += env.sb.copies_refused[link][c];
      $display("[%0d] %0d segments sent, %0d copies made, %0d cells of copies refused", env.now(),
               env.mcast_segments_sent, env.sb.copies_made, refused);
      if (env.sb.mcast_delivered == 0 || refused * 10 > env.sb.mcast_delivered)
        env.fail($sformatf(
                 "%0d multicast cells delivered and %0d refused", env.sb.mcast_delivered, refused));
      env.finish();
    endtask

    // A segment sent without allowance is dropped whole. A cap of 8 acts as
    // one window, so while FI 1 holds it FI 0 has none.
    task mcast_no_allow();
      logic [63:0] all;
      longint wait_start;
      env.start();
      all = (64'd1 << env.num_links) - 1;
      env.apb.write(REG_MCAST_CAP, 8);
      env.group_write(30, all);
      env.group_write(31, (64'd1 << 0) | (64'd1 << 2));
      env.run(REACH_SETTLE);
      env.pattern = PATTERN_ROTATE;
      env.load_permille = 500;
      env.traffic(1'b1);
      env.mcast_groups = '{31};
      env.mcast_max_len = 4;
      env.mcast_permille = 100;
      env.mcast_on[1] = 1'b1;
      env.wait_allowance(1, env.allow_wait(8));
      if (env.fi[0].allowance_left() != 0)
        env.fail($sformatf(
                 "FI 0 holds %0d cells of allowance while FI 1 holds the only window",
                 env.fi[0].allowance_left()
                 ));
      $display("[%0d] FI 0 sends a %0d-cell segment with no allowance", env.now(), MCAST_WINDOW);
      env.forced_segment(0, 30, 2, MCAST_WINDOW);
      wait_start = env.now();
      while (env.fi[0].mcast_q.size() > 0 && env.now() - wait_start < 4000) env.run(1);
      env.run(window);
      if (env.fi[1].mcast_cells_started == 0)
        env.fail($sformatf(
                 "FI 1 started no multicast cell, its ALLOW total is %0d", env.fi[1].allow_total));
      env.drain("no allowance");
      env.sb.settle();
      env.finish();
    endtask

    // Pause from a destination FI at a segment boundary, unicast unpaused
    task mcast_pause();
      int paused;
      int pause_class;
      longint wait_start;
      env.start();
      paused = 1;
      pause_class = 2;
      env.group_write(40, (64'd1 << 1) | (64'd1 << 2));
      env.run(REACH_SETTLE);
      // Unicast and multicast together stay under the rate of output 2,
      // the member that is never paused, so nothing is refused there
      env.pattern = PATTERN_ROTATE;
      env.load_permille = 400;
      env.class_lo = pause_class;
      env.class_hi = pause_class;
      env.sb.idle_check = 1'b1;
      env.traffic(1'b1);
      env.mcast_groups = '{40};
      env.mcast_class_lo = pause_class;
      env.mcast_class_hi = pause_class;
      env.mcast_max_len = 16;
      env.mcast_permille = 50;
      env.mcast_on[0] = 1'b1;
      env.sb.refusal_allowed[paused] = 1'b1;
      env.check_class_counters = 1'b1;
      env.wait_allowance(0, env.allow_wait(env.pe_cells / 4));
      env.run(window / 2);

      // Pause while a segment is open on the paused output. The next window
      // of FI 0 may come only after the other links have had theirs.
      wait_start = env.now();
      while (env.sb.out_open_segment[paused] < 0 &&
             env.now() - wait_start < env.allow_wait(env.pe_cells / 4))
        env.run(1);
      if (env.sb.out_open_segment[paused] < 0)
        env.fail("no multicast segment was seen open on the output to pause");
      $display("[%0d] FI %0d pauses class %0d inside segment %0d", env.now(), paused, pause_class,
               env.sb.out_open_segment[paused]);
      env.fi[paused].pause = 8'(1 << pause_class);
      env.run(600);
      if (env.sb.out_open_segment[paused] >= 0)
        env.fail($sformatf(
                 "segment %0d still open on output %0d 600 cycles after the pause",
                 env.sb.out_open_segment[paused],
                 paused
                 ));
      measure_unicast(paused, pause_class, window);
      if (env.sb.mcast_q[paused][0][pause_class].size() == 0)
        env.fail("nothing was held by the pause");
      env.fi[paused].pause = '0;
      $display("[%0d] FI %0d resumes", env.now(), paused);
      env.run(window / 2);
      env.drain("pause", env.allow_wait(env.pe_cells / 4));
      env.sb.settle();
      env.finish();
    endtask

    // Unicast of a paused class keeps its output busy
    task measure_unicast(int link, int traffic_class, int cycles);
      longint count_before;
      count_before = env.sb.out_cells[link][traffic_class];
      env.run(cycles);
      if (env.sb.out_cells[link][traffic_class] - count_before == 0)
        env.fail($sformatf("output %0d sent no class %0d cell while paused", link, traffic_class));
    endtask

    // Cells held for an output and class, and in the whole buffer, at a
    // cycle, counted from beat 0 in to beat 0 out of every delivered cell
    function void held_at(longint at, int output_link, int traffic_class, output int queue,
                          output int buffer);
      queue  = 0;
      buffer = 0;
      foreach (env.sb.delivered_log[k]) begin
        ats_pe_cell item;
        item = env.sb.delivered_log[k];
        if (item.arrival > at || item.departure <= at) continue;
        buffer++;
        if (item.traffic_class == traffic_class && item.dest == output_link) queue++;
      end
    endfunction

    // Dynamic thresholds: every input but one floods output 0 in classes 3
    // and 4, whose ALPHA shifts are 1 and 3, and the other input sends to
    // output 1, which must refuse nothing
    task thresholds();
      env.check_class_counters = 1'b1;
      env.start();
      threshold_phase("thresholds");
      env.finish();
    endtask

    // Dynamic thresholds: every input but one floods output 0 in classes 3
    // and 4, whose ALPHA shifts are 1 and 3, and the other input sends to
    // output 1, which must refuse nothing. Starts and ends with empty queues.
    task threshold_phase(string when);
      int cells;
      int shift[CLASSES];
      int slack;
      longint from;
      longint to_cycle;
      int refused_before[CLASSES];
      cells = env.pe_cells;
      for (int c = 0; c < CLASSES; c++) begin
        shift[c] = 1;
        refused_before[c] = env.sb.copies_refused[0][c];
      end
      shift[4] = 3;
      env.apb.write(REG_ALPHA, 32'h0024_9249 & ~(32'h7 << 12) | (32'h3 << 12));
      env.sb.refusal_allowed[0] = 1'b1;
      env.sb.log_deliveries = 1'b1;
      env.sb.delivered_log.delete();
      env.sb.refused_log.delete();
      env.pattern = PATTERN_RANDOM;
      env.load_permille = 1000;
      env.class_lo = 3;
      env.class_hi = 4;
      for (int link = 0; link < env.num_links; link++) env.fixed_dest[link] = link == 0 ? 1 : 0;
      env.traffic(1'b1);
      env.run(1000);
      from = env.now();
      env.run(window);
      to_cycle = env.now();
      env.drain(when);
      env.sb.settle();
      for (int link = 0; link < env.num_links; link++) env.fixed_dest[link] = -1;
      env.sb.refusal_allowed[0] = 1'b0;
      env.sb.log_deliveries = 1'b0;
      env.apb.write(REG_ALPHA, 32'h0024_9249);
      $display("[%0d] %s: output 0 refused %0d class 3 and %0d class 4 cells, delivered %0d in all",
               env.now(), when, env.sb.copies_refused[0][3] - refused_before[3],
               env.sb.copies_refused[0][4] - refused_before[4], env.sb.delivered_log.size());
      if (env.sb.copies_refused[0][3] == refused_before[3] ||
          env.sb.copies_refused[0][4] == refused_before[4])
        env.fail($sformatf("%s: output 0 refused no cell in class 3 or class 4", when));

      // No queue above its threshold, and none refused well below it. The
      // slack covers the cycles between beat 0 and the row write or read.
      slack = 8 + env.num_links;
      for (longint at = from; at < to_cycle; at += 16) begin
        for (int c = 3; c <= 4; c++) begin
          int queue;
          int buffer;
          held_at(at, 0, c, queue, buffer);
          if (queue > ((cells - buffer) >> shift[c]) + slack)
            env.fail($sformatf(
                     "%s: cycle %0d: output 0 class %0d holds %0d with %0d rows free",
                     when,
                     at,
                     c,
                     queue,
                     cells - buffer
                     ));
        end
      end
      foreach (env.sb.refused_log[k]) begin
        ats_pe_cell item;
        int queue;
        int buffer;
        item = env.sb.refused_log[k];
        if (item.arrival < from || item.arrival >= to_cycle) continue;
        held_at(item.arrival, 0, item.traffic_class, queue, buffer);
        if (queue + slack < ((cells - buffer) >> shift[item.traffic_class]))
          env.fail($sformatf(
                   "%s: %s refused with %0d held and %0d rows free",
                   when,
                   item.describe(),
                   queue,
                   cells - buffer
                   ));
      end
    endtask

    // The multicast pool must be whole: with MCAST_CAP set to the sum of
    // what the FIs want, every FI must be granted all of it while no cell is
    // held. Then, with the cap above the buffer, the FIs want every row of
    // the buffer between them, which a leaked row would leave short.
    task mcast_pool_phase(string when);
      mcast_grant_phase($sformatf("%s, cap", when), env.num_links > 8 ? 20 : 50, 0);
      mcast_grant_phase($sformatf("%s, rows", when), env.pe_cells / env.num_links,
                        2 * env.pe_cells);
    endtask

    // Every FI wants one segment of a length, the FIs hold their segments
    // back until every grant is seen, and the copies are then drained
    task mcast_grant_phase(string when, int want, int cap);
      int short_links;
      longint start;
      if (cap == 0) cap = want * env.num_links;
      env.apb.write(REG_MCAST_CAP, cap);
      for (int link = 0; link < env.num_links; link++) begin
        env.fi[link].mcast_hold = 1'b1;
        env.make_segment(link, want);
      end
      start = env.now();
      do begin
        short_links = 0;
        env.run(8);
        for (int link = 0; link < env.num_links; link++)
          if (env.fi[link].allowance_left() != want) short_links++;
      end while (short_links > 0 && env.now() - start < 4000);
      for (int link = 0; link < env.num_links; link++)
        if (env.fi[link].allowance_left() != want)
          env.fail($sformatf(
                   "%s: FI %0d holds %0d cells of allowance, expected %0d of a cap of %0d",
                   when,
                   link,
                   env.fi[link].allowance_left(),
                   want,
                   cap
                   ));
      $display("[%0d] %s: %0d links granted %0d cells each of a cap of %0d after %0d cycles",
               env.now(), when, env.num_links - short_links, want, cap, env.now() - start);

      // Copies that meet a full multicast queue may be refused here
      for (int link = 0; link < env.num_links; link++) begin
        env.fi[link].mcast_hold = 1'b0;
        env.sb.refusal_allowed[link] = 1'b1;
      end

      // The outputs stay silent while the segments arrive, so let every
      // segment close before the drain looks for silence
      start = env.now();
      while (!(env.all_idle() && !env.sb.segment_arriving()) && env.now() - start < 4000)
        env.run(8);
      env.run(100);
      env.drain(when, env.allow_wait(cap));
      env.sb.settle();
      for (int link = 0; link < env.num_links; link++) env.sb.refusal_allowed[link] = 1'b0;
      env.apb.write(REG_MCAST_CAP, 32'(env.pe_cells * 5 / 16 - env.num_links - 16));
    endtask

    // Every counter after a run with every kind of event the PE counts
    task counters();
      int victim;
      env.check_class_counters = 1'b1;
      env.start();
      env.route_write(1, 1'b0, 1);
      env.unroutable_dest = '{1};
      env.pattern = PATTERN_RANDOM;
      env.load_permille = 800;
      env.bad_permille = 30;
      env.crc_permille = 2;
      env.traffic(1'b1);
      env.entries_on = 1'b1;
      env.entry_permille = 400;
      env.entry_unrouted_permille = 100;
      env.run(window);
      env.fi[0].bad_controls += 3;
      env.bad_controls_sent += 3;
      env.entries_on = 1'b0;
      victim = env.num_links - 1;
      env.traffic_on[victim] = 1'b0;
      env.run(200);
      env.link_down(victim, 400);
      env.run(8);
      env.sb.down_certain[victim] = 1'b1;
      while (env.up_lane[victim].lock_low_until > env.ctrl.cycle) env.run(1);
      env.sb.down_certain[victim] = 1'b0;
      env.wait_all_up("recovery", 3000);
      env.run(40);
      env.sb.out_up[victim] = 1'b1;
      env.sb.lossy_until[victim] = env.now() + 40;
      env.traffic_on[victim] = 1'b1;
      env.run(window);
      env.drain("counters");
      env.finish();
    endtask

    // Unicast at 60% load in classes 0 to 5 to random outputs beside
    // multicast in class 2 at the cap, starting from empty queues. Every
    // unicast cell is delivered or refused, and a refusal is judged against
    // the lowest threshold its queue can have had: the free rows are at
    // least the rows that no unicast cell held less the multicast cap.
    task heavy_mixed_phase(string when, int cycles);
      int shift;
      int slack;
      int cap;
      int checked;
      longint from;
      longint to_cycle;
      env.sb.settle();
      snapshot_refused();
      for (int link = 0; link < env.num_links; link++) begin
        env.sb.refusal_allowed[link] = 1'b1;
        env.fixed_dest[link] = -1;
        env.mcast_on[link] = 1'b1;
      end
      env.sb.log_deliveries = 1'b1;
      env.sb.delivered_log.delete();
      env.sb.refused_log.delete();
      env.pattern = PATTERN_RANDOM;
      env.unicast_dest.delete();
      env.load_permille = 600;
      env.class_lo = 0;
      env.class_hi = 5;
      env.mcast_groups = '{80};
      env.mcast_class_lo = 2;
      env.mcast_class_hi = 2;
      env.mcast_max_len = 40;
      env.mcast_permille = 300;
      from = env.now();
      env.traffic(1'b1);
      env.run(cycles);
      to_cycle = env.now();
      env.drain(when, env.allow_wait(env.pe_cells / 4));
      env.sb.settle();
      check_refused_since(when);
      for (int link = 0; link < env.num_links; link++) env.sb.refusal_allowed[link] = 1'b0;
      env.sb.log_deliveries = 1'b0;

      shift = 1;
      slack = 8 + env.num_links;
      cap = env.pe_cells * 5 / 16 - env.num_links - 16;
      if (cap < MCAST_WINDOW) cap = MCAST_WINDOW;
      checked = 0;
      foreach (env.sb.refused_log[k]) begin
        ats_pe_cell item;
        int queue;
        int buffer;
        item = env.sb.refused_log[k];
        if (item.arrival < from || item.arrival >= to_cycle) continue;
        held_at(item.arrival, item.dest, item.traffic_class, queue, buffer);
        checked++;
        if (queue + slack < ((env.pe_cells - buffer - cap) >> shift))
          env.fail($sformatf(
                   "%s: %s refused with %0d held in its queue and %0d unicast cells in the buffer",
                   when,
                   item.describe(),
                   queue,
                   buffer
                   ));
      end
      $display("[%0d] %s: %0d unicast refusals judged against their thresholds", env.now(), when,
               checked);
    endtask

    // Weighted round robin: every input but input 0 floods output 0 in
    // classes 0 to 5 with weights 1, 2, 3, 4, 1 and 2, so that every class
    // stays backlogged. Each class must take its share of the cells sent,
    // within one round of the weights and the cells at the window's edges.
    task wrr_phase(string when);
      int weight[6];
      int weight_sum;
      longint start_count[6];
      longint total;
      weight = '{1, 2, 3, 4, 1, 2};
      weight_sum = 0;
      for (int c = 0; c < 6; c++) begin
        env.apb.write(REG_OUT_WEIGHT0 + 16'(4 * c), weight[c]);
        weight_sum += weight[c];
      end
      env.sb.refusal_allowed[0] = 1'b1;
      env.pattern = PATTERN_RANDOM;
      env.load_permille = 1000;
      env.class_lo = 0;
      env.class_hi = 5;
      for (int link = 0; link < env.num_links; link++) env.fixed_dest[link] = link == 0 ? 1 : 0;
      env.traffic(1'b1);
      env.run(1000);
      total = 0;
      for (int c = 0; c < 6; c++) start_count[c] = env.sb.out_cells[0][c];
      env.run(window);
      for (int c = 0; c < 6; c++) total += env.sb.out_cells[0][c] - start_count[c];
      for (int c = 0; c < 6; c++) begin
        longint sent;
        real share;
        sent  = env.sb.out_cells[0][c] - start_count[c];
        share = real'(total) * real'(weight[c]) / real'(weight_sum);
        $display("[%0d] %s: class %0d sent %0d of %0d cells, share %0.1f", env.now(), when, c,
                 sent, total, share);
        if (real'(sent) < share - real'(weight_sum + 4) || real'(sent) > share + real'(weight_sum + 4))
          env.fail($sformatf(
                   "%s: output 0 sent %0d class %0d cells of %0d, its weight gives %0.1f",
                   when,
                   sent,
                   c,
                   total,
                   share
                   ));
      end
      env.drain(when);
      env.sb.settle();
      for (int link = 0; link < env.num_links; link++) env.fixed_dest[link] = -1;
      env.sb.refusal_allowed[0] = 1'b0;
      for (int c = 0; c < 6; c++) env.apb.write(REG_OUT_WEIGHT0 + 16'(4 * c), 1);
    endtask

    // With +pauses, every 250 cycles one FI changes which of the multicast
    // classes 2 and 3 it pauses, so that copies wait on their outputs
    task flood_with_pauses(int cycles);
      if (!$test$plusargs("pauses")) begin
        env.run(cycles);
        return;
      end
      for (int done = 0; done < cycles; done += 250) begin
        env.fi[env.rng.range(0, env.num_links - 1)].pause = 8'(env.rng.range(0, 3) << 2);
        env.run(250);
      end
    endtask

    // OUT_REFUSED of every output and class at a point, as the PE reads it
    // and as the model has it, with the cells the model may have lost there
    longint refused_read[TB_LINKS][CLASSES];
    int refused_model[TB_LINKS][CLASSES];
    int refused_maybe[TB_LINKS][CLASSES];

    task snapshot_refused();
      for (int link = 0; link < env.num_links; link++)
      for (int c = 0; c < CLASSES; c++) begin
        env.read_count(COUNT_OUT_REFUSED + 16'(64 * link + 8 * c), refused_read[link][c]);
        refused_model[link][c] = env.sb.copies_refused[link][c];
        refused_maybe[link][c] = env.sb.refused_maybe[link][c];
      end
    endtask

    // Refusals since the snapshot must match the model's, which counts a
    // unicast cell or copy that never left as refused
    task check_refused_since(string when);
      longint total;
      total = 0;
      for (int link = 0; link < env.num_links; link++)
      for (int c = 0; c < CLASSES; c++) begin
        longint value;
        longint low;
        longint high;
        env.read_count(COUNT_OUT_REFUSED + 16'(64 * link + 8 * c), value);
        value -= refused_read[link][c];
        low = env.sb.copies_refused[link][c] - refused_model[link][c];
        high = low + env.sb.refused_maybe[link][c] - refused_maybe[link][c];
        total += value;
        if (value < low || value > high)
          env.fail($sformatf(
                   "%s: OUT_REFUSED of output %0d class %0d rose by %0d, expected %0d to %0d",
                   when,
                   link,
                   c,
                   value,
                   low,
                   high
                   ));
      end
      $display("[%0d] %s: %0d cells refused", env.now(), when, total);
    endtask

    // Judge the idle rule over the phase slots checked so far
    function void judge_idle_rule(string when);
      $display("[%0d] %s: %0d phase slots checked on %0d outputs, %0d with a cell started",
               env.now(), when, env.sb.phase_slots_checked, env.num_links, env.sb.phase_slots_sent);
      $display("[%0d] %s: oldest cell held at a phase slot: %0d cycles", env.now(), when,
               env.sb.oldest_at_phase);
      if (env.sb.phase_slots_checked == 0) env.fail($sformatf("%s: no phase slot was checked", when));
      if (env.sb.phase_slots_missed > 0)
        env.fail($sformatf(
                 "%s: %0d phase slots broke the idle rule, the worst on output %0d in phase slot %0d at cycle %0d, holding a cell %0d cycles old",
                 when,
                 env.sb.phase_slots_missed,
                 env.sb.worst_output,
                 env.sb.worst_slot,
                 env.sb.worst_cycle,
                 env.sb.worst_age
                 ));
      else $display("[%0d] %s: no phase slot broke the idle rule", env.now(), when);
    endfunction

    function void shuffle_permutation();
      for (int link = 0; link < env.num_links; link++) env.permutation[link] = link;
      for (int link = env.num_links - 1; link > 0; link--) begin
        int other;
        int keep;
        other = env.rng.range(0, link);
        keep = env.permutation[link];
        env.permutation[link] = env.permutation[other];
        env.permutation[other] = keep;
      end
    endfunction

    // A random permutation at the full link rate from empty queues, with
    // the idle rule judged in every phase slot, then drained
    task permutation_phase(string when, int cycles);
      string order;
      int empty_before[TB_LINKS];
      shuffle_permutation();
      order = "";
      for (int link = 0; link < env.num_links; link++)
        order = {order, $sformatf(" %0d", env.permutation[link])};
      $display("[%0d] %s: outputs of inputs 0 to %0d:%s", env.now(), when, env.num_links - 1,
               order);
      env.pattern = PATTERN_PERMUTATION;
      env.load_permille = 1000;
      env.class_lo = 0;
      env.class_hi = CLASSES - 1;
      for (int link = 0; link < env.num_links; link++) begin
        env.fixed_dest[link] = -1;
        empty_before[link] = env.fi[link].phase_slots_empty;
      end
      env.sb.phase_check = 1'b1;
      env.traffic(1'b1);
      env.run(cycles);
      env.sb.phase_check = 1'b0;
      for (int link = 0; link < env.num_links; link++)
        if (env.fi[link].phase_slots_empty != empty_before[link])
          env.fail($sformatf(
                   "%s: FI %0d left %0d phase slots without a cell",
                   when,
                   link,
                   env.fi[link].phase_slots_empty - empty_before[link]
                   ));
      env.drain(when);
      judge_idle_rule(when);
    endtask

    // Cells the model expects on an output: unicast per class, multicast
    // copies not yet sent, and the classes that hold either
    function void held_for(int output_link, output int unicast, output int copies,
                           output int classes);
      unicast = 0;
      copies  = 0;
      classes = 0;
      for (int c = 0; c < CLASSES; c++) begin
        bit any;
        any = 1'b0;
        for (int source = 0; source < env.num_links; source++) begin
          for (int k = 0; k < env.sb.unicast_q[output_link][source][c].size(); k++) begin
            unicast++;
            any = 1'b1;
          end
          for (int k = 0; k < env.sb.mcast_q[output_link][source][c].size(); k++) begin
            copies++;
            any = 1'b1;
          end
        end
        if (any) classes++;
      end
    endfunction

    // Stop the inputs of some links at a cell and segment boundary and set
    // their queued segments aside, so that no cell or segment is cut when
    // the links go down. A segment already started is sent to its end.
    task quiet_inputs(logic [63:0] links, ref ats_pe_cell held[TB_LINKS][$]);
      longint start;
      logic [63:0] waiting;
      waiting = links;
      for (int link = 0; link < env.num_links; link++) begin
        if (!links[link]) continue;
        env.traffic_on[link] = 1'b0;
        env.mcast_on[link] = 1'b0;
      end
      start = env.now();
      while (waiting != 0 && env.now() - start < 4000) begin
        for (int link = 0; link < env.num_links; link++) begin
          ats_pe_fi_model model;
          model = env.fi[link];
          if (!waiting[link]) continue;
          if (model.tx_cell != null || model.unicast_q.size() > 0) continue;
          if (model.mcast_q.size() > 0 && !model.mcast_q[0].seg_start) continue;
          held[link] = model.mcast_q;
          model.mcast_q.delete();
          waiting[link] = 1'b0;
        end
        if (waiting != 0) env.run(1);
      end
      if (waiting != 0) env.fail($sformatf("inputs %h not quiet after 4000 cycles", waiting));

      // Let the last beats clear the lanes
      env.run(20);
    endtask

    // Take links down together for a time, bring them back UP and give
    // their FIs back the segments set aside
    task flap(logic [63:0] links, int down_cycles, bit resume);
      ats_pe_cell held[TB_LINKS][$];
      bit saved_traffic[TB_LINKS];
      bit saved_mcast[TB_LINKS];
      bit waiting;
      for (int link = 0; link < env.num_links; link++) begin
        saved_traffic[link] = env.traffic_on[link];
        saved_mcast[link] = env.mcast_on[link];
      end
      quiet_inputs(links, held);
      $display("[%0d] links %h down for %0d cycles", env.now(), links, down_cycles);
      for (int link = 0; link < env.num_links; link++)
        if (links[link]) env.link_down(link, down_cycles);
      env.run(8);
      for (int link = 0; link < env.num_links; link++)
        if (links[link]) env.sb.down_certain[link] = 1'b1;
      do begin
        waiting = 1'b0;
        for (int link = 0; link < env.num_links; link++)
          if (links[link] && env.up_lane[link].lock_low_until > env.ctrl.cycle) waiting = 1'b1;
        if (waiting) env.run(1);
      end while (waiting);

      // A copy cut by the outage is never resumed, so the next multicast
      // cell on the output must start a segment
      for (int link = 0; link < env.num_links; link++) begin
        if (!links[link]) continue;
        env.sb.down_certain[link] = 1'b0;
        env.sb.out_open_segment[link] = -1;
      end
      $display("[%0d] links %h lock back", env.now(), links);
      env.wait_all_up("recovery", 3000);
      env.run(40);
      for (int link = 0; link < env.num_links; link++) begin
        if (!links[link]) continue;
        env.sb.out_up[link] = 1'b1;
        env.sb.lossy_until[link] = env.now() + 40;
        for (int k = 0; k < held[link].size(); k++) env.fi[link].add_mcast(held[link][k]);
        if (resume) begin
          env.traffic_on[link] = saved_traffic[link];
          env.mcast_on[link] = saved_mcast[link];
        end
      end
    endtask

    // Every link goes down at once while outputs 0 and 1 are flooded with
    // unicast of six classes and multicast holds the pool at its cap, and
    // comes back. Afterwards the idle rule must hold for a permutation and
    // unicast and multicast must be delivered exactly.
    task plane_down();
      logic [63:0] all;
      int unicast;
      int copies;
      int classes;
      int started_before[TB_LINKS];
      int down_cycles;
      int outages;
      if (!$value$plusargs("down_cycles=%d", down_cycles)) down_cycles = 1500;
      if (!$value$plusargs("outages=%d", outages)) outages = 2;
      env.check_class_counters = 1'b1;
      env.start();
      all = (64'd1 << env.num_links) - 1;
      env.group_write(80, all);
      env.group_write(81, 64'h3);
      env.group_write(82, (64'd1 << 1) | (64'd1 << (env.num_links - 1)));
      env.run(REACH_SETTLE);

      // Flood outputs 0 and 1 and fill the multicast pool
      env.pattern = PATTERN_RANDOM;
      env.unicast_dest = '{0, 1};
      env.load_permille = 1000;
      env.class_lo = 0;
      env.class_hi = 5;
      env.mcast_groups = '{80, 81, 82};
      env.mcast_class_lo = 2;
      env.mcast_class_hi = 3;
      env.mcast_max_len = 40;
      env.mcast_permille = 300;
      for (int link = 0; link < env.num_links; link++) begin
        env.mcast_on[link] = 1'b1;
        env.sb.refusal_allowed[link] = 1'b1;
      end
      env.traffic(1'b1);

      // Take every link down with the queues loaded, and resume the flood
      // once the links are back
      for (int k = 0; k < outages; k++) begin
        flood_with_pauses(window);
        held_for(0, unicast, copies, classes);
        $display("[%0d] output 0 holds %0d unicast cells and %0d multicast cells in %0d classes",
                 env.now(), unicast, copies, classes);
        if (unicast < 16 || classes < 3)
          env.fail($sformatf(
                   "the flood left %0d unicast cells in %0d classes on output 0", unicast, classes));
        flap(all, down_cycles, 1'b0);

        // Judge what the outage left, so that the refusals after it are
        // counted apart from the cells it discarded
        env.sb.settle();
        snapshot_refused();
        env.traffic(1'b1);
        for (int link = 0; link < env.num_links; link++) env.mcast_on[link] = 1'b1;
      end
      env.run(REACH_SETTLE);
      env.check_reach("plane back");
      flood_with_pauses(window);
      for (int link = 0; link < env.num_links; link++) env.fi[link].pause = '0;
      env.drain("after the outage", env.allow_wait(env.pe_cells / 4));
      env.sb.settle();
      check_refused_since("flood after the last outage");

      // Allow refusals from here on only in the phases that count them
      for (int link = 0; link < env.num_links; link++) env.sb.refusal_allowed[link] = 1'b0;
      env.unicast_dest.delete();
      heavy_mixed_phase("unicast beside multicast after the outage", 2 * window);
      mcast_pool_phase("pool after the outage");
      threshold_phase("thresholds after the outage");
      wrr_phase("class shares after the outage");
      permutation_phase("permutation after the outage", window);

      // Unicast and multicast below the rate of every output
      env.pattern = PATTERN_RANDOM;
      env.load_permille = 450;
      env.class_lo = 0;
      env.class_hi = CLASSES - 1;
      env.mcast_class_lo = 0;
      env.mcast_class_hi = CLASSES - 1;
      env.mcast_max_len = 8;
      env.mcast_permille = env.num_links > 8 ? 4 : 20;
      // Queue one segment on every FI, so that every link must be granted
      for (int link = 0; link < env.num_links; link++) begin
        started_before[link] = env.fi[link].mcast_cells_started;
        env.make_segment(link);
        env.mcast_on[link] = 1'b1;
      end
      env.traffic(1'b1);
      env.run(2 * window);
      env.drain("mixed after the outage", env.allow_wait(env.pe_cells / 4));
      for (int link = 0; link < env.num_links; link++)
        if (env.fi[link].mcast_cells_started == started_before[link])
          env.fail($sformatf("FI %0d started no multicast cell after the outage", link));
      env.sb.settle();
      env.finish();
    endtask

    // Random outputs go down and come back, each just after every other
    // input has flooded it with unicast and multicast, under mixed traffic
    // that no output refuses. Each output must deliver exactly everything
    // sent after it is back, and the idle rule must hold at the end.
    task output_flaps();
      logic [63:0] all;
      int flaps;
      int with_copies;
      int background_permille;
      int down_min;
      int down_max;
      if (!$value$plusargs("flaps=%d", flaps)) flaps = 6;
      if (!$value$plusargs("down_min=%d", down_min)) down_min = 200;
      if (!$value$plusargs("down_max=%d", down_max)) down_max = 1500;
      env.check_class_counters = 1'b1;
      env.start();
      all = (64'd1 << env.num_links) - 1;
      env.group_write(80, all);
      for (int link = 0; link < env.num_links; link++)
        env.group_write(90 + link, 64'd1 << link);
      env.run(REACH_SETTLE);
      background_permille = env.num_links > 8 ? 4 : 20;
      env.pattern = PATTERN_RANDOM;
      env.load_permille = 450;
      env.mcast_groups = '{80};
      env.mcast_max_len = 8;
      env.mcast_permille = background_permille;
      for (int link = 0; link < env.num_links; link++) env.mcast_on[link] = 1'b1;
      env.traffic(1'b1);
      env.run(1000);
      with_copies = 0;
      for (int f = 0; f < flaps; f++) begin
        int victim;
        int unicast;
        int copies;
        int classes;
        victim = env.rng.range(0, env.num_links - 1);

        // Every other input floods the victim
        env.sb.refusal_allowed[victim] = 1'b1;
        for (int link = 0; link < env.num_links; link++)
          env.fixed_dest[link] = link == victim ? -1 : victim;
        env.mcast_groups = '{90 + victim};
        env.mcast_max_len = 16;
        env.mcast_permille = 100;
        env.run(env.num_links > 8 ? 120 : 250);
        held_for(victim, unicast, copies, classes);
        $display("[%0d] flap %0d: output %0d holds %0d unicast cells and %0d multicast cells in %0d classes",
                 env.now(), f, victim, unicast, copies, classes);
        if (unicast < 8 || classes < 3)
          env.fail($sformatf(
                   "flap %0d: the flood left %0d unicast cells in %0d classes on output %0d",
                   f,
                   unicast,
                   classes,
                   victim
                   ));
        if (copies > 0) with_copies++;
        env.mcast_groups = '{80};
        env.mcast_max_len = 8;
        env.mcast_permille = background_permille;
        flap(64'd1 << victim, env.rng.range(down_min, down_max), 1'b1);
        for (int link = 0; link < env.num_links; link++) env.fixed_dest[link] = -1;
        env.sb.refusal_allowed[victim] = 1'b0;
        env.run(env.rng.range(500, 1500));
      end
      if (with_copies == 0) env.fail("no flap found a multicast copy queued on its output");
      env.run(REACH_SETTLE);
      env.check_reach("after the flaps");
      env.drain("flaps", env.allow_wait(env.pe_cells / 4));
      env.sb.settle();
      heavy_mixed_phase("unicast beside multicast after the flaps", 2 * window);
      mcast_pool_phase("pool after the flaps");
      threshold_phase("thresholds after the flaps");
      wrr_phase("class shares after the flaps");
      permutation_phase("permutation after the flaps", window);
      env.finish();
    endtask

    // Wait for every FI model and the scoreboard to fall idle
    local task wait_idle(string when, int limit);
      longint start;
      start = env.now();
      while (env.now() - start < limit && !(env.all_idle() && env.sb.outstanding() == 0))
        env.run(1);
      if (!(env.all_idle() && env.sb.outstanding() == 0))
        env.fail($sformatf("%s: not delivered after %0d cycles", when, limit));
    endtask

    // Print the entry latency of each addressed type, and compare the
    // shortest with the figure expected unless it is negative
    local function void report_entry_latency(string what, int expected, bit ok);
      for (int t = ENTRY_FIRST_ADDRESSED; t < ENTRY_FIRST_ADDRESSED + 4; t++) begin
        if (env.sb.entry_latency_count[t] == 0) begin
          env.fail($sformatf("no latency measured for %ss of type %0d", what, t));
          continue;
        end
        $display("[%0d] %s type %0d latency over %0d entries: shortest %0d, mean %0.2f, longest %0d cycles",
                 env.now(), what, t, env.sb.entry_latency_count[t], env.sb.entry_latency_min[t],
                 real'(env.sb.entry_latency_sum[t]) / real'(env.sb.entry_latency_count[t]),
                 env.sb.entry_latency_max[t]);
        if (ok && expected >= 0 && env.sb.entry_latency_min[t] != expected)
          env.fail($sformatf("shortest latency of %s type %0d is %0d cycles, expected %0d", what, t,
                             env.sb.entry_latency_min[t], expected));
      end
    endfunction

    // Latency at light load, one unicast cell at a time and entries on
    // distinct outputs, over every alignment of the frames. The shortest
    // cell and entry latency must equal the figures given by plusargs.
    task latency();
      int cell_expected;
      int entry_expected;
      int sources;
      int dests;
      int base_offset[TB_LINKS];
      bit ok;
      ok = 1'b1;
      if (!$value$plusargs("cell_latency=%d", cell_expected)) begin
        env.fail("no +cell_latency given");
        ok = 1'b0;
      end
      if (!$value$plusargs("entry_latency=%d", entry_expected)) begin
        env.fail("no +entry_latency given");
        ok = 1'b0;
      end
      env.start();
      env.sb.clear_latency();

      // Step every FI frame back through all 33 offsets, and send one cell
      // at a time from each of the first eight inputs to outputs of eight
      // phases. A step forward could skip a control slot, and the PE link
      // would count the silence.
      sources = env.num_links < 8 ? env.num_links : 8;
      dests = env.num_links < 8 ? env.num_links : 8;
      for (int link = 0; link < env.num_links; link++) base_offset[link] = env.fi[link].frame_offset;
      for (int shift = 0; shift < FRAME; shift++) begin
        for (int link = 0; link < env.num_links; link++)
          env.fi[link].frame_offset = wrap(base_offset[link] - shift, FRAME);
        for (int source = 0; source < sources; source++) begin
          for (int step = 0; step < dests; step++) begin
            ats_pe_cell item;
            int dest;
            dest = (source + step) % env.num_links;
            item = env.unicast_cell(source, dest, step % CLASSES);
            env.fi[source].unicast_q.push_back(item);
            wait_idle($sformatf("cell from %0d to %0d", source, dest), 500);
          end
        end
        if (shift % 8 == 7)
          $display("[%0d] %0d of %0d frame offsets: %0d cells, shortest latency %0d cycles",
                   env.now(), shift + 1, FRAME, env.sb.cell_latency_count,
                   env.sb.cell_latency_min);
      end

      // Judge the cells
      if (env.sb.cell_latency_count == 0) env.fail("no cell latency measured");
      else
        $display("[%0d] cell latency over %0d cells: shortest %0d, mean %0.2f, longest %0d cycles",
                 env.now(), env.sb.cell_latency_count, env.sb.cell_latency_min,
                 real'(env.sb.cell_latency_sum) / real'(env.sb.cell_latency_count),
                 env.sb.cell_latency_max);
      if (ok && env.sb.cell_latency_count > 0 && env.sb.cell_latency_min != cell_expected)
        env.fail($sformatf("shortest cell latency is %0d cycles, expected %0d",
                           env.sb.cell_latency_min, cell_expected));

      // Entries of each addressed type from every input at once, each to an
      // output of its own, sent 37 cycles apart to meet every frame cycle
      for (int round = 0; round < 4 * FRAME; round++) begin
        int entry_type;
        entry_type = ENTRY_FIRST_ADDRESSED + round % 4;
        for (int source = 0; source < env.num_links; source++) begin
          int dest;
          dest = (source + 1 + round / 4) % env.num_links;
          env.fi[source].entry_q.push_back(addressed_entry(
                                           entry_type, dest, source, round % CLASSES, 0,
                                           {2'(round), 32'(env.rng.next())}));
        end
        env.run(37);
      end
      wait_idle("entries", 2000);
      report_entry_latency("entry", entry_expected, ok);

      // Bursts of four entries in one control beat from one input, which
      // the link hands on in consecutive cycles, each to an output of its own
      env.sb.clear_latency();
      for (int round = 0; round < 4 * FRAME; round++) begin
        int source;
        source = round % env.num_links;
        for (int k = 0; k < 4; k++) begin
          env.fi[source].entry_q.push_back(addressed_entry(
                                           ENTRY_FIRST_ADDRESSED + k,
                                           (source + 1 + k) % env.num_links, source, k, 0,
                                           {2'(round), 32'(env.rng.next())}));
        end
        env.run(37);
      end
      wait_idle("entry bursts", 2000);
      report_entry_latency("burst entry", -1, ok);

      env.drain("latency");
      env.finish();
    endtask

    task run_test(string name);
      case (name)
        "unicast_all": unicast_all();
        "permutation": permutation();
        "one_permutation": one_permutation();
        "entries": entries();
        "header_drops": header_drops();
        "link_down": link_down();
        "mcast": mcast();
        "mcast_no_allow": mcast_no_allow();
        "mcast_pause": mcast_pause();
        "thresholds": thresholds();
        "counters": counters();
        "plane_down": plane_down();
        "output_flaps": output_flaps();
        "latency": latency();
        default: begin
          $error("unknown test %s", name);
          $fatal(1, "TEST FAILED");
        end
      endcase
    endtask
  endclass

endpackage
