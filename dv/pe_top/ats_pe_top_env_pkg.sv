// PE top testbench environment and tests

package ats_pe_top_env_pkg;
  import ats_pkg::pcs_beat_t;
  import ats_fabric_pkg::*;
  import ats_fabric_bfm_pkg::*;
  import ats_pe_top_pkg::*;

  typedef enum int {
    PATTERN_NONE,
    PATTERN_ROTATE,
    PATTERN_PERMUTATION,
    PATTERN_RANDOM
  } pattern_e;

  localparam int PLANE = 5;
  localparam int UNROUTED_FI = 50;
  localparam int REFRESH_RESET = 4096;
  localparam int REFRESH_CYCLES = 256;
  localparam int REACH_SETTLE = 2 * REFRESH_CYCLES + 200;
  localparam int CRC_LIMIT = 8;
  localparam int CRC_WINDOW = 1024;

  // Time given to each turn when links wait for multicast allowance one
  // after another
  localparam int IDLE_TIME = 2048;

  // Longest segment an FI forms, and the most one grant covers. A smaller
  // MCAST_CAP acts as this much.
  localparam int MCAST_WINDOW = 127;

  class ats_pe_top_env;
    int num_links;
    int pe_cells;
    int errors;
    string test_name;
    ats_fab_random rng;
    virtual ats_pe_top_if top_vif;
    virtual ats_fabric_ctrl_if ctrl;
    ats_fab_apb_master apb;
    ats_pe_scoreboard sb;
    ats_pe_fi_model fi[TB_LINKS];
    ats_fab_lane up_lane[TB_LINKS];
    ats_fab_lane down_lane[TB_LINKS];

    // Traffic settings
    pattern_e pattern;
    bit traffic_on[TB_LINKS];
    int load_permille;
    int permutation[TB_LINKS];
    int fixed_dest[TB_LINKS];
    int rotate_next[TB_LINKS];
    int class_lo;
    int class_hi;
    int bad_permille;
    int crc_permille;
    int unicast_dest[$];
    int unicast_sources[$];
    bit entries_on;
    int entry_permille;
    int entry_unrouted_permille;
    int entry_next[TB_LINKS];
    bit mcast_on[TB_LINKS];
    int mcast_permille;
    int mcast_groups[$];
    int mcast_class_lo;
    int mcast_class_hi;
    int mcast_max_len;
    int unroutable_dest[$];

    // Sequence numbers as an FI stamps them
    int unicast_seq[TB_LINKS][64][CLASSES];
    int mcast_seq[TB_LINKS][CLASSES];

    // Counts the testbench knows from its own stimulus
    int left_up[TB_LINKS];
    int bad_cells_sent;
    int bad_controls_sent;
    int mcast_segments_sent;
    int forced_segments;
    bit table_error_expected;
    bit check_class_counters;

    function new(int num_links, int pe_cells, virtual ats_pe_top_if top_vif,
                 virtual ats_fabric_ctrl_if ctrl, virtual ats_apb_if apb_vif,
                 virtual ats_pcs_if up_vif[TB_LINKS], virtual ats_pcs_if down_vif[TB_LINKS],
                 int seed, string test_name, bit aligned_frames);
      this.num_links = num_links;
      this.pe_cells = pe_cells;
      this.top_vif = top_vif;
      this.ctrl = ctrl;
      this.test_name = test_name;
      rng = new(longint'(seed));
      apb = new("PE", apb_vif);
      sb = new(num_links, pe_cells, top_vif);
      for (int link = 0; link < num_links; link++) begin
        int offset;
        offset = aligned_frames ? 0 : rng.range(0, FRAME - 1);
        up_lane[link] = new($sformatf("to PE %0d", link), up_vif[link], ctrl, 4 + link % 3);
        down_lane[link] = new($sformatf("from PE %0d", link), down_vif[link], ctrl, 4 + link % 3);
        fi[link] = new($sformatf("FI %0d", link), link, PLANE, offset, up_vif[link], down_vif[link],
                       top_vif);
        sb.to_pe[link] = up_vif[link];
        sb.from_pe[link] = down_vif[link];
        rotate_next[link] = link;
        entry_next[link] = link;
        permutation[link] = link;
        fixed_dest[link] = -1;
      end
      pattern = PATTERN_NONE;
      load_permille = 1000;
      class_lo = 0;
      class_hi = CLASSES - 1;
      mcast_class_lo = 0;
      mcast_class_hi = CLASSES - 1;
      mcast_max_len = 8;
    endfunction

    function void fail(string text);
      errors++;
      $display("ERROR: [%0d] %s: %s", top_vif.cycle, test_name, text);
    endfunction

    function longint now();
      return top_vif.cycle;
    endfunction

    // Stimulus
    function ats_pe_cell unicast_cell(int source, int dest, int traffic_class, int cell_type = 1);
      ats_pe_cell item;
      int seq;
      seq = 0;
      if (dest < 64) begin
        seq = unicast_seq[source][dest][traffic_class];
        unicast_seq[source][dest][traffic_class] = wrap(seq + 1, 4096);
      end
      item = new(
          source,
          cell_type,
          traffic_class,
          dest,
          seq,
          1'b1,
          1'b1,
          0,
          1'b0,
          rng.chance(
              800
          ) ? 15 : rng.range(
              1, 15
          )
      );
      sb.register(item);
      return item;
    endfunction

    // A cell the header check must drop, of a random kind
    function ats_pe_cell bad_cell(int source);
      int kind;
      int traffic_class;
      traffic_class = rng.range(0, CLASSES - 1);
      kind = rng.range(0, 3 + (unroutable_dest.size() > 0));
      case (kind)
        0: return unicast_cell(source, rng.range(0, num_links - 1), traffic_class, 0);
        1: return unicast_cell(source, rng.range(0, num_links - 1), traffic_class, 3);
        2:
        return unicast_cell(
            source, 64 * rng.range(1, 63) + rng.range(0, num_links - 1), traffic_class
        );
        3: return unicast_cell(source, UNROUTED_FI, traffic_class);
        default:
        return unicast_cell(
            source, unroutable_dest[rng.range(0, unroutable_dest.size()-1)], traffic_class
        );
      endcase
    endfunction

    function int next_dest(int source);
      int dest;
      if (fixed_dest[source] >= 0) return fixed_dest[source];
      case (pattern)
        PATTERN_ROTATE: begin
          dest = rotate_next[source];
          rotate_next[source] = (rotate_next[source] + 1) % num_links;
        end
        PATTERN_PERMUTATION: dest = permutation[source];
        default: begin
          if (unicast_dest.size() > 0) dest = unicast_dest[rng.range(0, unicast_dest.size()-1)];
          else dest = rng.range(0, num_links - 1);
        end
      endcase
      return dest;
    endfunction

    function void make_segment(int source, int length = 0);
      ats_pe_segment segment;
      int group;
      int traffic_class;
      if (length == 0) length = rng.range(1, mcast_max_len);
      group = mcast_groups[rng.range(0, mcast_groups.size()-1)];
      traffic_class = rng.range(mcast_class_lo, mcast_class_hi);
      segment = new(source, group, traffic_class, length);
      sb.segments[segment.id] = segment;
      for (int k = 0; k < length; k++) begin
        ats_pe_cell item;
        item = new(
            source,
            TYPE_MULTICAST,
            traffic_class,
            group,
            mcast_seq[source][traffic_class],
            k == 0,
            k == length - 1,
            k == 0 ? length : 0,
            k > 0,
            k == length - 1 ? rng.range(
                1, 15
            ) : 15
        );
        mcast_seq[source][traffic_class] = wrap(mcast_seq[source][traffic_class] + 1, 4096);
        item.segment = segment.id;
        item.segment_ref = segment;
        segment.cells.push_back(item);
        sb.register(item);
        fi[source].add_mcast(item);
      end
      mcast_segments_sent++;
    endfunction

    // A segment longer than any allowance, which the PE must drop whole
    function void forced_segment(int source, int group, int traffic_class, int length);
      ats_pe_segment segment;
      segment = new(source, group, traffic_class, length);
      segment.forced = 1'b1;
      sb.segments[segment.id] = segment;
      for (int k = 0; k < length; k++) begin
        ats_pe_cell item;
        item = new(
            source,
            TYPE_MULTICAST,
            traffic_class,
            group,
            mcast_seq[source][traffic_class],
            k == 0,
            k == length - 1,
            k == 0 ? length : 0,
            k > 0,
            15
        );
        mcast_seq[source][traffic_class] = wrap(mcast_seq[source][traffic_class] + 1, 4096);
        item.segment = segment.id;
        item.segment_ref = segment;
        item.forced = 1'b1;
        segment.cells.push_back(item);
        sb.register(item);
        fi[source].add_mcast(item);
      end
      forced_segments++;
    endfunction

    // Offered load is a chance per phase slot of the FI, the only cycles in
    // which it can start a cell
    local function void generate_traffic(int source);
      ats_pe_fi_model model;
      int slot;
      bit phase_slot;
      model = fi[source];
      slot = wrap(now() + 1 + model.frame_offset, FRAME);
      phase_slot = slot != CONTROL_SLOT && slot % 8 == model.phase;
      if (traffic_on[source] && pattern != PATTERN_NONE && phase_slot &&
          model.unicast_q.size() < 2 && rng.chance(
              load_permille
          )) begin
        ats_pe_cell item;
        if (bad_permille > 0 && rng.chance(bad_permille)) begin
          item = bad_cell(source);
          bad_cells_sent++;
        end else begin
          item = unicast_cell(source, next_dest(source), rng.range(class_lo, class_hi));
          if (crc_permille > 0 && sb.route_of(item.dest) >= 0 && rng.chance(crc_permille)) begin
            item.corrupt();
            bad_cells_sent++;
          end
        end
        model.unicast_q.push_back(item);
      end
      if (mcast_on[source] && mcast_groups.size() > 0 && phase_slot && model.mcast_q.size() == 0 &&
          rng.chance(
              mcast_permille
          ))
        make_segment(source);

      // One entry per frame at most, to a rotating destination
      if (entries_on && model.state == STATE_UP && model.entry_q.size() < 2 && wrap(
              now() + model.frame_offset, FRAME
          ) == 0 && rng.chance(
              entry_permille
          )) begin
        int dest;
        if (rng.chance(entry_unrouted_permille)) begin
          dest = (unroutable_dest.size() > 0 && rng.chance(500)) ?
              unroutable_dest[rng.range(0, unroutable_dest.size()-1)] : UNROUTED_FI;
        end else begin
          dest = entry_next[source];
          entry_next[source] = (entry_next[source] + 1) % num_links;
        end
        model.entry_q.push_back(addressed_entry(
                                rng.range(
                                    8, 11
                                ),
                                dest,
                                source,
                                rng.range(
                                    0, 7
                                ),
                                rng.range(
                                    0, 7
                                ),
                                {
                                  2'(rng.next()), rng.next()
                                }
                                ));
      end
    endfunction

    // Called at every rising edge
    function void step();
      for (int link = 0; link < num_links; link++) begin
        up_lane[link].step();
        down_lane[link].step();
        fi[link].receive(now());
        generate_traffic(link);
        fi[link].transmit(now());
      end
      sb.step();
    endfunction

    task run(int cycles);
      repeat (cycles) @(posedge top_vif.clk);
    endtask

    // Registers
    task read_count(logic [15:0] address, output longint value);
      logic [31:0] low;
      logic [31:0] high;
      apb.read(address, low);
      apb.read(address + 16'h4, high);
      value = longint'({high, low});
    endtask

    task table_write(int table_id, int index, logic [31:0] data0, logic [31:0] data1 = 0);
      apb.table_write(table_id, index, data0, data1);
    endtask

    task route_write(int dest, bit valid, int link);
      table_write(TBL_ROUTE, dest, {valid, 25'h0, 6'(link)});
      sb.route_valid[dest] = valid;
      sb.route_link[dest]  = link;
    endtask

    task group_write(int group, logic [63:0] mask);
      logic [31:0] data0;
      logic [31:0] data1;
      table_write(TBL_GROUP, group, mask[31:0], mask[63:32]);
      apb.table_read(TBL_GROUP, group, data0, data1);
      if ({data1, data0} != mask)
        fail($sformatf("group %0d reads %h, wrote %h", group, {data1, data0}, mask));
      sb.group_mask[group] = mask;
    endtask

    function bit all_fi_up();
      for (int link = 0; link < num_links; link++) if (fi[link].state != STATE_UP) return 1'b0;
      return 1'b1;
    endfunction

    // Wait for every link to be UP at both ends
    task wait_all_up(string when, int limit);
      longint start;
      logic [31:0] states[4];
      bit pe_up;
      start = now();
      pe_up = 1'b0;
      while (now() - start < limit && !(pe_up && all_fi_up())) begin
        pe_up = 1'b1;
        for (int r = 0; r < (num_links + 15) / 16; r++) begin
          apb.read(REG_LINK_STATE0 + 16'(4 * r), states[r]);
          for (int k = 0; k < 16 && 16 * r + k < num_links; k++)
          if (states[r][2*k+:2] != 2'(STATE_UP)) pe_up = 1'b0;
        end
      end
      if (!(pe_up && all_fi_up()))
        fail($sformatf("%s: links not UP after %0d cycles", when, limit));
      else
        $display(
            "[%0d] %s: every link UP at both ends after %0d cycles", now(), when, now() - start
        );
    endtask

    // Every FI must see the FIs with a valid route to an UP link
    function void check_reach(string when);
      logic [63:0] expected;
      expected = '0;
      for (int d = 0; d < 64; d++) begin
        int link;
        link = sb.route_of(d);
        expected[d] = link >= 0 && sb.out_up[link];
      end
      for (int link = 0; link < num_links; link++) begin
        if (fi[link].state != STATE_UP) continue;
        if (!fi[link].reach_seen || fi[link].reach != expected)
          fail($sformatf(
               "%s: FI %0d sees reach %h, expected %h", when, link, fi[link].reach, expected));
      end
    endfunction

    // Reset, initialization, configuration and training
    task start();
      logic [31:0] data;
      bit ok;
      $display("[%0d] %s: PE at %0d links, %0d cells, plane %0d", now(), test_name, num_links,
               pe_cells, PLANE);
      apb.idle();
      top_vif.rst_n = 1'b0;
      run(4);
      @(negedge top_vif.clk);
      top_vif.rst_n = 1'b1;

      // An access in the first cycle out of reset completes normally
      @(posedge top_vif.clk);
      @(posedge top_vif.clk);
      apb.expect_read(REG_ID, ID_PE);
      apb.expect_read(REG_PARAMS, 32'(num_links) | (32'(pe_cells / 64) << 16));
      apb.expect_read(REG_REFRESH, REFRESH_RESET);
      apb.expect_read(REG_LINK_CFG, 32'h0400_0800);
      apb.expect_read(REG_ALPHA, 32'h0024_9249);
      apb.expect_read(REG_MCAST_CAP, 32'(pe_cells * 5 / 16 - num_links - 16));
      apb.poll(REG_STATUS, 32'h1, 32'h1, 4000, ok);
      if (!ok) fail("INIT_DONE never set");
      $display("[%0d] %s: initialized", now(), test_name);

      // Routes from reset: FI d on link d
      for (int d = 0; d < num_links; d++) begin
        logic [31:0] data1;
        apb.table_read(TBL_ROUTE, d, data, data1);
        if (data != (32'h8000_0000 | 32'(d)))
          fail($sformatf("route %0d reads %h after reset", d, data));
      end

      // Shorten the refresh interval so that the reach checks settle quickly
      apb.write(REG_NODE_ID, PLANE);
      apb.write(REG_REFRESH, REFRESH_CYCLES);
      apb.expect_read(REG_REFRESH, REFRESH_CYCLES);
      apb.write(REG_LINK_CFG, {16'(CRC_WINDOW), 8'(CRC_LIMIT), 8'h1});
      apb.write(REG_ERR_ENABLE, 32'hFFFF_FFFF);
      apb.write(REG_CTRL, 32'h1);
      for (int link = 0; link < num_links; link++) begin
        fi[link].tx_on = 1'b1;
        fi[link].last_rx = now();
        fi[link].refresh_limit = REFRESH_CYCLES + FRAME + 16;
      end
      wait_all_up("training", 3000);
      for (int link = 0; link < num_links; link++) sb.out_up[link] = 1'b1;
      run(REACH_SETTLE);
      check_reach("after training");
    endtask

    function void traffic(bit on);
      for (int link = 0; link < num_links; link++) traffic_on[link] = on;
    endfunction

    function bit all_idle();
      for (int link = 0; link < num_links; link++) if (!fi[link].idle()) return 1'b0;
      return 1'b1;
    endfunction

    // Time limit for a wait for allowance: the other links may be served
    // first, as many at a time as the cap holds longest segments, and each
    // turn is given up to three idle times.
    function int allow_wait(int cap);
      int windows;
      windows = (cap < MCAST_WINDOW) ? 1 : cap / MCAST_WINDOW;
      return ((num_links - 1 + windows - 1) / windows) * 3 * IDLE_TIME + 2000;
    endfunction

    // Wait until an FI holds multicast allowance
    task wait_allowance(int link, int limit);
      longint start;
      start = now();
      while (now() - start < limit &&
             !(fi[link].allow_seen && fi[link].allow_total != 0))
        run(8);
      if (!(fi[link].allow_seen && fi[link].allow_total != 0))
        fail($sformatf(
             "FI %0d has no multicast allowance after %0d cycles (ALLOW total %0d)",
             link,
             limit,
             fi[link].allow_total
             ));
      else
        $display(
            "[%0d] FI %0d was granted %0d cells of allowance after %0d cycles",
            now(),
            link,
            fi[link].allow_total,
            now() - start
        );
    endtask

    // Stop the stimulus and wait for everything expected to leave
    task drain(string when, int limit = 20000);
      longint start;
      traffic(1'b0);
      entries_on = 1'b0;
      for (int link = 0; link < num_links; link++) mcast_on[link] = 1'b0;
      start = now();
      // Cells that may be refused are not counted, so wait for the outputs
      // to fall silent as well. A segment still arriving holds its copies
      // back from the outputs, so wait for its last cell too.
      while (now() - start < limit &&
             !(all_idle() && !sb.segment_arriving() && sb.outstanding() == 0 &&
               now() - sb.last_cell_out > 200))
        run(16);
      run(100);
      if (!all_idle() || sb.segment_arriving() || sb.outstanding() != 0)
        fail($sformatf(
             "%s: %0d cells or entries still expected after %0d cycles",
             when,
             sb.outstanding(),
             limit
             ));
      else $display("[%0d] %s: drained", now(), when);
    endtask

    // Take a link down at both ends of its PCS for a number of cycles
    function void link_down(int link, int cycles);
      longint from;
      from = ctrl.cycle + 1;
      up_lane[link].set_down(from, from + cycles);
      down_lane[link].set_down(from, from + cycles);
      if (fi[link].state == STATE_UP) left_up[link]++;
      sb.out_up[link] = 1'b0;
      sb.lossy_until[link] = 64'h7FFF_FFFF_FFFF_FFFF;

      // A cell handed to the link in the cycles before it leaves UP counts in
      // OUT_CELLS, but its beat 0 may never reach the PCS
      sb.out_cells_maybe[link]++;

      // Cells already queued for the link are discarded with it
      for (int source = 0; source < num_links; source++)
      for (int c = 0; c < CLASSES; c++) begin
        for (int k = 0; k < sb.unicast_q[link][source][c].size(); k++)
        sb.unicast_q[link][source][c][k].may_lose = 1'b1;
        for (int k = 0; k < sb.mcast_q[link][source][c].size(); k++) begin
          ats_pe_cell item;
          item = sb.mcast_q[link][source][c][k];
          if (item.segment_ref != null) item.segment_ref.lossy_outputs[link] = 1'b1;
          else item.may_lose = 1'b1;
        end
      end
    endfunction

    // Route change with no cell or entry in flight, since the order of a
    // table write against traffic is free
    task quiet_route_write(int dest, bit valid, int link);
      bit saved_traffic[TB_LINKS];
      bit saved_entries;
      longint start;
      saved_entries = entries_on;
      entries_on = 1'b0;
      for (int source = 0; source < num_links; source++) begin
        saved_traffic[source] = traffic_on[source];
        traffic_on[source] = 1'b0;
      end
      start = now();
      while (now() - start < 5000 && !(all_idle() && sb.outstanding() == 0)) run(8);
      run(100);
      route_write(dest, valid, link);
      entries_on = saved_entries;
      for (int source = 0; source < num_links; source++) traffic_on[source] = saved_traffic[source];
    endtask

    // Counters and error status against the model, with every link down so
    // that no beat is in flight
    task check_counters();
      longint value;
      logic [31:0] data;
      logic [31:0] expected_err;
      logic [31:0] err_mask;
      longint total_entry_drops;
      int header_total;
      int out_extra;
      int not_up_total;
      int crc_total;
      int no_allow_total;
      for (int link = 0; link < num_links; link++) link_down(link, 1 << 30);
      run(200);
      $display("[%0d] %s: reading counters", now(), test_name);
      header_total = 0;
      not_up_total = 0;
      crc_total = 0;
      no_allow_total = 0;
      for (int link = 0; link < num_links; link++) begin
        sb.link_count[link][FIELD_LEFT_UP] = left_up[link];
        for (int field = 0; field < LINK_FIELDS; field++) begin
          read_count(COUNT_LINK_BASE + 16'(128 * link + 8 * field), value);
          if (field == FIELD_NO_ALLOW) begin
            if (value < sb.link_count[link][field] ||
                value > sb.link_count[link][field] + sb.no_allow_maybe[link])
              fail($sformatf(
                   "link %0d field %0d reads %0d, expected %0d to %0d",
                   link,
                   field,
                   value,
                   sb.link_count[link][field],
                   sb.link_count[link][field] + sb.no_allow_maybe[link]
                   ));
            no_allow_total += int'(value);
          end else if (field == FIELD_NOT_UP) begin
            if (value < sb.link_count[link][field] ||
                value > sb.link_count[link][field] + sb.not_up_maybe[link])
              fail($sformatf(
                   "link %0d field %0d reads %0d, expected %0d to %0d",
                   link,
                   field,
                   value,
                   sb.link_count[link][field],
                   sb.link_count[link][field] + sb.not_up_maybe[link]
                   ));
            header_total += int'(value);
            not_up_total += int'(value);
          end else if (value != sb.link_count[link][field]) begin
            fail($sformatf(
                 "link %0d field %0d reads %0d, expected %0d",
                 link,
                 field,
                 value,
                 sb.link_count[link][field]
                 ));
          end
        end
        header_total += int'(sb.link_count[link][FIELD_HEADER] + sb.link_count[link][FIELD_ELASTIC]);
        crc_total += int'(sb.link_count[link][FIELD_CRC]);
        out_extra = 0;
        for (int c = 0; c < CLASSES && check_class_counters; c++) begin
          read_count(COUNT_OUT_CELLS + 16'(64 * link + 8 * c), value);
          if (value < sb.out_cells[link][c] ||
              value > sb.out_cells[link][c] + sb.out_cells_maybe[link])
            fail($sformatf(
                 "OUT_CELLS of output %0d class %0d reads %0d, expected %0d to %0d",
                 link,
                 c,
                 value,
                 sb.out_cells[link][c],
                 sb.out_cells[link][c] + sb.out_cells_maybe[link]
                 ));
          else out_extra += int'(value - sb.out_cells[link][c]);
          read_count(COUNT_OUT_REFUSED + 16'(64 * link + 8 * c), value);
          if (value < sb.copies_refused[link][c] ||
              value > sb.copies_refused[link][c] + sb.refused_maybe[link][c])
            fail($sformatf(
                 "OUT_REFUSED of output %0d class %0d reads %0d, expected %0d to %0d",
                 link,
                 c,
                 value,
                 sb.copies_refused[link][c],
                 sb.copies_refused[link][c] + sb.refused_maybe[link][c]
                 ));
          read_count(COUNT_OUT_FULL + 16'(64 * link + 8 * c), value);
          if (value != sb.out_full[link][c])
            fail($sformatf(
                 "OUT_FULL_DROP of output %0d class %0d reads %0d, expected %0d",
                 link,
                 c,
                 value,
                 sb.out_full[link][c]
                 ));
        end
        if (out_extra > sb.out_cells_maybe[link])
          fail($sformatf(
               "OUT_CELLS of output %0d reads %0d cells above the model, at most %0d allowed",
               link,
               out_extra,
               sb.out_cells_maybe[link]
               ));
      end

      // Chip counters
      apb.read(REG_HDR_DROP, data);
      if (data != 32'(header_total))
        fail($sformatf("HDR_DROP reads %0d, link counters sum to %0d", data, header_total));
      total_entry_drops = 0;
      for (int link = 0; link < num_links; link++)
        total_entry_drops += sb.link_count[link][FIELD_ENTRY_DROP];
      apb.expect_read(REG_ENTRY_DROP, 32'(total_entry_drops));

      // Error status: bit 3 is left out where only route drops occurred,
      // because the chapters differ on whether they set it
      expected_err = '0;
      expected_err[ERR_HEADER] = sb.header_drops > 0;
      expected_err[ERR_LEFT_UP] = 1'b1;
      expected_err[ERR_CRC] = crc_total > 0;
      expected_err[ERR_ENTRY] = 1'b0;
      expected_err[ERR_FULL] = sb.full_lost > 0;
      expected_err[ERR_NOT_UP] = not_up_total > 0;
      expected_err[ERR_TABLE_CMD] = table_error_expected;
      expected_err[ERR_NO_ALLOW] = no_allow_total > 0;
      err_mask = 32'hFFFF_FFFF;
      if (total_entry_drops > 0) err_mask[ERR_ENTRY] = 1'b0;
      if (sb.full_drop_allowed) err_mask[ERR_FULL] = 1'b0;
      apb.read(REG_ERR_STATUS, data);
      if ((data & err_mask) != (expected_err & err_mask))
        fail($sformatf(
             "ERR_STATUS reads %h, expected %h under mask %h", data, expected_err, err_mask));
      if (top_vif.irq !== (data != 0))
        fail($sformatf("irq is %b with ERR_STATUS %h", top_vif.irq, data));
      apb.write(REG_ERR_STATUS, data);
      apb.expect_read(REG_ERR_STATUS, 32'h0);
      run(4);
      if (top_vif.irq !== 1'b0) fail("irq stays high after ERR_STATUS is cleared");
    endtask

    // Final judgement
    task finish();
      int total;
      check_counters();
      total = errors + sb.errors + apb.errors;
      for (int link = 0; link < num_links; link++) total += fi[link].errors;
      $display(
          "[%0d] %s: %0d unicast and %0d multicast cells delivered, %0d lost as allowed; %0d entries switched, %0d delivered; %0d header drops, %0d entry drops",
          now(), test_name, sb.unicast_delivered, sb.mcast_delivered, sb.cells_lost,
          sb.entries_switched, sb.entries_delivered, sb.header_drops, sb.entry_drops);
      if (total != 0) begin
        $error("%s: %0d errors (testbench %0d, scoreboard %0d, APB %0d)", test_name, total, errors,
               sb.errors, apb.errors);
        $fatal(1, "TEST FAILED");
      end
      $display("TEST PASSED");
    endtask
  endclass

endpackage
