// PE top testbench models

package ats_pe_top_pkg;
  import ats_pkg::pcs_beat_t;
  import ats_fabric_pkg::*;

  // Sized for the largest build, with at least 16 links for the smaller ones
`ifdef ATS_PE_TOP_LINKS
  localparam int TB_LINKS = (`ATS_PE_TOP_LINKS > 16) ? `ATS_PE_TOP_LINKS : 16;
`else
  localparam int TB_LINKS = 16;
`endif
  localparam int CLASSES = 8;
  localparam int BEATS = 8;
  localparam int FRAME = 33;
  localparam int CONTROL_SLOT = 32;
  localparam int SILENCE_LIMIT = 48;
  localparam int IDLE_RULE_CYCLES = 50;
  localparam int COUNT_MOD = 16384;

  // Cell types
  localparam int TYPE_UNICAST = 1;
  localparam int TYPE_MULTICAST = 2;

  // Entry types
  localparam int ENTRY_EMPTY = 0;
  localparam int ENTRY_HELLO = 1;
  localparam int ENTRY_PAUSE = 2;
  localparam int ENTRY_REACH = 3;
  localparam int ENTRY_ALLOW = 4;
  localparam int ENTRY_FIRST_ADDRESSED = 8;

  // Link counter fields
  localparam int FIELD_CELLS_TX = 0;
  localparam int FIELD_CELLS_RX = 1;
  localparam int FIELD_CONTROL_TX = 2;
  localparam int FIELD_CONTROL_RX = 3;
  localparam int FIELD_CRC = 4;
  localparam int FIELD_LEFT_UP = 5;
  localparam int FIELD_ENTRY_DROP = 6;
  localparam int FIELD_HEADER = 7;
  localparam int FIELD_ELASTIC = 8;
  localparam int FIELD_NOT_UP = 9;
  localparam int FIELD_FULL = 10;
  localparam int FIELD_NO_ALLOW = 11;
  localparam int FIELD_PAUSE_CHANGES = 12;
  localparam int LINK_FIELDS = 13;

  // Counter arrays and error bits of the PE
  localparam logic [15:0] COUNT_LINK_BASE = 16'h1000;
  localparam logic [15:0] COUNT_OUT_CELLS = 16'h4000;
  localparam logic [15:0] COUNT_OUT_REFUSED = 16'h5000;
  localparam logic [15:0] COUNT_OUT_FULL = 16'h6000;
  localparam int ERR_HEADER = 0;
  localparam int ERR_LEFT_UP = 1;
  localparam int ERR_CRC = 2;
  localparam int ERR_ENTRY = 3;
  localparam int ERR_FULL = 4;
  localparam int ERR_NOT_UP = 5;
  localparam int ERR_TABLE_CMD = 6;
  localparam int ERR_CRC_LIMIT = 7;
  localparam int ERR_NO_ALLOW = 8;

  // Modulo that stays positive
  function automatic int wrap(longint value, int modulus);
    longint r;
    r = value % modulus;
    return int'(r < 0 ? r + modulus : r);
  endfunction

  // Payload chunk c of a cell, by beat and half
  function automatic void put_chunk(ref logic [255:0] beats[BEATS], input int c,
                                    input logic [127:0] value);
    int b;
    b = (c + 1) / 2;
    if (c % 2 == 1) beats[b][127:0] = value;
    else beats[b][255:128] = value;
  endfunction

  function automatic logic [55:0] make_entry(int entry_type, logic [51:0] body);
    return {4'(entry_type), body};
  endfunction

  function automatic logic [51:0] hello_body(int state, bit is_pe, int node, int plane, int link);
    logic [51:0] body;
    body = '0;
    body[17:16] = 2'(state);
    body[15] = is_pe;
    body[14:9] = 6'(node);
    body[8:6] = 3'(plane);
    body[5:0] = 6'(link);
    return body;
  endfunction

  // Addressed entry: destination, source, class, flags, payload
  function automatic logic [55:0] addressed_entry(
      int entry_type, int dest, int source, int traffic_class, int flags, logic [33:0] payload);
    logic [51:0] body;
    body = {6'(dest), 6'(source), 3'(traffic_class), 3'(flags), payload};
    return make_entry(entry_type, body);
  endfunction

  function automatic int entry_dest(logic [55:0] entry);
    return int'(entry[51:46]);
  endfunction

  function automatic int entry_source(logic [55:0] entry);
    return int'(entry[45:40]);
  endfunction

  function automatic logic [255:0] control_beat(logic [55:0] entries[4], bit bad_crc);
    logic [255:0] data;
    data = '0;
    for (int k = 0; k < 4; k++) data[56*k+:56] = entries[k];
    data[255:224] = control_crc(data);
    if (bad_crc) data[224] = !data[224];
    return data;
  endfunction

  typedef class ats_pe_segment;

  // A cell as an FI builds it, with its end-to-end CRC
  class ats_pe_cell;
    static int next_id = 1;
    int id;
    int input_link;
    int cell_type;
    int traffic_class;
    int dest;
    int seq;
    bit seg_start;
    bit seg_end;
    int seg_len;
    int segment;
    bit bad_crc;
    bit forced;
    logic [255:0] beats[BEATS];
    longint arrival;
    longint departure;
    bit may_lose;
    bit may_refuse;
    ats_pe_segment segment_ref;

    function new(int input_link, int cell_type, int traffic_class, int dest, int seq, bit seg_start,
                 bit seg_end, int seg_len, bit cont, int num_chunks);
      logic [127:0] header;
      this.id = next_id++;
      this.input_link = input_link;
      this.cell_type = cell_type;
      this.traffic_class = traffic_class;
      this.dest = dest;
      this.seq = seq;
      this.seg_start = seg_start;
      this.seg_end = seg_end;
      this.seg_len = seg_len;
      segment = -1;
      arrival = -1;
      departure = -1;
      for (int b = 0; b < BEATS; b++) beats[b] = '0;

      // Header: one packet ends on the last chunk of a segment's last cell
      header = '0;
      header[1:0] = 2'(cell_type);
      header[4:2] = 3'(traffic_class);
      header[10:5] = 6'(input_link);
      header[12:11] = 2'(id);
      header[24:13] = 12'(dest);
      header[36:25] = 12'(seq);
      header[39] = seg_start;
      header[40] = seg_end;
      header[47:41] = 7'(seg_len);
      header[48] = cont;
      header[52:49] = 4'(num_chunks);
      if (seg_end) begin
        header[55:53] = 3'd1;
        header[59:56] = 4'(num_chunks - 1);
        header[63:60] = 4'(id % 16);
      end
      beats[0][127:0] = header;

      // Payload: chunk 0 starts with the id, so a cell names itself
      for (int c = 0; c < num_chunks; c++) begin
        logic [127:0] chunk;
        for (int w = 0; w < 4; w++) chunk[32*w+:32] = payload_word(id, 4 * c + w);
        if (c == 0) chunk[31:0] = id;
        put_chunk(beats, c, chunk);
      end
      beats[0][127:96] = cell_crc(beats);
    endfunction

    // Break the CRC once it has been computed
    function void corrupt();
      bad_crc = 1'b1;
      beats[3][7] = !beats[3][7];
    endfunction

    function string describe();
      return $sformatf(
          "cell %0d (in %0d %s class %0d dest %0d seq %0d)",
          id,
          input_link,
          cell_type == TYPE_MULTICAST ? "mcast" : "ucast",
          traffic_class,
          dest,
          seq
      );
    endfunction
  endclass

  // Id carried in payload chunk 0
  function automatic int cell_id(logic [255:0] beat0);
    return int'(beat0[159:128]);
  endfunction

  // FI end of one PE link: link state, control beats and cells at the PCS
  class ats_pe_fi_model;
    string name;
    int node;
    int plane;
    int phase;
    int frame_offset;
    virtual ats_pcs_if tx_vif;
    virtual ats_pcs_if rx_vif;
    virtual ats_pe_top_if top_vif;

    bit tx_on;
    int state;
    int hello_passes;
    longint down_since;
    longint last_rx;
    bit ever_up;
    int errors;

    // Transmit side
    ats_pe_cell unicast_q[$];
    ats_pe_cell mcast_q[$];
    ats_pe_cell tx_cell;
    int tx_beat;
    bit mcast_turn;
    bit in_mcast_segment;
    logic [55:0] entry_q[$];
    logic [7:0] pause;
    bit local_turn;
    int bad_controls;
    int cells_started;
    int mcast_cells_started;
    int phase_slots_empty;

    // Multicast allowance: cumulative cells wanted, allowed and sent in the
    // link session. A segment is wanted once it is queued, and sent with its
    // first cell.
    int allow_total;
    bit allow_seen;
    int mcast_wanted;
    int mcast_sent;
    bit obey_allowance;
    ats_pe_segment recent[$];
    int allow_lowered;
    bit mcast_hold;

    // Receive side
    int rx_count;
    logic [63:0] reach;
    bit reach_seen;
    int pe_state;
    int controls_seen;
    int cuts_seen;

    // Link-local entries of the PE (HELLO, REACH low, REACH high, ALLOW) are
    // each resent within the refresh limit while the link is UP
    int refresh_limit;
    longint up_since;
    longint local_seen[4];

    function new(string name, int node, int plane, int frame_offset, virtual ats_pcs_if tx_vif,
                 virtual ats_pcs_if rx_vif, virtual ats_pe_top_if top_vif);
      this.name = name;
      this.node = node;
      this.plane = plane;
      this.phase = plane % 8;
      this.frame_offset = frame_offset;
      this.tx_vif = tx_vif;
      this.rx_vif = rx_vif;
      this.top_vif = top_vif;
      state = STATE_DOWN;
      obey_allowance = 1'b1;
      pause = '0;
      reach = '0;
      pe_state = -1;
    endfunction

    local function void fail(string text);
      errors++;
      $display("ERROR: [%0d] %s: %s", top_vif.cycle, name, text);
    endfunction

    function int allowance_left();
      return wrap(allow_total - mcast_sent, COUNT_MOD);
    endfunction

    function bit idle();
      return unicast_q.size() == 0 && mcast_q.size() == 0 && tx_cell == null && entry_q.size() == 0;
    endfunction

    // Queue a multicast cell, and want its segment at its first cell
    function void add_mcast(ats_pe_cell item);
      if (item.seg_start && !item.forced) mcast_wanted = wrap(mcast_wanted + item.seg_len, COUNT_MOD);
      mcast_q.push_back(item);
    endfunction

    // The session counts restart at zero, and the segments still queued are
    // wanted again
    local function void restart_counts();
      allow_total = 0;
      allow_seen = 1'b0;
      mcast_sent = 0;
      mcast_wanted = 0;
      foreach (mcast_q[k]) begin
        if (mcast_q[k].seg_start && !mcast_q[k].forced)
          mcast_wanted = wrap(mcast_wanted + mcast_q[k].seg_len, COUNT_MOD);
      end
    endfunction

    local function void go_down(longint cycle);
      if (state != STATE_DOWN) begin
        state = STATE_DOWN;
        down_since = cycle;
        restart_counts();
      end
      hello_passes = 0;
    endfunction

    // Link-local entries of the PE and its addressed entries' place in the beat
    local function void control_in(logic [255:0] data, longint cycle);
      bit local_found;
      if (data[255:224] != control_crc(data)) begin
        fail("control beat from the PE with a bad CRC");
        return;
      end
      controls_seen++;
      local_found = 1'b0;
      for (int k = 0; k < 4; k++) begin
        logic [55:0] entry;
        logic [51:0] body;
        int entry_type;
        entry = data[56*k+:56];
        entry_type = int'(entry[55:52]);
        body = entry[51:0];
        if (entry_type >= ENTRY_FIRST_ADDRESSED) begin
          if (local_found) fail($sformatf("addressed entry in position %0d after a local one", k));
          continue;
        end
        if (entry_type != ENTRY_EMPTY) local_found = 1'b1;
        case (entry_type)
          ENTRY_EMPTY: ;
          ENTRY_HELLO: begin
            int hello_state;
            bit identity_ok;
            hello_state = int'(body[17:16]);
            identity_ok = body[15] && body[14:9] == 0 && int'(body[8:6]) == plane &&
                int'(body[5:0]) == node;
            if (!identity_ok) fail($sformatf("HELLO from the PE with body %h", body));
            pe_state = hello_state;
            local_seen[0] = cycle;
            if (state == STATE_TRAINING) begin
              if (identity_ok && (hello_state == STATE_TRAINING || hello_state == STATE_UP)) begin
                hello_passes++;
                if (hello_passes >= 2) begin
                  state = STATE_UP;
                  ever_up = 1'b1;
                  up_since = cycle;
                end
              end else begin
                hello_passes = 0;
              end
            end
          end
          ENTRY_REACH: begin
            if (body[32]) reach[63:32] = body[31:0];
            else reach[31:0] = body[31:0];
            local_seen[body[32]?2 : 1] = cycle;
            if (body[51:33] != 0) fail($sformatf("REACH with reserved bits %h", body));
            reach_seen = 1'b1;
          end
          ENTRY_ALLOW: begin
            // A lowered total takes allowance back, and a segment started
            // just before may have been dropped for it
            if (allow_seen && wrap(
                    int'(body[13:0]) - allow_total, COUNT_MOD
                ) >= COUNT_MOD / 2) begin
              allow_lowered++;
              foreach (recent[k]) if (cycle - recent[k].started < 128) recent[k].ambiguous = 1'b1;
            end
            allow_total = int'(body[13:0]);
            allow_seen = 1'b1;
            local_seen[3] = cycle;
          end
          default: fail($sformatf("entry of type %0d from the PE", entry_type));
        endcase
      end
    endfunction

    // Link state and framing toward this FI; cells are judged by the scoreboard
    function void receive(longint cycle);
      pcs_beat_t beat;
      beat = rx_vif.rx_beat;
      if (!tx_on) return;
      if (!rx_vif.rx_lock) begin
        if (rx_count > 0) cuts_seen++;
        rx_count = 0;
        go_down(cycle);
        return;
      end
      if (beat.valid) last_rx = cycle;
      if (beat.valid && beat.control) begin
        control_in(beat.data, cycle);
      end else if (beat.valid) begin
        if (beat.sop) begin
          if (rx_count > 0) cuts_seen++;
          rx_count = 0;
        end
        if (rx_count > 0 || beat.sop) rx_count++;
        if (rx_count == BEATS) rx_count = 0;
      end else if (rx_count > 0) begin
        cuts_seen++;
        rx_count = 0;
      end
      if (state != STATE_DOWN && tx_on && cycle - last_rx >= SILENCE_LIMIT) go_down(cycle);
      if (state == STATE_UP && refresh_limit > 0 && cycle - up_since > refresh_limit) begin
        for (int k = 0; k < 4; k++) begin
          if (cycle - local_seen[k] > refresh_limit) begin
            fail($sformatf(
                 "no %s from the PE for %0d cycles",
                 k == 0 ? "HELLO" : k == 3 ? "ALLOW" : "REACH",
                 cycle - local_seen[k]
                 ));
            local_seen[k] = cycle;
          end
        end
      end
      if (state == STATE_DOWN && tx_on && (!ever_up || cycle - down_since >= FRAME)) begin
        state = STATE_TRAINING;
        hello_passes = 0;
      end
    endfunction

    // PAUSE body: multicast cells sent and wanted above the pause bits
    local function logic [51:0] pause_body();
      return {16'b0, 14'(mcast_sent), 14'(mcast_wanted), pause};
    endfunction

    local function logic [255:0] next_control(int addressed_slots, bit extra);
      logic [55:0] entries[4];
      int k;
      bit bad;
      for (int i = 0; i < 4; i++) entries[i] = '0;
      k = 0;
      while (k < addressed_slots && state == STATE_UP && entry_q.size() > 0)
      entries[k++] = entry_q.pop_front();
      if (!extra) begin
        if (k <= 2) begin
          entries[k++] = make_entry(ENTRY_HELLO, hello_body(state, 1'b0, node, plane, plane));
          entries[k++] = make_entry(ENTRY_PAUSE, pause_body());
        end else begin
          entries[k++] = local_turn ? make_entry(ENTRY_PAUSE, pause_body()) :
              make_entry(ENTRY_HELLO, hello_body(state, 1'b0, node, plane, plane));
          local_turn = !local_turn;
        end
      end
      bad = bad_controls > 0;
      if (bad) bad_controls--;
      return control_beat(entries, bad);
    endfunction

    // Next cell to start: unicast and multicast take turns, and a multicast
    // segment starts only against the allowance
    local function ats_pe_cell pick_cell();
      bit mcast_ready;
      mcast_ready = 1'b0;
      if (mcast_q.size() > 0 && !mcast_hold) begin
        ats_pe_cell head;
        head = mcast_q[0];
        mcast_ready = !head.seg_start || head.forced || !obey_allowance ||
            (allow_seen && allowance_left() >= head.seg_len && allowance_left() < COUNT_MOD / 2);
      end
      if (mcast_ready && (mcast_turn || unicast_q.size() == 0)) begin
        ats_pe_cell item;
        mcast_turn = 1'b0;
        mcast_cells_started++;
        item = mcast_q.pop_front();
        if (item.seg_start && !item.forced) mcast_sent = wrap(mcast_sent + item.seg_len, COUNT_MOD);
        if (item.seg_start && item.segment_ref != null) begin
          item.segment_ref.started = top_vif.cycle;
          recent.push_back(item.segment_ref);
          if (recent.size() > 4) void'(recent.pop_front());
        end
        return item;
      end
      if (unicast_q.size() > 0) begin
        mcast_turn = 1'b1;
        return unicast_q.pop_front();
      end
      return null;
    endfunction

    // Beat for the next cycle, in this FI's own frame
    function void transmit(longint cycle);
      pcs_beat_t beat;
      int slot;
      beat = '0;
      slot = wrap(cycle + 1 + frame_offset, FRAME);
      if (!tx_on || !rx_vif.rx_lock) begin
        tx_cell = null;
        tx_vif.tx_beat <= beat;
        return;
      end
      if (slot == CONTROL_SLOT) begin
        beat.valid = 1'b1;
        beat.control = 1'b1;
        beat.sop = 1'b1;
        beat.data = next_control(3, 1'b0);
      end else begin
        if (tx_cell == null && state == STATE_UP && slot % 8 == phase) begin
          tx_cell = pick_cell();
          tx_beat = 0;
          if (tx_cell != null) cells_started++;
          else phase_slots_empty++;
        end
        if (tx_cell != null) begin
          beat.valid = 1'b1;
          beat.sop   = tx_beat == 0;
          beat.data  = tx_cell.beats[tx_beat];
          tx_beat++;
          if (tx_beat == BEATS) tx_cell = null;
        end else if (state == STATE_UP && entry_q.size() > 0) begin
          beat.valid = 1'b1;
          beat.control = 1'b1;
          beat.sop = 1'b1;
          beat.data = next_control(4, 1'b1);
        end
      end
      tx_vif.tx_beat <= beat;
    endfunction
  endclass

  // Multicast segment as the PE should replicate it
  class ats_pe_segment;
    static int next_id = 1;
    int id;
    int input_link;
    int group;
    int traffic_class;
    int length;
    bit forced;
    bit ambiguous;
    longint started;
    ats_pe_cell cells[$];
    bit outputs[int];
    int delivered[int];
    bit lossy_outputs[int];
    bit settled;
    longint last_arrival;

    function new(int input_link, int group, int traffic_class, int length);
      id = next_id++;
      this.input_link = input_link;
      this.group = group;
      this.traffic_class = traffic_class;
      this.length = length;
      last_arrival = -1;
      started = -1;
    endfunction
  endclass

  // Reference model of the PE from its ports, and the counts it predicts
  class ats_pe_scoreboard;
    int num_links;
    int pe_cells;
    int errors;
    virtual ats_pe_top_if top_vif;
    virtual ats_pcs_if to_pe[TB_LINKS];
    virtual ats_pcs_if from_pe[TB_LINKS];

    // PE configuration as the test wrote it, and the test's view of the links
    bit route_valid[64];
    int route_link[64];
    logic [63:0] group_mask[int];
    bit out_up[TB_LINKS];
    longint lossy_until[TB_LINKS];
    bit down_certain[TB_LINKS];
    bit idle_check;
    int pause_latency;

    // Idle rule judged once per phase slot, and what it saw
    bit phase_check;
    longint phase_slots_checked;
    longint phase_slots_sent;
    longint phase_slots_missed;
    longint oldest_at_phase;
    longint worst_age;
    int worst_output;
    int worst_slot;
    longint worst_cycle;

    // Cells and entries in flight
    ats_pe_cell cells[int];
    ats_pe_cell unicast_q[TB_LINKS][TB_LINKS][CLASSES][$];
    ats_pe_cell mcast_q[TB_LINKS][TB_LINKS][CLASSES][$];
    ats_pe_segment segments[int];
    ats_pe_segment open_in[TB_LINKS];
    int pending_q[TB_LINKS][$];
    logic [55:0] entry_q[64][TB_LINKS][$];
    longint entry_arrival_q[64][TB_LINKS][$];

    // Port monitors
    logic [255:0] in_beats[TB_LINKS][BEATS];
    int in_count[TB_LINKS];
    ats_pe_cell in_cell[TB_LINKS];
    logic [255:0] out_beats[TB_LINKS][BEATS];
    int out_count[TB_LINKS];
    int out_open_segment[TB_LINKS];
    logic [7:0] pause_rx[TB_LINKS];
    longint pause_since[TB_LINKS][CLASSES];

    // Counts at the ports and of the model
    longint link_count[TB_LINKS][LINK_FIELDS];
    longint out_cells[TB_LINKS][CLASSES];
    int out_cells_maybe[TB_LINKS];
    bit trace_down;
    longint out_refused[TB_LINKS][CLASSES];
    longint out_full[TB_LINKS][CLASSES];
    int header_drops;
    int not_up_drops;
    int not_up_maybe[TB_LINKS];
    int entry_drops;
    int cells_lost;
    int entries_lost;
    int unicast_delivered;
    int mcast_delivered;
    int entries_delivered;
    int entries_switched;
    int entry_pairs[TB_LINKS][TB_LINKS];
    bit full_drop_allowed;
    int full_lost;
    bit refusal_allowed[TB_LINKS];
    int copies_refused[TB_LINKS][CLASSES];
    int refused_maybe[TB_LINKS][CLASSES];
    int copies_made;
    int no_allow_maybe[TB_LINKS];
    longint last_cell_out;
    bit log_deliveries;
    ats_pe_cell delivered_log[$];
    ats_pe_cell refused_log[$];

    // Latency at the PCS ports, from beat 0 in to beat 0 out for unicast
    // cells and from control beat to control beat for each entry type
    int cell_latency_count;
    longint cell_latency_min;
    longint cell_latency_max;
    longint cell_latency_sum;
    int entry_latency_count[16];
    longint entry_latency_min[16];
    longint entry_latency_max[16];
    longint entry_latency_sum[16];

    function new(int num_links, int pe_cells, virtual ats_pe_top_if top_vif);
      this.num_links = num_links;
      this.pe_cells  = pe_cells;
      this.top_vif   = top_vif;
      pause_latency  = 2 * FRAME;
      for (int d = 0; d < 64; d++) begin
        route_valid[d] = d < num_links;
        route_link[d]  = d;
      end
      worst_age = -1;
      for (int link = 0; link < TB_LINKS; link++) begin
        out_open_segment[link] = -1;
        lossy_until[link] = -1;
        pause_rx[link] = '0;
        for (int c = 0; c < CLASSES; c++) pause_since[link][c] = -1;
      end
    endfunction

    function void fail(string text);
      errors++;
      $display("ERROR: [%0d] scoreboard: %s", top_vif.cycle, text);
      if (errors > 30) $fatal(1, "TEST FAILED");
    endfunction

    function longint now();
      return top_vif.cycle;
    endfunction

    function bit lossy(int link);
      return now() <= lossy_until[link];
    endfunction

    // Output of a destination FI, or -1 where the header check fails
    function int route_of(int dest);
      if (dest >= num_links || dest >= 64) return -1;
      if (!route_valid[dest] || route_link[dest] >= num_links) return -1;
      return route_link[dest];
    endfunction

    // Outputs of a group: members with a valid route to an UP link
    function void group_outputs(int group, ref bit outputs[int]);
      logic [63:0] mask;
      mask = group_mask.exists(group) ? group_mask[group] : '0;
      for (int d = 0; d < 64; d++) begin
        int link;
        if (!mask[d]) continue;
        link = route_of(d);
        if (link >= 0 && out_up[link]) outputs[link] = 1'b1;
      end
    endfunction

    // Links of a group's members with a valid route, whatever their state
    function void group_members(int group, ref bit outputs[int]);
      logic [63:0] mask;
      mask = group_mask.exists(group) ? group_mask[group] : '0;
      for (int d = 0; d < 64; d++) begin
        int link;
        if (!mask[d]) continue;
        link = route_of(d);
        if (link >= 0) outputs[link] = 1'b1;
      end
    endfunction

    // Members whose link is between UP and down as the test sees it, whose
    // copy may or may not be made
    function void group_outputs_uncertain(int group, ref bit outputs[int]);
      logic [63:0] mask;
      mask = group_mask.exists(group) ? group_mask[group] : '0;
      for (int d = 0; d < 64; d++) begin
        int link;
        if (!mask[d]) continue;
        link = route_of(d);
        if (link >= 0 && !out_up[link] && !down_certain[link]) outputs[link] = 1'b1;
      end
    endfunction

    // A copy to one output may be lost with its link, or the cell with its input
    function bit copy_may_lose(ats_pe_cell item, int output_link);
      if (item.may_lose) return 1'b1;
      if (item.segment_ref != null && item.segment_ref.lossy_outputs.exists(output_link))
        return 1'b1;
      return 1'b0;
    endfunction

    // A unicast cell that may have been refused and then lost with its link
    // leaves OUT_REFUSED uncertain by one
    function void count_lost(ats_pe_cell item, int output_link);
      cells_lost++;
      if (item.may_refuse) refused_maybe[output_link][item.traffic_class]++;
    endfunction

    function void register(ats_pe_cell item);
      cells[item.id] = item;
    endfunction

    // Unicast cell checked at beat 0 and kept once its CRC passed
    local function void unicast_in(int link, ats_pe_cell item, logic [127:0] header);
      int output_link;
      if (header[1:0] != 2'(TYPE_UNICAST) || header[24:19] != 0) begin
        header_drops++;
        link_count[link][FIELD_HEADER]++;
        return;
      end
      output_link = route_of(int'(header[18:13]));
      if (output_link < 0) begin
        header_drops++;
        link_count[link][FIELD_HEADER]++;
        return;
      end
      if (trace_down && (!out_up[output_link] || lossy(output_link))) begin
        string state;
        state = !out_up[output_link] ? (down_certain[output_link] ? "down" : "maybe down") :
            "lossy";
        $display("[%0d] input %0d cell %0d to output %0d: beat 0 at %0d, output %s", now(), link,
                 item.id, output_link, item.arrival, state);
      end
      if (!out_up[output_link]) begin
        if (down_certain[output_link]) begin
          not_up_drops++;
          link_count[link][FIELD_NOT_UP]++;
          return;
        end
        item.may_lose = 1'b1;
        not_up_maybe[link]++;
      end
      if (lossy(output_link) || lossy(link)) item.may_lose = 1'b1;
      if (full_drop_allowed) item.may_lose = 1'b1;
      if (refusal_allowed[output_link]) item.may_refuse = 1'b1;
      unicast_q[output_link][link][item.traffic_class].push_back(item);
      pending_q[output_link].push_back(item.id);
    endfunction

    // A segment is held until it closes, then copied to its members' outputs
    local function void mcast_in(int link, ats_pe_cell item);
      ats_pe_segment segment;
      segment = segments.exists(item.segment) ? segments[item.segment] : null;
      if (segment == null) begin
        fail($sformatf("%s belongs to no segment", item.describe()));
        return;
      end
      if (item.seg_start) begin
        if (open_in[link] != null)
          fail($sformatf(
               "segment %0d cut by segment %0d on input %0d", open_in[link].id, segment.id, link));
        open_in[link] = segment;
        if (segment.forced) link_count[link][FIELD_NO_ALLOW]++;

        // Members are looked up soon after the first cell, so an output
        // that is not plainly UP now may or may not take a copy
        for (int o = 0; o < num_links; o++)
          if (!out_up[o] || lossy(o)) segment.lossy_outputs[o] = 1'b1;
      end
      if (open_in[link] != segment) begin
        fail($sformatf("%s outside its open segment", item.describe()));
        return;
      end
      if (lossy(link)) item.may_lose = 1'b1;
      if (!item.seg_end) return;
      segment.last_arrival = now();
      open_in[link] = null;
      if (segment.forced) return;
      group_outputs(segment.group, segment.outputs);
      group_outputs_uncertain(segment.group, segment.outputs);
      begin
        bit members[int];
        group_members(segment.group, members);
        foreach (members[o])
        if (segment.lossy_outputs.exists(o) && !down_certain[o]) segment.outputs[o] = 1'b1;
      end
      foreach (segment.outputs[output_link]) begin
        copies_made++;
        if (lossy(output_link) || !out_up[output_link]) segment.lossy_outputs[output_link] = 1'b1;
        foreach (segment.cells[k])
        mcast_q[output_link][link][segment.traffic_class].push_back(segment.cells[k]);
      end
    endfunction

    // Beats that reach the PE on one link
    function void monitor_in(int link);
      pcs_beat_t beat;
      beat = to_pe[link].rx_beat;
      if (!to_pe[link].rx_lock || !top_vif.out_of_reset) begin
        in_count[link] = 0;
        return;
      end
      if (!beat.valid) begin
        if (in_count[link] > 0) fail($sformatf("idle cycle inside a cell on input %0d", link));
        in_count[link] = 0;
        return;
      end
      if (beat.control) begin
        if (beat.data[255:224] != control_crc(beat.data)) begin
          link_count[link][FIELD_CRC]++;
          return;
        end
        link_count[link][FIELD_CONTROL_RX]++;
        for (int k = 0; k < 4; k++) begin
          logic [55:0] entry;
          entry = beat.data[56*k+:56];
          if (int'(entry[55:52]) >= ENTRY_FIRST_ADDRESSED) entry_in(link, entry);
          else if (int'(entry[55:52]) == ENTRY_PAUSE) pause_in(link, entry[7:0]);
        end
        return;
      end
      if (beat.sop) begin
        int id;
        id = cell_id(beat.data);
        in_count[link] = 0;
        in_cell[link] = cells.exists(id) ? cells[id] : null;
        if (in_cell[link] == null) fail($sformatf("unknown cell %0d at input %0d", id, link));
        else in_cell[link].arrival = now();
      end
      in_beats[link][in_count[link]] = beat.data;
      in_count[link]++;
      if (in_count[link] < BEATS) return;
      in_count[link] = 0;
      if (in_cell[link] == null) return;
      if (cell_crc(in_beats[link]) != in_beats[link][0][127:96]) begin
        if (trace_down)
          $display("[%0d] input %0d cell %0d: bad CRC, beat 0 at %0d, dest %0d type %0d", now(),
                   link, in_cell[link].id, in_cell[link].arrival, in_cell[link].dest,
                   in_cell[link].cell_type);
        link_count[link][FIELD_CRC]++;
        cells.delete(in_cell[link].id);
        return;
      end
      link_count[link][FIELD_CELLS_RX]++;
      if (in_cell[link].cell_type == TYPE_MULTICAST && in_beats[link][0][1:0] == 2'(TYPE_MULTICAST))
        mcast_in(link, in_cell[link]);
      else unicast_in(link, in_cell[link], in_beats[link][0][127:0]);
    endfunction

    local function void pause_in(int link, logic [7:0] bits);
      if (bits != pause_rx[link]) link_count[link][FIELD_PAUSE_CHANGES]++;
      for (int c = 0; c < CLASSES; c++) begin
        if (bits[c] && pause_since[link][c] < 0) pause_since[link][c] = now();
        if (!bits[c]) pause_since[link][c] = -1;
      end
      pause_rx[link] = bits;
    endfunction

    // Addressed entry forwarded by the route of its destination FI
    local function void entry_in(int link, logic [55:0] entry);
      int dest;
      int output_link;
      dest = entry_dest(entry);
      output_link = route_of(dest);
      if (!out_up[link]) return;
      if (output_link < 0 || !out_up[output_link]) begin
        entry_drops++;
        link_count[link][FIELD_ENTRY_DROP]++;
        return;
      end
      entry_q[dest][link].push_back(entry);
      entry_arrival_q[dest][link].push_back(now());
      entries_switched++;
    endfunction

    local function void entry_out(int link, logic [55:0] entry);
      int dest;
      int source;
      bit found;
      dest   = entry_dest(entry);
      source = entry_source(entry);
      if (route_of(dest) != link || source >= num_links) begin
        fail($sformatf("entry %h for FI %0d from %0d on output %0d", entry, dest, source, link));
        return;
      end
      found = 1'b0;
      while (entry_q[dest][source].size() > 0) begin
        logic [55:0] expected;
        longint arrival;
        expected = entry_q[dest][source].pop_front();
        arrival  = entry_arrival_q[dest][source].pop_front();
        if (expected == entry) begin
          found = 1'b1;
          count_entry_latency(int'(entry[55:52]), now() - arrival);
          break;
        end
        if (!(lossy(source) || lossy(link))) begin
          fail($sformatf(
               "entry %h from %0d to FI %0d lost or out of order before %h",
               expected,
               source,
               dest,
               entry
               ));
        end
        entries_lost++;
      end
      if (!found) fail($sformatf("entry %h from %0d to FI %0d not expected", entry, source, dest));
      else begin
        entries_delivered++;
        entry_pairs[source][link]++;
      end
    endfunction

    local function void count_cell_latency(longint latency);
      if (cell_latency_count == 0 || latency < cell_latency_min) cell_latency_min = latency;
      if (cell_latency_count == 0 || latency > cell_latency_max) cell_latency_max = latency;
      cell_latency_sum += latency;
      cell_latency_count++;
    endfunction

    local function void count_entry_latency(int entry_type, longint latency);
      if (entry_latency_count[entry_type] == 0 || latency < entry_latency_min[entry_type])
        entry_latency_min[entry_type] = latency;
      if (entry_latency_count[entry_type] == 0 || latency > entry_latency_max[entry_type])
        entry_latency_max[entry_type] = latency;
      entry_latency_sum[entry_type] += latency;
      entry_latency_count[entry_type]++;
    endfunction

    function void clear_latency();
      cell_latency_count = 0;
      cell_latency_sum = 0;
      for (int t = 0; t < 16; t++) begin
        entry_latency_count[t] = 0;
        entry_latency_sum[t] = 0;
      end
    endfunction

    local function void cell_out(int link, longint start);
      int id;
      ats_pe_cell item;
      int source;
      int traffic_class;
      bit found;
      id = cell_id(out_beats[link][0]);
      if (cell_crc(out_beats[link]) != out_beats[link][0][127:96]) begin
        fail($sformatf("cell %0d leaves output %0d with a bad CRC", id, link));
        return;
      end
      item = cells.exists(id) ? cells[id] : null;
      if (item == null) begin
        fail($sformatf("unknown cell %0d on output %0d", id, link));
        return;
      end
      source = item.input_link;
      traffic_class = item.traffic_class;
      for (int b = 0; b < BEATS; b++)
      if (out_beats[link][b] != item.beats[b])
        fail($sformatf("%s changed in beat %0d on output %0d", item.describe(), b, link));
      link_count[link][FIELD_CELLS_TX]++;
      last_cell_out = now();
      found = 1'b0;
      if (item.cell_type == TYPE_UNICAST) begin
        while (unicast_q[link][source][traffic_class].size() > 0) begin
          ats_pe_cell expected;
          expected = unicast_q[link][source][traffic_class].pop_front();
          if (expected == item) begin
            found = 1'b1;
            break;
          end
          expected.departure = start;
          if (expected.may_refuse && !expected.may_lose) begin
            copies_refused[link][expected.traffic_class]++;
            if (log_deliveries) refused_log.push_back(expected);
            continue;
          end
          if (!expected.may_lose)
            fail($sformatf(
                 "%s skipped on output %0d by %s", expected.describe(), link, item.describe()));
          count_lost(expected, link);
        end
        if (found) begin
          unicast_delivered++;
          count_cell_latency(item.departure - item.arrival);
          if (log_deliveries) delivered_log.push_back(item);
        end
      end else begin
        ats_pe_segment segment;
        segment = segments[item.segment];
        if (item.seg_start) begin
          if (out_open_segment[link] >= 0)
            fail($sformatf(
                 "segment %0d starts on output %0d inside segment %0d",
                 segment.id,
                 link,
                 out_open_segment[link]
                 ));
          if (pause_since[link][traffic_class] >= 0 &&
              start - pause_since[link][traffic_class] >= pause_latency)
            fail($sformatf(
                 "segment %0d of class %0d starts on output %0d, paused since %0d",
                 segment.id,
                 traffic_class,
                 link,
                 pause_since[link][traffic_class]
                 ));
          out_open_segment[link] = segment.id;
        end else if (out_open_segment[link] != segment.id) begin
          fail($sformatf("%s on output %0d outside its segment", item.describe(), link));
        end
        if (item.seg_end) out_open_segment[link] = -1;
        while (mcast_q[link][source][traffic_class].size() > 0) begin
          ats_pe_cell expected;
          expected = mcast_q[link][source][traffic_class].pop_front();
          if (expected == item) begin
            found = 1'b1;
            break;
          end
          if (expected.segment == item.segment ||
              !(copy_may_lose(expected, link) || refusal_allowed[link] ||
                segments[expected.segment].ambiguous))
            fail($sformatf(
                 "%s skipped on output %0d by %s", expected.describe(), link, item.describe()));
        end
        if (found) begin
          mcast_delivered++;
          if (!segment.delivered.exists(link)) segment.delivered[link] = 0;
          segment.delivered[link]++;
        end
      end
      if (!found) fail($sformatf("%s not expected on output %0d", item.describe(), link));
    endfunction

    // Oldest unicast cell still held for an output, or -1
    function longint oldest_held(int link);
      while (pending_q[link].size() > 0) begin
        ats_pe_cell item;
        item = cells.exists(pending_q[link][0]) ? cells[pending_q[link][0]] : null;
        if (item != null && item.departure < 0 && !item.may_lose && !item.may_refuse)
          return item.arrival;
        void'(pending_q[link].pop_front());
      end
      return -1;
    endfunction

    // Beats that leave the PE on one link, judged in the PE's own frame
    function void monitor_out(int link);
      pcs_beat_t beat;
      int slot;
      bit cell_beat;
      beat = from_pe[link].tx_beat;
      slot = top_vif.frame_cycle;
      if (!top_vif.out_of_reset) return;
      cell_beat = beat.valid && !beat.control;
      if (beat.valid && beat.control) begin
        link_count[link][FIELD_CONTROL_TX]++;
        if (beat.data[255:224] != control_crc(beat.data))
          fail($sformatf("control beat with a bad CRC on output %0d", link));
        else
          for (int k = 0; k < 4; k++) begin
            logic [55:0] entry;
            entry = beat.data[56*k+:56];
            if (int'(entry[55:52]) >= ENTRY_FIRST_ADDRESSED) entry_out(link, entry);
          end
      end
      if (cell_beat && beat.sop) begin
        int id;
        if (out_count[link] > 0) fail($sformatf("cell cut by a new cell on output %0d", link));
        out_count[link] = 0;
        if (slot == CONTROL_SLOT || slot % 8 != link % 8)
          fail($sformatf("cell starts on output %0d in frame cycle %0d", link, slot));
        id = cell_id(beat.data);
        if (cells.exists(id)) begin
          cells[id].departure = now();
          out_cells[link][cells[id].traffic_class]++;
        end
      end
      if (cell_beat) begin
        if (out_count[link] == 0 && !beat.sop)
          fail($sformatf("cell beat without sop on output %0d", link));
        else begin
          out_beats[link][out_count[link]] = beat.data;
          out_count[link]++;
          if (out_count[link] == BEATS) begin
            out_count[link] = 0;
            cell_out(link, now());
          end
        end
      end else if (!beat.valid && out_count[link] > 0) begin
        if (out_up[link]) fail($sformatf("idle cycle inside a cell on output %0d", link));
        else
          $display(
              "[%0d] output %0d: cell cut after %0d beats as its link left UP",
              now(),
              link,
              out_count[link]
          );
        out_count[link] = 0;
      end

      // An output holding an old unicast cell never idles a data slot
      if (idle_check && out_up[link] && !lossy(link) && slot != CONTROL_SLOT && !cell_beat) begin
        longint oldest;
        oldest = oldest_held(link);
        if (oldest >= 0 && now() - oldest >= IDLE_RULE_CYCLES)
          fail(
              $sformatf(
              "output %0d idle in data slot %0d, holding a cell since cycle %0d", link, slot, oldest
              ));
      end
      if (phase_check && out_up[link] && !lossy(link) && slot != CONTROL_SLOT &&
          slot % 8 == link % 8)
        check_phase_slot(link, slot, cell_beat);
    endfunction

    // A phase slot without a cell leaves the link idle for the whole turn,
    // since the next cell can start only eight data slots on. The rule is
    // broken when the oldest cell held reaches the limit by the turn's last
    // data slot, which is 7 cycles on, or 8 across the control slot.
    local function void check_phase_slot(int link, int slot, bit cell_beat);
      longint oldest;
      longint age;
      int turn_end;
      phase_slots_checked++;
      oldest = oldest_held(link);
      age = oldest >= 0 ? now() - oldest : -1;
      if (age > oldest_at_phase) oldest_at_phase = age;
      if (cell_beat) begin
        phase_slots_sent++;
        return;
      end
      turn_end = slot + 7 >= CONTROL_SLOT ? 8 : 7;
      if (age < 0 || age + turn_end < IDLE_RULE_CYCLES) return;
      phase_slots_missed++;
      if (age > worst_age) begin
        worst_age = age;
        worst_output = link;
        worst_slot = slot;
        worst_cycle = now();
      end

      // Name the first few, so that a long run still reaches its summary
      if (phase_slots_missed <= 20)
        fail($sformatf(
             "output %0d idle in phase slot %0d, holding a cell whose beat 0 arrived %0d cycles before",
             link,
             slot,
             age
             ));
    endfunction

    function void step();
      for (int link = 0; link < num_links; link++) begin
        monitor_in(link);
        monitor_out(link);
      end
    endfunction

    // Check for a segment that reached the PE only in part. Its copies are
    // expected only once its last cell arrives.
    function bit segment_arriving();
      for (int link = 0; link < num_links; link++) begin
        if (open_in[link] != null && !lossy(link)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Cells and entries still expected, counting only those that may not be lost
    function int outstanding();
      int total;
      total = 0;
      for (int o = 0; o < num_links; o++)
      for (int i = 0; i < num_links; i++)
      for (int c = 0; c < CLASSES; c++) begin
        for (int k = 0; k < unicast_q[o][i][c].size(); k++)
        if (!unicast_q[o][i][c][k].may_lose && !unicast_q[o][i][c][k].may_refuse) total++;
        for (int k = 0; k < mcast_q[o][i][c].size(); k++)
        if (!(copy_may_lose(mcast_q[o][i][c][k], o) || refusal_allowed[o] ||
              segments[mcast_q[o][i][c][k].segment].ambiguous))
          total++;
      end
      for (int d = 0; d < 64; d++)
      for (int i = 0; i < num_links; i++) begin
        if (!lossy(i) && !(route_of(d) >= 0 && lossy(route_of(d)))) total += entry_q[d][i].size();
      end
      return total;
    endfunction

    function bit segment_may_lose(ats_pe_segment segment, int output_link);
      if (segment.lossy_outputs.exists(output_link)) return 1'b1;
      foreach (segment.cells[k]) if (segment.cells[k].may_lose) return 1'b1;
      return 1'b0;
    endfunction

    // Whatever may be lost and has not arrived is counted lost. Segments
    // judged here once are not judged again by a later call.
    function void settle();
      for (int o = 0; o < num_links; o++)
      for (int i = 0; i < num_links; i++)
      for (int c = 0; c < CLASSES; c++) begin
        while (unicast_q[o][i][c].size() > 0) begin
          ats_pe_cell item;
          item = unicast_q[o][i][c].pop_front();
          if (item.may_refuse && !item.may_lose) begin
            copies_refused[o][c]++;
            if (log_deliveries) refused_log.push_back(item);
          end else if (!item.may_lose)
            fail($sformatf("%s never left output %0d", item.describe(), o));
          else count_lost(item, o);
        end
        while (mcast_q[o][i][c].size() > 0) begin
          ats_pe_cell item;
          item = mcast_q[o][i][c].pop_front();
          if (!(copy_may_lose(item, o) || refusal_allowed[o] || segments[item.segment].ambiguous))
            fail($sformatf("%s never left output %0d", item.describe(), o));
        end
      end

      // A copy is sent whole or, where refusal is allowed, not at all
      // An ambiguous segment that no output sent was dropped for allowance
      foreach (segments[id]) begin
        ats_pe_segment segment;
        int sent_anywhere;
        segment = segments[id];
        if (segment.forced || segment.last_arrival < 0 || segment.settled) continue;
        segment.settled = 1'b1;
        sent_anywhere = 0;
        foreach (segment.delivered[o]) sent_anywhere += segment.delivered[o];
        if (segment.ambiguous && sent_anywhere == 0) begin
          no_allow_maybe[segment.input_link]++;
          continue;
        end
        foreach (segment.outputs[o]) begin
          int count;
          count = segment.delivered.exists(o) ? segment.delivered[o] : 0;
          if (segment_may_lose(segment, o)) begin
            if (count == 0) refused_maybe[o][segment.traffic_class] += segment.length;
          end else if (count == 0 && refusal_allowed[o]) begin
            copies_refused[o][segment.traffic_class] += segment.length;
          end else if (count != segment.length) begin
            fail($sformatf(
                 "segment %0d sent %0d of %0d cells on output %0d",
                 segment.id,
                 count,
                 segment.length,
                 o
                 ));
          end
        end
      end
      for (int d = 0; d < 64; d++)
      for (int i = 0; i < num_links; i++) begin
        entries_lost += entry_q[d][i].size();
        if (entry_q[d][i].size() > 0 && !(lossy(i)))
          fail($sformatf("%0d entries from %0d to FI %0d never arrived", entry_q[d][i].size(), i, d
               ));
        entry_q[d][i].delete();
        entry_arrival_q[d][i].delete();
      end
    endfunction
  endclass

endpackage
