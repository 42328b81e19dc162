// Fabric tests of session start-up and quiet drops

package ats_fabric_session_tests_pkg;
  import ats_pkg::*;
  import ats_fabric_pkg::*;
  import ats_fabric_bfm_pkg::*;
  import ats_fabric_sb_pkg::*;
  import ats_fabric_env_pkg::*;
  import ats_fabric_tests_pkg::*;
  import ats_fabric_feature_tests_pkg::*;
  import ats_fabric_fault_tests_pkg::*;
  import ats_fabric_cex_tests_pkg::*;
  import ats_fabric_review_tests_pkg::*;

  // Transit bound taken for the four-FI fabric at light load, a few hundred
  // cycles with margin
  localparam int TRANSIT = 500;
  localparam int LINK_FIELD_CRC = 4;

  // Longest settle time at a QUIET_TIME (Sessions in the credit protocol
  // chapter)
  function automatic int settle_longest(int quiet);
    return quiet / 2 + quiet / 16 + 24;
  endfunction

  class ats_fabric_session_tests extends ats_fabric_review_tests;

    function new(ats_fabric_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "session_lost_answer": session_lost_answer();
        "session_late_refresh": session_late_refresh();
        "quiet_drop_crc": quiet_drop_crc();
        default: super.run(name);
      endcase
    endtask

    // -------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------

    // First session entry from src to dst after a cycle, as sent on src's
    // links, and whether it carried ACK
    function void first_session_entry(int src, int dst, longint after, output longint first,
                                      output bit ack);
      first = -1;
      ack = 1'b0;
      for (int plane = 0; plane < env.num_planes; plane++) begin
        ats_fab_lane lane;
        longint sent[$];
        bit acks[$];
        lane = env.up[env.link_index(src, plane)];
        if (!lane.session_cycles.exists(64 * src + dst)) continue;
        sent = lane.session_cycles[64*src+dst];
        acks = lane.session_acks[64*src+dst];
        foreach (sent[i])
        if (sent[i] > after && (first < 0 || sent[i] < first)) begin
          first = sent[i];
          ack = acks[i];
        end
      end
    endfunction

    // Session entries from src to dst sent in a window, as cycles with a
    // plus for ACK
    function string session_log(int src, int dst, longint from, longint to_cycle);
      longint sent[$];
      bit acks[$];
      string text;
      for (int plane = 0; plane < env.num_planes; plane++) begin
        ats_fab_lane lane;
        longint lane_sent[$];
        bit lane_acks[$];
        lane = env.up[env.link_index(src, plane)];
        if (!lane.session_cycles.exists(64 * src + dst)) continue;
        lane_sent = lane.session_cycles[64*src+dst];
        lane_acks = lane.session_acks[64*src+dst];
        foreach (lane_sent[i]) begin
          if (lane_sent[i] < from || lane_sent[i] > to_cycle) continue;
          sent.push_back(lane_sent[i]);
          acks.push_back(lane_acks[i]);
        end
      end
      text = "";
      for (int n = 0; n < sent.size(); n++) begin
        int pick;
        pick = n;
        for (int m = n + 1; m < sent.size(); m++) if (sent[m] < sent[pick]) pick = m;
        if (pick != n) begin
          longint cycle;
          bit ack;
          cycle = sent[n];
          ack = acks[n];
          sent[n] = sent[pick];
          acks[n] = acks[pick];
          sent[pick] = cycle;
          acks[pick] = ack;
        end
        text = {text, $sformatf(" %0d%s", sent[n], acks[n] ? "+" : "")};
      end
      return (text == "") ? " none" : text;
    endfunction

    // Packets of one source port to one destination, from a list
    function void add_packets(ats_fab_list_traffic traffic, ref ats_fab_packet packets[$],
                              input int src, input int port, input int dest, input int count);
      for (int n = 0; n < count; n++) begin
        ats_fab_packet pkt;
        pkt = new(src, port, 0, 1'b0, dest, rng.range(64, 2000));
        traffic.add(pkt);
        packets.push_back(pkt);
      end
    endfunction

    function int count_delivered(ats_fab_packet packets[$]);
      int count;
      count = 0;
      foreach (packets[i]) if (delivered(packets[i])) count++;
      return count;
    endfunction

    // -------------------------------------------------------------------
    // Session start with a peer that has no traffic for the FI. Every chip
    // leaves reset together but FI 1, which leaves it a stagger later, and
    // every FI has the given QUIET_TIME and REFRESH 4,096 from its
    // configuration on. In each session where one side's first session
    // entry has ACK set and the other's has not, the first side answered a
    // SYNC of a peer that then came UP on that answer. The answering FI is
    // given packets for that peer at once, and the peer has none for it.
    // With lose_answers, every session entry with ACK that the peer sends in
    // its settle time is lost, as a PE may drop any entry: the peer comes
    // UP at most a transit after the answer, so the rule acts from the
    // answer for the longest settle time and a transit.
    // -------------------------------------------------------------------
    task session_start(int quiet, int stagger, bit lose_answers);
      ats_fab_list_traffic traffic;
      ats_fab_packet packets[$];
      ats_fab_entry_rule rules[$];
      int late_fi;
      int answerer[$];
      int peer[$];
      longint answered[$];
      bit sorted[int];
      longint released;
      longint late_released;
      longint links_up;
      longint deadline;
      longint done;

      late_fi = 1;
      traffic = new();
      random_hosts(1000, 1000, 0, 1000);

      // Reset every chip, and release FI 1 a stagger after the others
      env.start();
      env.reset_all(8, late_fi);
      released = env.ctrl.cycle;
      for (int i = 0; i < env.num_fi * env.num_planes; i++) env.up[i].plain_mark = released;
      env.cycles(stagger);
      @(negedge env.ctrl.clk);
      env.ctrl.fi_rst_n[late_fi] <= 1'b1;
      @(posedge env.ctrl.clk);
      late_released = env.ctrl.cycle;
      env.note($sformatf("fi%0d leaves reset %0d cycles after the other chips", late_fi,
                         late_released - released));
      env.cycles(3);
      env.configure_all();
      for (int fi = 0; fi < env.num_fi; fi++) begin
        env.fi_apb[fi].write(REG_QUIET_TIME, quiet);
        env.fi_apb[fi].write(REG_REFRESH, REFRESH_RESET);
      end
      env.note($sformatf("QUIET_TIME %0d and REFRESH %0d in every FI", quiet, REFRESH_RESET));
      env.set_traffic(traffic);
      env.wait_hold_down(late_released);
      env.wait_all_up();
      links_up = env.ctrl.cycle;

      // Sort the sessions as they come up. Each FI is in SYNC once its
      // links are UP, refreshes its SYNC within REFRESH and answers at once,
      // so each pair has answered within a refresh and two transits.
      while (env.ctrl.cycle < links_up + REFRESH_RESET + 2 * TRANSIT) begin
        for (int x = 0; x < env.num_fi; x++) begin
          for (int y = x + 1; y < env.num_fi; y++) begin
            longint from_x;
            longint from_y;
            bit x_ack;
            bit y_ack;
            int a;
            int b;
            if (sorted.exists(64 * x + y)) continue;
            first_session_entry(x, y, released, from_x, x_ack);
            first_session_entry(y, x, released, from_y, y_ack);
            if (from_x < 0 || from_y < 0) continue;
            sorted[64*x+y] = 1'b1;
            if (x_ack == y_ack) begin
              env.note($sformatf(
                       "fi%0d and fi%0d opened with session entries at cycles %0d and %0d, both %s ACK",
                       x, y, from_x, from_y, x_ack ? "with" : "without"));
              continue;
            end
            a = x_ack ? x : y;
            b = x_ack ? y : x;
            answerer.push_back(a);
            peer.push_back(b);
            answered.push_back(x_ack ? from_x : from_y);
            env.note($sformatf(
                     "fi%0d answered fi%0d's SYNC at cycle %0d with its first session entry; fi%0d sends to fi%0d",
                     a, b, answered[$], a, b));
            add_packets(traffic, packets, a, answerer.size() % PORTS, b, 4);
            if (lose_answers) begin
              ats_fab_entry_rule rule;
              rule = new(b, a, 1'b1, settle_longest(quiet) + TRANSIT);
              rule.first_cycle = answered[$];
              for (int plane = 0; plane < env.num_planes; plane++)
                env.up[env.link_index(b, plane)].entry_rules.push_back(rule);
              rules.push_back(rule);
            end
          end
        end
        env.cycles(1);
      end
      env.check(answerer.size() > 0, $sformatf(
                "no session opened with a SYNC on one side and an answer on the other by cycle %0d",
                env.ctrl.cycle));
      if (answerer.size() == 0) return;

      // The peer is UP a transit after the answer. The answering FI must
      // come UP within REFRESH and two transits of that, and within REFRESH
      // more for every entry of the peer that was lost. A request that
      // changed while the session was in SYNC was dropped, and the refresh
      // sends it within REFRESH. The request, a grant and the cells then
      // take a transit each.
      done = -1;
      while (1) begin
        deadline = 0;
        foreach (answered[i]) begin
          longint due;
          due = answered[i] + 2 * REFRESH_RESET + 6 * TRANSIT;
          if (lose_answers) due += REFRESH_RESET * rules[i].dropped_cycles.size();
          if (due > deadline) deadline = due;
        end
        if (count_delivered(packets) == packets.size()) begin
          done = env.ctrl.cycle;
          break;
        end
        if (env.ctrl.cycle >= deadline) break;
        if ((env.ctrl.cycle - links_up) % 5000 == 0)
          env.note($sformatf("%0d of %0d packets delivered, due by cycle %0d",
                             count_delivered(packets), packets.size(), deadline));
        env.cycles(1);
      end

      // Report what each peer sent back
      foreach (answerer[i]) begin
        longint first_plain;
        int first_type;
        string lost;
        first_plain = -1;
        first_type = -1;
        for (int plane = 0; plane < env.num_planes; plane++) begin
          ats_fab_lane lane;
          int pair;
          lane = env.up[env.link_index(peer[i], plane)];
          pair = 64 * peer[i] + answerer[i];
          if (lane.plain_first.exists(pair) &&
              (first_plain < 0 || lane.plain_first[pair] < first_plain)) begin
            first_plain = lane.plain_first[pair];
            first_type = lane.plain_first_type[pair];
          end
        end
        lost = "";
        if (lose_answers)
          lost = $sformatf(", %0d of its entries with ACK lost", rules[i].dropped_cycles.size());
        env.note($sformatf(
                 "fi%0d to fi%0d: %0d packets of %0d delivered; fi%0d's first entry without flags to fi%0d at cycle %0d (type %0d)%s",
                 answerer[i], peer[i], count_delivered_pair(packets, answerer[i], peer[i]),
                 count_pair(packets, answerer[i], peer[i]), peer[i], answerer[i], first_plain,
                 first_type, lost));
      end
      foreach (answerer[i]) begin
        longint to_cycle;
        to_cycle = (done >= 0) ? done : env.ctrl.cycle;
        env.note($sformatf("session entries fi%0d to fi%0d:%s", answerer[i], peer[i],
                           session_log(answerer[i], peer[i], answered[i] - TRANSIT, to_cycle)));
        env.note($sformatf("session entries fi%0d to fi%0d:%s", peer[i], answerer[i],
                           session_log(peer[i], answerer[i], answered[i] - TRANSIT, to_cycle)));
      end
      for (int fi = 0; fi < env.num_fi; fi++) begin
        logic [31:0] value;
        env.read_counter(1'b0, fi, REG_ENTRY_DROP, value);
        env.note($sformatf("fi%0d: ENTRY_DROP %0d", fi, value));
      end
      env.check(done >= 0, $sformatf(
                "%0d of %0d packets delivered by cycle %0d, twice REFRESH and six transits after the answer, and REFRESH more for each entry lost",
                count_delivered(packets), packets.size(), deadline));
      if (done >= 0) env.note($sformatf("every packet delivered by cycle %0d", done));
      env.stop_traffic();
      env.drain(done >= 0 ? 12000 : 1000);
    endtask

    function int count_pair(ats_fab_packet packets[$], int src, int dest);
      int count;
      count = 0;
      foreach (packets[i]) if (packets[i].src_fi == src && packets[i].dest == dest) count++;
      return count;
    endfunction

    function int count_delivered_pair(ats_fab_packet packets[$], int src, int dest);
      int count;
      count = 0;
      foreach (packets[i])
      if (packets[i].src_fi == src && packets[i].dest == dest && delivered(packets[i])) count++;
      return count;
    endfunction

    // An answer lost at the reset values. FI 1's own refresh then falls
    // about 1,000 cycles after each peer comes UP, inside its settle time.
    task session_lost_answer();
      session_start(QUIET_TIME_RESET, plusarg_int("stagger", 1000), 1'b1);
    endtask

    // A refresh that comes after the settle time, with nothing lost.
    // QUIET_TIME 5,000 keeps the timing table at a transit bound of a few
    // hundred cycles (above REFRESH plus that bound, and its half above
    // it). Each FI refreshes its SYNC as its links come UP, where the entry
    // is still discarded, so with a stagger of 3,400 FI 1 meets its peers'
    // next SYNC first and refreshes about 3,400 cycles after answering it,
    // after the longest settle time of 2,836.
    task session_late_refresh();
      session_start(plusarg_int("quiet", 5000), plusarg_int("stagger", 3400), 1'b0);
    endtask

    // -------------------------------------------------------------------
    // Cells with a bad CRC from a source without a session. FI 3 is powered
    // off, and the link model into FI 0 on plane 0 carries six unicast
    // cells naming FI 3 as source, 40 cycles apart, each with one payload
    // bit flipped, then one intact cell.
    // -------------------------------------------------------------------
    task quiet_drop_crc();
      ats_fab_list_traffic traffic;
      ats_fab_packet packets[$];
      ats_fab_lane lane;
      logic [255:0] beats[8];
      logic [31:0] status;
      longint base;
      longint count;
      int plane;
      int src;
      int bad;

      plane = 0;
      src = 3;
      bad = 6;
      traffic = new();
      random_hosts(1000, 1000, 0, 1000);
      env.bring_up(src);
      lane = env.down[env.link_index(0, plane)];

      // Start from a clear error status
      env.fi_apb[0].write(REG_ERR_STATUS, '1);
      env.fi_apb[0].read(REG_ERR_STATUS, status);
      env.check(!status[ERR_FI_QUIET_DROP], $sformatf("fi0: ERR_STATUS %h before any cell", status));
      env.read_counter64(1'b0, 0, 16'(REG_LINK_COUNTERS + 128 * plane + 8 * LINK_FIELD_CRC), base);

      // Send the bad cells
      env.note($sformatf("%0d cells from fi%0d with one payload bit flipped into fi0 on plane %0d",
                         bad, src, plane));
      for (int n = 0; n < bad; n++) begin
        unicast_cell(src, 0, 0, 0, n, 32'h00C0_0000 + n, 200, beats);
        beats[2][40] = !beats[2][40];
        lane.inject_cell(beats);
        env.cycles(40);
      end
      while (lane.injected_waiting() > 0) env.cycles(1);
      env.cycles(100);
      env.read_counter64(1'b0, 0, 16'(REG_LINK_COUNTERS + 128 * plane + 8 * LINK_FIELD_CRC), count);
      env.fi_apb[0].read(REG_ERR_STATUS, status);
      env.note($sformatf("fi0 plane %0d: link field 4 counts %0d, ERR_STATUS %h", plane,
                         count - base, status));
      env.check(lane.cells_injected == bad, $sformatf("%0d of %0d cells put on the line",
                                                      lane.cells_injected, bad));
      env.check(count - base == bad, $sformatf("fi0 plane %0d: link field 4 counts %0d, expected %0d",
                                               plane, count - base, bad));
      env.check(status[ERR_BAD_CRC], $sformatf("fi0: ERR_STATUS %h without the bad CRC bit", status));
      env.check(!status[ERR_FI_QUIET_DROP], $sformatf(
                "fi0: ERR_STATUS %h, bit 5 (quiet drop) set by cells whose CRC failed", status));
      env.check(!status[ERR_LINK_LEFT_UP], $sformatf("fi0: ERR_STATUS %h, a link left UP", status));

      // One intact cell from the same source
      env.note($sformatf("one intact cell from fi%0d", src));
      unicast_cell(src, 0, 0, 0, bad, 32'h00C0_0000 + bad, 200, beats);
      lane.inject_cell(beats);
      while (lane.injected_waiting() > 0) env.cycles(1);
      env.cycles(100);
      env.read_counter64(1'b0, 0, 16'(REG_LINK_COUNTERS + 128 * plane + 8 * LINK_FIELD_CRC), count);
      env.fi_apb[0].read(REG_ERR_STATUS, status);
      env.note($sformatf("fi0 plane %0d: link field 4 counts %0d, ERR_STATUS %h", plane,
                         count - base, status));
      env.check(count - base == bad, $sformatf(
                "fi0 plane %0d: link field 4 counts %0d after the intact cell, expected %0d", plane,
                count - base, bad));
      env.check(status[ERR_FI_QUIET_DROP], $sformatf(
                "fi0: ERR_STATUS %h, bit 5 (quiet drop) clear after the intact cell", status));

      // The planes still carry traffic to FI 0
      add_packets(traffic, packets, 1, 0, 0, 4);
      add_packets(traffic, packets, 2, 1, 0, 4);
      env.set_traffic(traffic);
      env.drain(12000);
      expect_all_delivered();
    endtask
  endclass

endpackage
