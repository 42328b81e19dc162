// Fabric testbench environment

package ats_fabric_env_pkg;
  import ats_pkg::*;
  import ats_fabric_pkg::*;
  import ats_fabric_bfm_pkg::*;
  import ats_fabric_sb_pkg::*;

  // Random packets from every host port, with a count per port
  class ats_fab_random_traffic extends ats_fab_traffic;
    ats_fab_random rng;
    int num_fi;
    int min_length;
    int max_length;
    int small_permille;
    int min_class;
    int max_class;
    int left[64];
    int dest_lo;
    int dest_hi;

    function new(longint unsigned seed, int num_fi, int per_port);
      rng = new(seed);
      this.num_fi = num_fi;
      min_length = 64;
      max_length = 9216;
      small_permille = 300;
      min_class = 0;
      max_class = 7;
      dest_lo = 0;
      dest_hi = num_fi - 1;
      foreach (left[i]) left[i] = per_port;
    endfunction

    virtual function ats_fab_packet next(int fi, int port, longint cycle);
      ats_fab_packet pkt;
      int length;
      int index;
      index = fi * PORTS + port;
      if (left[index] == 0) return null;
      if (left[index] > 0) left[index]--;
      length = rng.chance(small_permille) ? rng.range(min_length, min_length + 256) :
          rng.range(min_length, max_length);
      if (length > max_length) length = max_length;
      pkt =
          new(fi, port, rng.range(min_class, max_class), 1'b0, rng.range(dest_lo, dest_hi), length);
      return pkt;
    endfunction
  endclass

  class ats_fabric_env;
    int num_fi;
    int num_planes;
    int seed;
    int errors;
    virtual ats_fabric_ctrl_if ctrl;
    ats_fab_random rng;
    ats_fab_model model;
    ats_fab_scoreboard sb;

    ats_fab_host_source sources[64];
    ats_fab_host_sink sinks[64];
    ats_fab_apb_master fi_apb[8];
    ats_fab_apb_master pe_apb[8];
    ats_fab_lane up[64];
    ats_fab_lane down[64];
    bit started;

    // Link faults applied, for the scoreboard
    bit faults_active;

    // Cells into and out of every PE, in a test with link faults or one
    // that asks for them
    ats_fab_pe_trace pe_trace;

    function new(int num_fi, int num_planes, int seed, virtual ats_fabric_ctrl_if ctrl);
      this.num_fi = num_fi;
      this.num_planes = num_planes;
      this.seed = seed;
      this.ctrl = ctrl;
      rng = new(seed);
      model = new(num_fi, num_planes);
      sb = new("fabric", model);
    endfunction

    function void set_host(int index, virtual ats_axis_if host_in, virtual ats_axis_if host_out);
      sources[index] = new(
          $sformatf(
              "host%0d.%0d", index / PORTS, index % PORTS
          ),
          index / PORTS,
          index % PORTS,
          host_in,
          ctrl,
          seed * 1000 + index
      );
      sinks[index] = new(
          $sformatf(
              "host%0d.%0d", index / PORTS, index % PORTS
          ),
          index / PORTS,
          index % PORTS,
          host_out,
          ctrl,
          seed * 1000 + 500 + index
      );
      sources[index].listener = sb.ingress;
      sinks[index].listener = sb;
    endfunction

    function void set_apb(bit is_pe, int index, virtual ats_apb_if vif);
      if (is_pe) pe_apb[index] = new($sformatf("pe%0d", index), vif);
      else fi_apb[index] = new($sformatf("fi%0d", index), vif);
    endfunction

    function void set_link(int index, virtual ats_pcs_if up_vif, virtual ats_pcs_if down_vif);
      int fi;
      int plane;
      fi = index / num_planes;
      plane = index % num_planes;
      up[index] = new($sformatf("fi%0d plane %0d up", fi, plane), up_vif, ctrl);
      up[index].is_up = 1'b1;
      down[index] = new($sformatf("fi%0d plane %0d down", fi, plane), down_vif, ctrl);
      up[index].fi = fi;
      up[index].plane = plane;
      down[index].fi = fi;
      down[index].plane = plane;
    endfunction

    function int link_index(int fi, int plane);
      return fi * num_planes + plane;
    endfunction

    function void fail(string text);
      errors++;
      $display("ERROR: [%0d] %s", ctrl.cycle, text);
    endfunction

    function void check(bit condition, string text);
      if (!condition) fail(text);
    endfunction

    function void note(string text);
      $display("[%0d] %s", ctrl.cycle, text);
    endfunction

    task cycles(int count);
      repeat (count) @(posedge ctrl.clk);
    endtask

    // Start every model; each runs for the rest of the test.
    // Every fork in this package ends on an empty branch and join_any rather
    // than join_none, because Verilator builds no chip library while any
    // package holds a join_none, and the fabric build compiles each chip as
    // a library of its own.
    task start();
      if (started) return;
      started = 1'b1;
      for (int i = 0; i < num_fi; i++) fi_apb[i].idle();
      for (int i = 0; i < num_planes; i++) pe_apb[i].idle();
      for (int i = 0; i < num_fi * PORTS; i++) begin
        fork
          automatic int k = i;
          sources[k].run();
          sinks[k].run();
          begin
          end
        join_any
      end
      for (int i = 0; i < num_fi * num_planes; i++) begin
        fork
          automatic int k = i;
          up[k].run();
          down[k].run();
          begin
          end
        join_any
      end
    endtask

    // ---------------------------------------------------------------------
    // Reset and configuration
    // ---------------------------------------------------------------------

    // Assert every reset between edges, and release it on an edge; returns
    // at the edge where rst_n rises
    task reset_all(int hold = 8, int fi_off = -1);
      logic [7:0] release_mask;
      release_mask = '1;
      if (fi_off >= 0) release_mask[fi_off] = 1'b0;
      @(negedge ctrl.clk);
      ctrl.fi_rst_n = '0;
      ctrl.pe_rst_n = '0;
      cycles(hold);
      ctrl.fi_rst_n <= release_mask;
      ctrl.pe_rst_n <= '1;
    endtask

    task reset_chip(bit is_pe, int index, int hold = 8);
      @(negedge ctrl.clk);
      if (is_pe) ctrl.pe_rst_n[index] = 1'b0;
      else ctrl.fi_rst_n[index] = 1'b0;
      cycles(hold);
      if (is_pe) ctrl.pe_rst_n[index] <= 1'b1;
      else ctrl.fi_rst_n[index] <= 1'b1;
    endtask

    task check_identity(bit is_pe, int index);
      ats_fab_apb_master apb;
      logic [31:0] params;
      apb = is_pe ? pe_apb[index] : fi_apb[index];
      apb.expect_read(REG_ID, is_pe ? ID_PE : ID_FI);
      if (is_pe) params = {16'(TB_PE_CELLS / 64), 8'h0, 8'(TB_PE_LINKS)};
      else params = {16'(TB_VOQ_CELLS / 64), 4'h0, 4'(num_planes), 8'(num_fi)};
      apb.expect_read(REG_PARAMS, params, is_pe ? 32'hFFFF_00FF : 32'hFFFF_0FFF);
    endtask

    task wait_init(bit is_pe, int index);
      ats_fab_apb_master apb;
      bit ok;
      apb = is_pe ? pe_apb[index] : fi_apb[index];
      apb.poll(REG_STATUS, 1, 1, 20000, ok);
      check(ok, $sformatf("%s never reached INIT_DONE", apb.name));
    endtask

    // Hold an FI in reset with its links silent, as if powered off
    task power_off(int fi, longint until_cycle = 64'h7FFF_FFFF_FFFF);
      longint from;
      @(negedge ctrl.clk);
      ctrl.fi_rst_n[fi] = 1'b0;
      from = ctrl.cycle + 1;
      for (int plane = 0; plane < num_planes; plane++) begin
        up[link_index(fi, plane)].set_down(from, until_cycle);
        down[link_index(fi, plane)].set_down(from, until_cycle);
      end
    endtask

    // Program one chip and enable it
    task configure_chip(bit is_pe, int index);
      ats_fab_apb_master apb;
      apb = is_pe ? pe_apb[index] : fi_apb[index];
      check_identity(is_pe, index);
      wait_init(is_pe, index);
      apb.write(REG_NODE_ID, index);
      if (!is_pe && model.port_map[index] != PORT_MAP_IDENTITY)
        apb.write(REG_PORT_MAP, model.port_map[index]);
      if (is_pe) foreach (model.group_members[group]) write_group(index, group);
      apb.write(REG_CTRL, 1);
      apb.expect_read(REG_CTRL, 1, 1);
    endtask

    task write_group(int plane, int group);
      pe_apb[plane].table_write(TBL_GROUP, group, model.group_members[group][31:0],
                                model.group_members[group][63:32]);
    endtask

    // Every link of the chip UP but skip_link, polled on its own APB port
    task wait_chip_up(bit is_pe, int index, int max_reads, output bit ok, input int skip_link = -1);
      ats_fab_apb_master apb;
      logic [31:0] expected;
      logic [31:0] mask;
      int links;
      apb = is_pe ? pe_apb[index] : fi_apb[index];
      links = is_pe ? num_fi : num_planes;
      expected = '0;
      mask = '0;
      for (int i = 0; i < links; i++) begin
        if (i == skip_link) continue;
        expected[2*i+:2] = 2'(STATE_UP);
        mask[2*i+:2] = 2'b11;
      end
      apb.poll(REG_LINK_STATE0, mask, expected, max_reads, ok);
    endtask

    // The outer fork keeps wait fork away from the models started earlier
    task configure_all(int skip_fi = -1);
      fork
        begin
          for (int i = 0; i < num_fi; i++) begin
            if (i == skip_fi) continue;
            fork
              automatic int k = i;
              configure_chip(1'b0, k);
              begin
              end
            join_any
          end
          for (int i = 0; i < num_planes; i++) begin
            fork
              automatic int k = i;
              configure_chip(1'b1, k);
              begin
              end
            join_any
          end
          wait fork;
        end
      join
      note("every chip configured and enabled");
    endtask

    task wait_all_up(int max_reads = 5000, int skip_fi = -1);
      int down_count;
      down_count = 0;
      fork
        begin
          for (int i = 0; i < num_fi + num_planes; i++) begin
            if (i == skip_fi) continue;
            fork
              automatic int k = i;
              begin
                bit ok;
                if (k < num_fi) wait_chip_up(1'b0, k, max_reads, ok);
                else wait_chip_up(1'b1, k - num_fi, max_reads, ok, skip_fi);
                if (!ok) begin
                  fail($sformatf(
                       "%s: links not all UP", k < num_fi ? fi_apb[k].name : pe_apb[k-num_fi].name
                       ));
                  down_count++;
                end
              end
              begin
              end
            join_any
          end
          wait fork;
        end
      join
      if (down_count == 0) note("every link UP");
    endtask

    // Reset, program and bring up the whole fabric, or every chip but one
    // FI held powered off
    // An FI keeps its links DOWN for twice the reset QUIET_TIME after reset,
    // and its sessions come UP a few refresh intervals after its links
    task bring_up(int fi_off = -1);
      longint released;
      if (faults_active && pe_trace == null) trace_pe_cells();
      start();
      if (fi_off >= 0) power_off(fi_off);
      reset_all(8, fi_off);
      released = ctrl.cycle;
      cycles(3);
      configure_all(fi_off);
      wait_hold_down(released);
      wait_all_up(5000, fi_off);
      cycles(SESSION_UP_CYCLES);
    endtask

    task wait_hold_down(longint released);
      if (ctrl.cycle < released + 2 * QUIET_TIME_RESET)
        cycles(int'(released + 2 * QUIET_TIME_RESET - ctrl.cycle));
    endtask

    // ---------------------------------------------------------------------
    // Traffic
    // ---------------------------------------------------------------------
    function void set_traffic(ats_fab_traffic traffic);
      for (int i = 0; i < num_fi * PORTS; i++) sources[i].traffic = traffic;
    endfunction

    function void stop_traffic();
      for (int i = 0; i < num_fi * PORTS; i++) begin
        sources[i].traffic = null;
        sources[i].flush();
      end
    endfunction

    function bit sources_idle();
      for (int i = 0; i < num_fi * PORTS; i++) if (!sources[i].idle()) return 1'b0;
      return 1'b1;
    endfunction

    function int delivered_count();
      return sb.copies_delivered;
    endfunction

    // Wait until the sources are idle and every expected copy has arrived,
    // or until nothing has arrived for quiet_limit cycles
    task drain(int quiet_limit = 12000, int report_every = 5000);
      int quiet;
      int last;
      longint started_at;
      quiet = 0;
      last = delivered_count();
      started_at = ctrl.cycle;
      while (quiet < quiet_limit) begin
        @(posedge ctrl.clk);
        if (sources_idle() && sb.outstanding() == 0) break;
        if (delivered_count() != last) begin
          last  = delivered_count();
          quiet = 0;
        end else quiet++;
        if ((ctrl.cycle - started_at) % report_every == 0)
          note($sformatf(
               "%0d of %0d copies delivered, %0d outstanding",
               sb.copies_delivered,
               sb.copies_expected,
               sb.outstanding()
               ));
      end
      note($sformatf(
           "drain ends: %0d of %0d copies delivered, %0d outstanding",
           sb.copies_delivered,
           sb.copies_expected,
           sb.outstanding()
           ));
    endtask

    // ---------------------------------------------------------------------
    // Register checks after traffic
    // ---------------------------------------------------------------------
    task read_counter(bit is_pe, int index, logic [15:0] addr, output logic [31:0] value);
      if (is_pe) pe_apb[index].read(addr, value);
      else fi_apb[index].read(addr, value);
    endtask

    // A 64-bit statistics counter: its low word, which captures it, then
    // its high word
    task read_counter64(bit is_pe, int index, logic [15:0] addr, output longint value);
      logic [31:0] low;
      logic [31:0] high;
      read_counter(is_pe, index, addr, low);
      read_counter(is_pe, index, addr + 16'd4, high);
      value = longint'({high, low});
    endtask

    task check_clean_links();
      logic [31:0] value;
      for (int fi = 0; fi < num_fi; fi++) begin
        for (int plane = 0; plane < num_planes; plane++) begin
          read_counter(1'b0, fi, REG_LINK_CRC_ERR + 16'(16 * plane), value);
          check(value == 0, $sformatf(
                "fi%0d plane %0d: LINK_CRC_ERR %0d on a clean link", fi, plane, value));
          read_counter(1'b0, fi, REG_LINK_DOWN + 16'(16 * plane), value);
          check(value == 0, $sformatf(
                "fi%0d plane %0d: LINK_DOWN %0d on a clean link", fi, plane, value));
        end
        read_counter(1'b0, fi, REG_PKT_DROP, value);
        check(value == sb.drops_per_fi[fi], $sformatf(
              "fi%0d: PKT_DROP %0d, model says %0d", fi, value, sb.drops_per_fi[fi]));
      end
      for (int plane = 0; plane < num_planes; plane++) begin
        for (int link = 0; link < num_fi; link++) begin
          read_counter(1'b1, plane, REG_LINK_CRC_ERR + 16'(16 * link), value);
          check(value == 0, $sformatf(
                "pe%0d link %0d: LINK_CRC_ERR %0d on a clean link", plane, link, value));
        end
        read_counter(1'b1, plane, REG_HDR_DROP, value);
        check(value == 0, $sformatf("pe%0d: HDR_DROP %0d", plane, value));
      end
    endtask

    // Sum of one per-link counter over a chip's links
    task link_counter_sum(bit is_pe, int index, logic [15:0] base, output longint total);
      logic [31:0] value;
      int links;
      links = is_pe ? num_fi : num_planes;
      total = 0;
      for (int i = 0; i < links; i++) begin
        read_counter(is_pe, index, base + 16'(16 * i), value);
        total += value;
      end
    endtask

    // ---------------------------------------------------------------------
    // PE cell trace
    // ---------------------------------------------------------------------
    function void trace_pe_cells();
      pe_trace = new(model);
      sb.pe_trace = pe_trace;
      for (int i = 0; i < num_fi * num_planes; i++) begin
        up[i].cell_listener = pe_trace;
        down[i].cell_listener = pe_trace;
      end
    endfunction

    // A copy is exposed when either link it used lost lock from before_fault
    // cycles after it entered the PE, or came back from a fault less than
    // after_fault cycles before
    function bit trace_exposed(pe_cell_t item, longint before_fault, longint after_fault);
      int links[2];
      links[0] = link_index(item.src_fi, item.plane);
      links[1] = link_index(item.out_link, item.plane);
      foreach (links[k]) begin
        if (up[links[k]].lock_lost_between(item.cycle_in - after_fault, item.cycle_in + before_fault)) return 1'b1;
        if (down[links[k]].lock_lost_between(item.cycle_in - after_fault, item.cycle_in + before_fault))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Every copy a PE did not send, outside the link faults, must be one that
    // the PE counted as refused or dropped for a full buffer at its output
    // and class (PE chapter, Cells and Multicast)
    task check_pe_trace(longint before_fault, longint after_fault);
      pe_cell_t cells[$];
      int unexposed[int];
      int exposed_count[8];
      int unexposed_count[8];
      int shown;
      bit listed[int];
      if (pe_trace == null) begin
        fail("the PE cell trace was not started");
        return;
      end
      pe_trace.not_sent(cells);
      if ($test$plusargs("timeline")) begin
        foreach (pe_trace.timeline[i]) note(pe_trace.timeline[i]);
        for (int p = 0; p < num_planes; p++) begin
          for (int link = 0; link < num_fi; link++) begin
            string line;
            longint waited[8];
            longint waited_at[8];
            int index;
            index = ats_fab_pe_trace::output_of(p, link);
            line = $sformatf("pe%0d output link %0d, most unicast cells held by class:", p, link);
            for (int c = 0; c < NUM_CLASSES; c++) begin
              int key;
              key = 8 * index + c;
              line = {line, $sformatf(" %0d", pe_trace.class_most.exists(key) ? pe_trace.class_most[key] : 0)};
            end
            note(line);

            // Longest wait in the PE by class, and when that cell left
            if (pe_trace.unicast_sent.exists(index))
              foreach (pe_trace.unicast_sent[index][i]) begin
                pe_sent_t sent;
                sent = pe_trace.unicast_sent[index][i];
                if (sent.cycle_out - sent.cycle_in > waited[sent.traffic_class]) begin
                  waited[sent.traffic_class] = sent.cycle_out - sent.cycle_in;
                  waited_at[sent.traffic_class] = sent.cycle_out;
                end
              end
            line = $sformatf("pe%0d output link %0d, longest unicast wait by class (cycle it left):", p, link);
            for (int c = 0; c < NUM_CLASSES; c++) line = {line, $sformatf(" %0d (%0d)", waited[c], waited_at[c])};
            note(line);
          end
        end
      end
      foreach (cells[i]) begin
        int key;
        if (trace_exposed(cells[i], before_fault, after_fault)) begin
          exposed_count[cells[i].plane]++;
          continue;
        end
        unexposed_count[cells[i].plane]++;
        key = 64 * 8 * cells[i].plane + 8 * cells[i].out_link + cells[i].traffic_class;
        if (!unexposed.exists(key)) unexposed[key] = 0;
        unexposed[key]++;
      end
      for (int p = 0; p < num_planes; p++)
        note($sformatf(
             "pe%0d trace: %0d cells in, %0d copies out, %0d copies out with no cell in, %0d copies not sent near a link fault, %0d elsewhere",
             p, pe_trace.cells_arrived[p], pe_trace.copies_sent[p], pe_trace.copies_unmatched[p],
             exposed_count[p], unexposed_count[p]));
      foreach (unexposed[key]) begin
        int plane;
        int link;
        int traffic_class;
        longint refused;
        longint full_drop;
        plane = key / 512;
        link = (key / 8) % 64;
        traffic_class = key % 8;
        read_counter64(1'b1, plane, 16'(REG_PE_OUT_REFUSED + 64 * link + 8 * traffic_class), refused);
        read_counter64(1'b1, plane, 16'(REG_PE_OUT_FULL_DROP + 64 * link + 8 * traffic_class),
                       full_drop);
        note($sformatf("pe%0d output link %0d class %0d: %0d copies not sent, OUT_REFUSED %0d, OUT_FULL_DROP %0d",
                       plane, link, traffic_class, unexposed[key], refused, full_drop));
        if (unexposed[key] > refused + full_drop) begin
          fail($sformatf(
               "pe%0d output link %0d class %0d: %0d copies not sent outside the link faults, %0d counted by the PE",
               plane, link, traffic_class, unexposed[key], refused + full_drop));
          listed[key] = 1'b1;
        end
      end

      // List the unicast copies not sent outside the link faults
      shown = 0;
      foreach (cells[i]) begin
        if (cells[i].mcast || trace_exposed(cells[i], before_fault, after_fault)) continue;
        if (shown++ < 20) note($sformatf("unicast not sent: %s", ats_fab_pe_trace::describe(cells[i])));
      end
      check_idle_slots(before_fault, after_fault);

      // List the earliest copies of the failing outputs
      shown = 0;
      while (shown < 12) begin
        int best;
        best = -1;
        foreach (cells[i]) begin
          int key;
          key = 64 * 8 * cells[i].plane + 8 * cells[i].out_link + cells[i].traffic_class;
          if (!listed.exists(key) || cells[i].cycle_in < 0) continue;
          if (trace_exposed(cells[i], before_fault, after_fault)) continue;
          if (best < 0 || cells[i].cycle_in < cells[best].cycle_in) best = i;
        end
        if (best < 0) break;
        note($sformatf("not sent: %s", ats_fab_pe_trace::describe(cells[best])));
        cells[best].cycle_in = -1;
        shown++;
      end
    endtask

    // An output left a phase slot idle while it held a unicast cell 50 or
    // more cycles old (PE chapter, Cells), away from faults on its own link
    task check_idle_slots(longint before_fault, longint after_fault);
      int idle_count[8];
      int shown;
      shown = 0;
      foreach (pe_trace.gaps[g]) begin
        pe_gap_t gap;
        int index;
        int link;
        int witness;
        gap = pe_trace.gaps[g];
        link = link_index(gap.out_link, gap.plane);
        if (up[link].lock_lost_between(gap.from - after_fault, gap.to_cycle + before_fault) ||
            down[link].lock_lost_between(gap.from - after_fault, gap.to_cycle + before_fault))
          continue;
        witness = pe_trace.idle_witness(gap);
        if (witness < 0) continue;
        idle_count[gap.plane]++;
        index = ats_fab_pe_trace::output_of(gap.plane, gap.out_link);
        if (shown++ < 10)
          note($sformatf(
               "pe%0d output link %0d started no cell from cycle %0d to %0d while it held a unicast cell that entered at cycle %0d and left at %0d",
               gap.plane, gap.out_link, gap.from, gap.to_cycle,
               pe_trace.unicast_sent[index][witness].cycle_in,
               pe_trace.unicast_sent[index][witness].cycle_out));
      end
      for (int p = 0; p < num_planes; p++)
        check(idle_count[p] == 0, $sformatf(
              "pe%0d: %0d gaps between cell starts with a unicast cell 50 cycles old waiting", p,
              idle_count[p]));
    endtask

    // ---------------------------------------------------------------------
    // End of test
    // ---------------------------------------------------------------------
    function int finish();
      int apb_errors;
      if (faults_active) begin
        for (int i = 0; i < num_fi * num_planes; i++) begin
          if (up[i].faulted.size() > 0 || down[i].faulted.size() > 0)
            note($sformatf("%s; %s", up[i].counts(), down[i].counts()));
          foreach (up[i].faulted[k]) sb.expose_cell(up[i].faulted[k], up[i].name);
          foreach (down[i].faulted[k]) sb.expose_cell(down[i].faulted[k], down[i].name);
        end
      end
      void'(sb.final_check());
      apb_errors = 0;
      for (int i = 0; i < num_fi; i++) apb_errors += fi_apb[i].errors;
      for (int i = 0; i < num_planes; i++) apb_errors += pe_apb[i].errors;
      if (apb_errors != 0) fail($sformatf("%0d APB errors", apb_errors));
      if (sb.mismatches != 0) fail($sformatf("%0d scoreboard mismatches", sb.mismatches));
      return errors;
    endfunction
  endclass

endpackage
