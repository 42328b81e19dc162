// Fabric reference model and scoreboard

package ats_fabric_sb_pkg;
  import ats_pkg::*;
  import ats_fabric_pkg::*;

  // What the fabric does with a host packet, from the configuration
  class ats_fab_model;
    int num_fi;
    int num_planes;
    logic [7:0] port_map[64];
    logic [63:0] group_members[int];

    function new(int num_fi, int num_planes);
      this.num_fi = num_fi;
      this.num_planes = num_planes;
      foreach (port_map[i]) port_map[i] = PORT_MAP_IDENTITY;
    endfunction

    // Drop rules of the host ports
    function bit accepts(ats_fab_packet pkt, output string reason);
      reason = "";
      if (pkt.kind == PKT_KEEP_ZERO) reason = "a transfer with tkeep zero";
      else if (pkt.kind == PKT_KEEP_HOLE) reason = "tkeep not contiguous";
      else if (pkt.kind == PKT_MID_PARTIAL) reason = "a non-last transfer without full tkeep";
      else if (pkt.length < MIN_PACKET_BYTES) reason = "shorter than 64 bytes";
      else if (pkt.length > MAX_PACKET_BYTES) reason = "longer than 9,216 bytes";
      else if (!pkt.mcast && pkt.dest >= num_fi) reason = "unicast destination at or above NUM_FI";
      return reason == "";
    endfunction

    function int egress_port(int fi, int src_port);
      return int'(port_map[fi][2*src_port+:2]);
    endfunction

    // FIs that receive a copy
    function void targets(ats_fab_packet pkt, ref int fis[$]);
      fis.delete();
      if (!pkt.mcast) begin
        fis.push_back(pkt.dest);
      end else if (group_members.exists(pkt.dest)) begin
        for (int fi = 0; fi < num_fi; fi++) if (group_members[pkt.dest][fi]) fis.push_back(fi);
      end
    endfunction

    function logic [15:0] egress_user(ats_fab_packet pkt);
      return {4'h0, pkt.mcast, 2'(pkt.src_port), 6'(pkt.src_fi), 3'(pkt.traffic_class)};
    endfunction

    // Cells taken by a segment of the given packets
    function int cells_for(int lengths[$]);
      int chunks;
      chunks = 0;
      foreach (lengths[i]) chunks += (lengths[i] + 15) / 16;
      return (chunks + CELL_PAYLOAD_CHUNKS - 1) / CELL_PAYLOAD_CHUNKS;
    endfunction
  endclass

  // One copy of a packet that one FI should deliver
  class ats_fab_expect;
    ats_fab_packet pkt;
    int fi;
    int port;
    bit delivered;
    longint deliver_cycle;
    longint latency;
    longint ideal_latency;
  endclass

  // Loss allowed around a link fault: packets to or from the FI whose last
  // transfer was taken from window_lead cycles before the fault to
  // window_margin cycles after the link came back
  typedef struct {
    int fi;
    longint from;
    longint to_cycle;
  } link_window_t;

  typedef class ats_fab_scoreboard;

  // Passes what the host sources sent on to the scoreboard
  class ats_fab_sb_ingress extends ats_fab_ingress_listener;
    ats_fab_scoreboard sb;

    function new(ats_fab_scoreboard sb);
      this.sb = sb;
    endfunction

    virtual function void packet_sent(ats_fab_packet pkt);
      sb.packet_sent(pkt);
    endfunction
  endclass

  // A cell that entered a PE intact, waiting for the copy its output sends.
  // The unicast cells its output still held at its arrival, and the cells
  // that output started in the 1,000 cycles before, are kept for the report.
  // Multicast copies are not counted there, because a refused copy is known
  // only once a later copy of its flow leaves.
  typedef struct {
    int plane;
    int out_link;
    int src_fi;
    int traffic_class;
    bit mcast;
    int dest;
    int seq;
    longint cycle_in;
    longint cycle_passed;
    int held_class;
    int held_output;
    int sent_recent;
    ats_fab_cell_record record;
  } pe_cell_t;

  // A cell that a PE held toward an output link when that link lost lock
  typedef struct {
    int plane;
    int out_link;
    longint cycle;
    ats_fab_cell_record record;
    bit exposed;
  } pe_held_t;

  // Output starts more than one phase slot apart while a unicast copy that
  // arrived 50 or more cycles before the missed slot was waiting
  typedef struct {
    int plane;
    int out_link;
    longint from;
    longint to_cycle;
  } pe_gap_t;

  typedef struct {
    longint cycle_in;
    longint cycle_out;
    int traffic_class;
  } pe_sent_t;

  // Black-box trace of every PE. Each intact cell that a link model passes
  // into a PE is expected on the output link of its destination (unicast) or
  // of every member of its group (multicast). Cells of one input flow leave
  // an output in order, so a copy whose later flow mates leave first has
  // vanished inside the PE, and a copy still waiting at the end never left.
  class ats_fab_pe_trace extends ats_fab_cell_listener;
    ats_fab_model model;
    pe_cell_t waiting[string][$];
    pe_cell_t vanished[$];
    pe_gap_t gaps[$];
    pe_held_t held_at_loss[$];
    pe_sent_t unicast_sent[int][$];
    int cells_arrived[8];
    int copies_sent[8];
    int copies_unmatched[8];
    local string unicast_keys[int][$];
    local int held_output[int];
    local int held_class[int];
    local longint starts[int][$];

    // Unicast cells held by each output, the most in the current 1,000
    // cycles and in the whole run by class, and one line per plane for each
    // 1,000 cycles
    local int held_most[int];
    int class_most[int];
    local int started_by_class[int];
    local longint sample_due;
    string timeline[$];

    function new(ats_fab_model model);
      this.model = model;
    endfunction

    static function string key_of(int plane, int out_link, int src_fi, int traffic_class,
                                  bit mcast);
      return $sformatf("%0d/%0d/%0d/%0d/%0d", plane, out_link, src_fi, traffic_class, mcast);
    endfunction

    static function int output_of(int plane, int out_link);
      return 64 * plane + out_link;
    endfunction

    local function void hold(pe_cell_t item, int step);
      int out_index;
      out_index = output_of(item.plane, item.out_link);
      if (item.mcast) return;
      if (!held_output.exists(out_index)) held_output[out_index] = 0;
      if (!held_class.exists(8 * out_index + item.traffic_class)) held_class[8*out_index+item.traffic_class] = 0;
      held_output[out_index] += step;
      held_class[8*out_index+item.traffic_class] += step;
      if (!held_most.exists(out_index) || held_output[out_index] > held_most[out_index])
        held_most[out_index] = held_output[out_index];
      if (!class_most.exists(8 * out_index + item.traffic_class) ||
          held_class[8*out_index+item.traffic_class] > class_most[8*out_index+item.traffic_class])
        class_most[8*out_index+item.traffic_class] = held_class[8*out_index+item.traffic_class];
    endfunction

    // Write the copies each output holds now and held at most since the
    // last sample
    local function void sample(longint cycle);
      if (cycle < sample_due) return;
      sample_due = cycle - cycle % 1000 + 1000;
      for (int plane = 0; plane < model.num_planes; plane++) begin
        string line;
        line = $sformatf("pe%0d at cycle %0d, unicast cells held by output (most in the last 1,000 cycles):",
                         plane, cycle);
        for (int link = 0; link < model.num_fi; link++) begin
          int index;
          index = output_of(plane, link);
          line = {line, $sformatf(" %0d (%0d)", held_output.exists(index) ? held_output[index] : 0,
                                  held_most.exists(index) ? held_most[index] : 0)};
          if (held_output.exists(index)) held_most[index] = held_output[index];
        end
        timeline.push_back(line);

        // Cells each output started since the last sample, by cast and class
        for (int link = 0; link < model.num_fi; link++) begin
          int index;
          int total;
          index = output_of(plane, link);
          line = $sformatf("pe%0d output link %0d started by class, unicast then multicast:", plane, link);
          total = 0;
          for (int k = 0; k < 16; k++) begin
            int count;
            count = started_by_class.exists(16 * index + k) ? started_by_class[16*index+k] : 0;
            total += count;
            line = {line, $sformatf("%s %0d", k == 8 ? " |" : "", count)};
            started_by_class[16*index+k] = 0;
          end
          if (total > 0) timeline.push_back(line);
        end
      end
    endfunction

    local function void queue_copy(pe_cell_t item);
      string key;
      int out_index;
      out_index = output_of(item.plane, item.out_link);
      key = key_of(item.plane, item.out_link, item.src_fi, item.traffic_class, item.mcast);
      if (!waiting.exists(key) && !item.mcast) unicast_keys[out_index].push_back(key);
      item.held_output = held_output.exists(out_index) ? held_output[out_index] : 0;
      item.held_class = held_class.exists(8 * out_index + item.traffic_class) ?
          held_class[8*out_index+item.traffic_class] : 0;
      item.sent_recent = starts.exists(out_index) ? starts[out_index].size() : 0;
      waiting[key].push_back(item);
      hold(item, 1);
    endfunction

    virtual function void cell_arrived(int fi, int plane, ats_fab_cell_record record,
                                       longint cycle);
      header_fields_t h;
      pe_cell_t item;
      h = record.header();
      if (h.cell_type != 1 && h.cell_type != 2) return;
      cells_arrived[plane]++;
      sample(cycle);
      item.plane = plane;
      item.src_fi = h.src_fi;
      item.traffic_class = h.traffic_class;
      item.mcast = (h.cell_type == 2);
      item.dest = h.dest;
      item.seq = h.seq;
      item.cycle_in = cycle;
      item.cycle_passed = -1;
      item.record = record;
      if (!item.mcast) begin
        item.out_link = h.dest;
        queue_copy(item);
      end else if (model.group_members.exists(h.dest)) begin
        for (int m = 0; m < model.num_fi; m++) begin
          if (!model.group_members[h.dest][m]) continue;
          item.out_link = m;
          queue_copy(item);
        end
      end
    endfunction

    // Oldest unicast copy still waiting for an output
    local function longint oldest_unicast(int out_index);
      longint oldest;
      oldest = -1;
      if (!unicast_keys.exists(out_index)) return oldest;
      foreach (unicast_keys[out_index][k]) begin
        string key;
        key = unicast_keys[out_index][k];
        if (waiting[key].size() == 0) continue;
        if (oldest < 0 || waiting[key][0].cycle_in < oldest) oldest = waiting[key][0].cycle_in;
      end
      return oldest;
    endfunction

    local function void note_start(int out_index, int plane, int out_link, longint cycle);
      longint oldest;
      if (starts.exists(out_index) && starts[out_index].size() > 0) begin
        longint last;
        last = starts[out_index][$];
        oldest = oldest_unicast(out_index);
        if (cycle - last > 9 && oldest >= 0 && oldest + 50 <= last + 9) begin
          pe_gap_t gap;
          gap.plane = plane;
          gap.out_link = out_link;
          gap.from = last;
          gap.to_cycle = cycle;
          gaps.push_back(gap);
        end
      end
      starts[out_index].push_back(cycle);
      while (starts[out_index][0] < cycle - 1000) void'(starts[out_index].pop_front());
    endfunction

    virtual function void cell_sent(int fi, int plane, logic [127:0] header, longint cycle);
      header_fields_t h;
      string key;
      int index;
      int out_index;
      h = decode_header(header);
      if (h.cell_type != 1 && h.cell_type != 2) return;
      copies_sent[plane]++;
      out_index = output_of(plane, fi);
      note_start(out_index, plane, fi, cycle);
      begin
        int class_key;
        class_key = 16 * out_index + 8 * (h.cell_type == 2) + h.traffic_class;
        if (!started_by_class.exists(class_key)) started_by_class[class_key] = 0;
        started_by_class[class_key]++;
      end
      key = key_of(plane, fi, h.src_fi, h.traffic_class, h.cell_type == 2);
      index = -1;
      if (waiting.exists(key)) begin
        foreach (waiting[key][i]) begin
          if (waiting[key][i].seq == h.seq && (h.cell_type == 1 || waiting[key][i].dest == h.dest)) begin
            index = i;
            break;
          end
        end
      end
      if (index < 0) begin
        copies_unmatched[plane]++;
        return;
      end
      for (int i = 0; i < index; i++) begin
        pe_cell_t item;
        item = waiting[key].pop_front();
        item.cycle_passed = cycle;
        vanished.push_back(item);
        hold(item, -1);
      end
      begin
        pe_cell_t item;
        pe_sent_t sent;
        item = waiting[key].pop_front();
        hold(item, -1);
        if (!item.mcast) begin
          sent.cycle_in = item.cycle_in;
          sent.cycle_out = cycle;
          sent.traffic_class = item.traffic_class;
          unicast_sent[out_index].push_back(sent);
        end
      end
    endfunction

    // Note the cells waiting for the output of a link that loses lock. The
    // up and down lanes of a link lose lock in the same cycle, and a
    // multicast cell waits once for each member, so each cell is noted once.
    virtual function void link_lost(int fi, int plane, longint cycle);
      foreach (waiting[key]) begin
        foreach (waiting[key][i]) begin
          pe_held_t held;
          bit known;
          if (waiting[key][i].plane != plane || waiting[key][i].out_link != fi) continue;
          known = 1'b0;
          for (int k = held_at_loss.size() - 1; k >= 0 && held_at_loss[k].cycle == cycle; k--)
            if (held_at_loss[k].record == waiting[key][i].record) known = 1'b1;
          if (known) continue;
          held.plane = plane;
          held.out_link = fi;
          held.cycle = cycle;
          held.record = waiting[key][i].record;
          held.exposed = 1'b0;
          held_at_loss.push_back(held);
        end
      end
    endfunction

    // Every copy not sent: the vanished ones, then those still waiting
    function void not_sent(ref pe_cell_t cells[$]);
      cells = vanished;
      foreach (waiting[key]) foreach (waiting[key][i]) cells.push_back(waiting[key][i]);
    endfunction

    // A sent unicast copy that had waited 50 cycles at the missed slot of a
    // gap and was still waiting at its end, or -1
    function int idle_witness(pe_gap_t gap);
      int out_index;
      out_index = output_of(gap.plane, gap.out_link);
      foreach (unicast_sent[out_index][i])
        if (unicast_sent[out_index][i].cycle_in + 50 <= gap.from + 9 &&
            unicast_sent[out_index][i].cycle_out >= gap.to_cycle)
          return i;
      return -1;
    endfunction

    static function string describe(pe_cell_t item);
      return $sformatf(
          "pe%0d %s cell fi%0d c%0d %s%0d seq %0d into the PE at cycle %0d, %s on output link %0d, which then held %0d unicast cells (%0d of the class) and had started %0d cells in the 1,000 cycles before",
          item.plane, item.mcast ? "multicast" : "unicast", item.src_fi, item.traffic_class,
          item.mcast ? "group " : "to fi", item.dest, item.seq, item.cycle_in,
          item.cycle_passed >= 0 ? $sformatf("passed over at cycle %0d", item.cycle_passed) :
          "never sent", item.out_link, item.held_output, item.held_class, item.sent_recent);
    endfunction
  endclass

  class ats_fab_scoreboard extends ats_fab_egress_listener;
    ats_fab_model model;
    ats_fab_sb_ingress ingress;
    string name;
    int verbose;

    ats_fab_expect flows[string][$];
    ats_fab_expect copies[int unsigned][$];
    ats_fab_packet packets[int unsigned];
    ats_fab_packet streams[string][$];
    ats_fab_expect missing[$];
    ats_fab_expect delivered_log[$];
    link_window_t windows[$];
    int unidentified[string];
    longint window_margin;
    longint window_lead;
    longint oq_free[int];
    ats_fab_pe_trace pe_trace;

    int packets_sent;
    int packets_accepted;
    int packets_dropped;
    int copies_expected;
    int copies_delivered;
    int copies_flushed;
    int mismatches;
    int losses_allowed;
    int losses_unallowed;
    longint bytes_delivered;
    int drops_per_fi[64];

    function new(string name, ats_fab_model model);
      this.name = name;
      this.model = model;
      ingress = new(this);
      window_margin = 2000;
      window_lead = 4000;
    endfunction

    // Mismatches by kind: data, tuser, port, order, duplicate, misrouted,
    // unknown and lost
    int kinds[string];

    function void mismatch(string kind, string text);
      mismatches++;
      if (!kinds.exists(kind)) kinds[kind] = 0;
      kinds[kind]++;
      $display("SB %s mismatch (%s): %s", name, kind, text);
    endfunction

    function int count_of(string kind);
      return kinds.exists(kind) ? kinds[kind] : 0;
    endfunction

    // A multicast flow is also split by group, because the specification
    // sends each group's segments over a plane of its own and promises no
    // order between groups
    static function string flow_key(int fi, ats_fab_packet pkt);
      return $sformatf("%0d/%0d/%0d/%0d/%0d/%0d", fi, pkt.src_fi, pkt.src_port, pkt.traffic_class,
                       pkt.mcast, pkt.mcast ? pkt.dest : 0);
    endfunction

    static function string stream_key(int src_fi, int src_port, int dest, int traffic_class,
                                      bit mcast);
      return $sformatf("%0d/%0d/%0d/%0d/%0d", src_fi, src_port, dest, traffic_class, mcast);
    endfunction

    // Host port accepted the last transfer of a packet
    function void packet_sent(ats_fab_packet pkt);
      string reason;
      string skey;
      string fkey;
      int fis[$];
      packets_sent++;
      if (!model.accepts(pkt, reason)) begin
        packets_dropped++;
        drops_per_fi[pkt.src_fi]++;
        if (verbose > 1) $display("SB %s: %s is dropped (%s)", name, pkt.describe(), reason);
        return;
      end
      packets_accepted++;
      packets[pkt.id] = pkt;
      skey = stream_key(pkt.src_fi, pkt.src_port, pkt.dest, pkt.traffic_class, pkt.mcast);
      pkt.stream_index = streams.exists(skey) ? streams[skey].size() : 0;
      streams[skey].push_back(pkt);
      model.targets(pkt, fis);
      foreach (fis[i]) begin
        ats_fab_expect copy;
        int key;
        longint start;
        copy = new();
        copy.pkt = pkt;
        copy.fi = fis[i];
        copy.port = model.egress_port(fis[i], pkt.src_port);

        // Ideal output-queued switch: the copy leaves its output port in
        // arrival order at one transfer per cycle
        key = copy.fi * PORTS + copy.port;
        if (!oq_free.exists(key)) oq_free[key] = 0;
        start = (oq_free[key] > pkt.done_cycle) ? oq_free[key] : pkt.done_cycle;
        oq_free[key] = start + pkt.beats();
        copy.ideal_latency = oq_free[key] - pkt.done_cycle;

        fkey = flow_key(copy.fi, pkt);
        flows[fkey].push_back(copy);
        copies[pkt.id].push_back(copy);
        copies_expected++;
      end
    endfunction

    local function bit same_data(ats_fab_packet pkt, ats_fab_rx_packet rx, output string text);
      text = "";
      if (rx.data.size() != pkt.beats()) begin
        text = $sformatf(
            "%0d transfers, expected %0d (%0d bytes, expected %0d)",
            rx.data.size(),
            pkt.beats(),
            rx.length,
            pkt.length
        );
        return 1'b0;
      end
      for (int b = 0; b < rx.data.size(); b++) begin
        logic [511:0] expected;
        logic [ 63:0] keep;
        expected = pkt.beat_data(b);
        keep = pkt.beat_keep(b);
        if (rx.keep[b] !== keep) begin
          text = $sformatf("transfer %0d tkeep %h, expected %h", b, rx.keep[b], keep);
          return 1'b0;
        end
        for (int i = 0; i < 64; i++) begin
          if (keep[i] && rx.data[b][8*i+:8] !== expected[8*i+:8]) begin
            text = $sformatf("byte %0d is %h, expected %h", 64 * b + i, rx.data[b][8*i+:8],
                             expected[8*i+:8]);
            return 1'b0;
          end
        end
      end
      return 1'b1;
    endfunction

    // Host port delivered a packet
    virtual function void packet_received(ats_fab_rx_packet rx);
      int unsigned id;
      ats_fab_packet pkt;
      string key;
      string text;
      int index;
      logic [15:0] user;

      id = rx.id();
      if (!packets.exists(id)) begin
        mismatch("unknown", $sformatf(
                 "fi%0d port %0d delivered an unknown packet (id %h, %0d bytes, tuser %h)",
                 rx.fi,
                 rx.port,
                 id,
                 rx.length,
                 rx.user
                 ));
        return;
      end
      pkt  = packets[id];
      user = model.egress_user(pkt);
      if (rx.user !== user)
        mismatch("tuser", $sformatf(
                 "%s at fi%0d: tuser %h, expected %h", pkt.describe(), rx.fi, rx.user, user));

      // Find the copy in its flow; every copy ahead of it was skipped
      key   = flow_key(rx.fi, pkt);
      index = -1;
      if (flows.exists(key)) begin
        for (int i = 0; i < flows[key].size(); i++) begin
          if (flows[key][i].pkt.id == id) begin
            index = i;
            break;
          end
        end
      end
      if (index < 0) begin
        int late;
        late = -1;
        foreach (missing[i]) if (missing[i].pkt.id == id && missing[i].fi == rx.fi) late = i;
        if (late >= 0) begin
          mismatch("order", $sformatf(
                   "%s at fi%0d arrived after a later packet of its flow", pkt.describe(), rx.fi));
          accept(missing[late], rx);
          missing.delete(late);
        end else if (copies.exists(id) && has_delivered(id, rx.fi))
          mismatch("duplicate", $sformatf("%s delivered twice at fi%0d", pkt.describe(), rx.fi));
        else
          mismatch("misrouted", $sformatf(
                   "%s delivered at fi%0d, which expects no copy", pkt.describe(), rx.fi));
        return;
      end
      for (int i = 0; i < index; i++) missing.push_back(flows[key][i]);
      begin
        ats_fab_expect copy;
        copy = flows[key][index];
        for (int i = 0; i <= index; i++) flows[key].delete(0);
        accept(copy, rx);
      end
    endfunction

    // Check and log a copy that arrived
    local function void accept(ats_fab_expect copy, ats_fab_rx_packet rx);
      ats_fab_packet pkt;
      string text;
      pkt = copy.pkt;
      begin
        copy.delivered = 1'b1;
        copy.deliver_cycle = rx.last_cycle;
        copy.latency = rx.last_cycle - pkt.done_cycle;
        if (rx.port != copy.port)
          mismatch("port", $sformatf(
                   "%s left fi%0d on port %0d, expected port %0d",
                   pkt.describe(),
                   rx.fi,
                   rx.port,
                   copy.port
                   ));
        if (!same_data(pkt, rx, text))
          mismatch("data", $sformatf("%s at fi%0d: %s", pkt.describe(), rx.fi, text));
        copies_delivered++;
        bytes_delivered += rx.length;
        delivered_log.push_back(copy);
        if (verbose > 1)
          $display(
              "SB %s: %s delivered at fi%0d port %0d after %0d cycles",
              name,
              pkt.describe(),
              rx.fi,
              rx.port,
              copy.latency
          );
      end
    endfunction

    local function bit has_delivered(int unsigned id, int fi);
      for (int i = 0; i < copies[id].size(); i++)
      if (copies[id][i].fi == fi && copies[id][i].delivered) return 1'b1;
      return 1'b0;
    endfunction

    // Outstanding copies, delivered or not
    function int outstanding();
      int count;
      count = 0;
      foreach (flows[key]) count += flows[key].size();
      return count;
    endfunction

    // Forget every copy still in flight, as a reset of the whole fabric does
    function void flush(string reason);
      int count;
      count = outstanding() + missing.size();
      foreach (flows[key]) flows[key].delete();
      missing.delete();
      copies_flushed += count;
      $display("SB %s: %0d copies in flight dropped by %s", name, count, reason);
    endfunction

    // A faulted cell allows the loss of the packets its chunks belong to and
    // of their neighbours in the segment stream, which may hold chunks that
    // name no packet
    function void expose_cell(ats_fab_cell_record record, string where, string fault = "");
      int unsigned ids[$];
      header_fields_t h;
      int found;
      h = record.header();
      record.chunk_ids(ids);
      found = 0;
      foreach (ids[i]) begin
        ats_fab_packet pkt;
        string skey;
        if (!packets.exists(ids[i])) continue;
        pkt = packets[ids[i]];
        found++;
        skey = stream_key(pkt.src_fi, pkt.src_port, pkt.dest, pkt.traffic_class, pkt.mcast);
        for (int j = pkt.stream_index - 1; j <= pkt.stream_index + 1; j++) begin
          if (j >= 0 && j < streams[skey].size()) begin
            streams[skey][j].exposed = 1'b1;
            streams[skey][j].exposed_by = $sformatf("cell %s on %s", fault == "" ? record.fault : fault,
                                                    where);
          end
        end
      end
      if (found == 0) begin
        string skey;
        skey = stream_key(h.src_fi, h.src_port, h.dest, h.traffic_class, h.cell_type == 2);
        if (!unidentified.exists(skey)) unidentified[skey] = 0;
        unidentified[skey]++;
      end
    endfunction

    // Multicast cells that the PEs counted as refused toward an FI, keyed
    // 8 x FI + class. A lost multicast copy there is allowed while the
    // cells it fills alone fit in what is left.
    longint refused_cells[int];

    function void allow_refused(int fi, int traffic_class, longint cells);
      refused_cells[8*fi+traffic_class] = cells;
    endfunction

    static function int lone_cells(int length);
      return ((length + 15) / 16 + CELL_PAYLOAD_CHUNKS - 1) / CELL_PAYLOAD_CHUNKS;
    endfunction

    // Cells of the multicast copies of one class not delivered at an FI
    function longint missing_mcast_cells(int fi, int traffic_class);
      longint total;
      total = 0;
      foreach (missing[i])
      if (missing[i].fi == fi && missing[i].pkt.mcast && missing[i].pkt.traffic_class == traffic_class)
        total += lone_cells(missing[i].pkt.length);
      foreach (flows[key])
      for (int i = 0; i < flows[key].size(); i++)
      if (flows[key][i].fi == fi && flows[key][i].pkt.mcast &&
          flows[key][i].pkt.traffic_class == traffic_class)
        total += lone_cells(flows[key][i].pkt.length);
      return total;
    endfunction

    function void expose_link(int fi, longint from, longint to_cycle);
      link_window_t window;
      window.fi = fi;
      window.from = from;
      window.to_cycle = to_cycle;
      windows.push_back(window);
    endfunction

    // A PE drops the cells it holds for an output whose link goes down, so
    // every cell the trace saw waiting for such an output when its link lost
    // lock inside a window is exposed, whatever its host transfer time
    local function void expose_held();
      if (pe_trace == null) return;
      foreach (windows[w]) begin
        int count;
        count = 0;
        foreach (pe_trace.held_at_loss[k]) begin
          pe_held_t held;
          held = pe_trace.held_at_loss[k];
          if (held.cycle < windows[w].from || held.cycle > windows[w].to_cycle) continue;
          if (windows[w].fi >= 0 && held.out_link != windows[w].fi) continue;
          count++;
          if (held.exposed) continue;
          expose_cell(held.record, $sformatf("pe%0d output link %0d at cycle %0d", held.plane,
                                             held.out_link, held.cycle), "held");
          pe_trace.held_at_loss[k].exposed = 1'b1;
        end
        $display("SB %s: %s down from cycle %0d to %0d, %0d cells held in a PE for it exposed",
                 name, windows[w].fi < 0 ? "every link" : $sformatf("link of fi%0d", windows[w].fi),
                 windows[w].from, windows[w].to_cycle, count);
      end
    endfunction

    local function bit loss_allowed(ats_fab_expect copy, output string why);
      ats_fab_packet pkt;
      string skey;
      int fis[$];
      pkt = copy.pkt;
      why = "";
      if (pkt.exposed) begin
        why = pkt.exposed_by;
        return 1'b1;
      end
      model.targets(pkt, fis);
      foreach (windows[w]) begin
        bit touches;
        touches = (windows[w].fi < 0) || (pkt.src_fi == windows[w].fi);
        foreach (fis[i]) if (fis[i] == windows[w].fi) touches = 1'b1;
        if (touches && pkt.done_cycle >= windows[w].from - window_lead &&
            pkt.done_cycle <= windows[w].to_cycle + window_margin) begin
          why = $sformatf(
              "link of fi%0d down from cycle %0d to %0d",
              windows[w].fi,
              windows[w].from,
              windows[w].to_cycle
          );
          return 1'b1;
        end
      end
      // Refused cells are spent only on copies that no window covers
      if (pkt.mcast && refused_cells.exists(8 * copy.fi + pkt.traffic_class)) begin
        int cells;
        cells = lone_cells(pkt.length);
        if (refused_cells[8*copy.fi+pkt.traffic_class] >= cells) begin
          refused_cells[8*copy.fi+pkt.traffic_class] -= cells;
          why = "a copy the PEs counted as refused";
          return 1'b1;
        end
      end
      skey = stream_key(pkt.src_fi, pkt.src_port, pkt.dest, pkt.traffic_class, pkt.mcast);
      if (unidentified.exists(skey) && unidentified[skey] > 0) begin
        unidentified[skey]--;
        why = "a faulted cell whose chunks named no packet";
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Bytes of one source port's copies delivered at an FI in [from, to_cycle)
    function longint delivered_bytes(int src_fi, int src_port, int fi, longint from,
                                     longint to_cycle);
      longint total;
      total = 0;
      foreach (delivered_log[k]) begin
        if (delivered_log[k].pkt.src_fi != src_fi || delivered_log[k].pkt.src_port != src_port)
          continue;
        if (delivered_log[k].fi != fi) continue;
        if (delivered_log[k].deliver_cycle >= from && delivered_log[k].deliver_cycle < to_cycle)
          total += delivered_log[k].pkt.length;
      end
      return total;
    endfunction

    // Judge every copy not delivered; returns the mismatch count
    function int final_check();
      ats_fab_expect lost[$];
      string why;
      expose_held();
      lost = missing;
      foreach (flows[key])
      for (int i = 0; i < flows[key].size(); i++) lost.push_back(flows[key][i]);
      foreach (lost[i]) begin
        if (loss_allowed(lost[i], why)) begin
          losses_allowed++;
          if (verbose > 0)
            $display(
                "SB %s: %s lost at fi%0d, allowed by %s",
                name,
                lost[i].pkt.describe(),
                lost[i].fi,
                why
            );
        end else begin
          losses_unallowed++;
          mismatch("lost", $sformatf(
                   "%s never delivered at fi%0d port %0d (transfers from cycle %0d to %0d)",
                   lost[i].pkt.describe(),
                   lost[i].fi,
                   lost[i].port,
                   lost[i].pkt.first_cycle,
                   lost[i].pkt.done_cycle
                   ));
        end
      end
      $display(
          "SB %s: %0d sent, %0d dropped at the host ports, %0d copies expected, %0d delivered, %0d flushed by reset, %0d lost as allowed, %0d lost unallowed, %0d mismatches",
          name, packets_sent, packets_dropped, copies_expected, copies_delivered, copies_flushed,
          losses_allowed, losses_unallowed, mismatches);
      return mismatches;
    endfunction
  endclass

endpackage
