// Egress unit testbench

module ats_fi_egress_tb;

  import ats_pkg::*;
  import ats_fi_egress_pkg::*;

  parameter int NUM_FI = 4;
  parameter int NUM_PLANES = 4;
  localparam int EGRESS_CELLS = TB_EGRESS_CELLS;
  localparam int NODE_ID = 2;
  localparam int SEQ_SPACE = 4096;
  localparam int LOSS_TIMEOUT = 1500;
  localparam int MCAST_TIMEOUT = 600;
  localparam int SEG_LEN = 16;
  localparam int COMMITTED_PACKETS = 6;
  localparam int NUM_KEYS = 2 * MAX_FI * NUM_HOST_PORTS * NUM_CLASSES;
  localparam longint WATCHDOG_CYCLES = 2000000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  // Assert reset before the first edge, so every flop leaves its random state
  initial #1 rst_n = 1'b0;

  fi_cfg_t                                                      cfg;
  logic              [    NUM_PLANES-1:0]                       beat_valid;
  cell_beat_t        [    NUM_PLANES-1:0]                       beat;
  logic              [    NUM_PLANES-1:0]                       cell_good;
  logic              [NUM_HOST_PORTS-1:0]                       tvalid;
  logic              [NUM_HOST_PORTS-1:0]                       tready;
  logic              [NUM_HOST_PORTS-1:0][ HOST_DATA_WIDTH-1:0] tdata;
  logic              [NUM_HOST_PORTS-1:0][ HOST_KEEP_WIDTH-1:0] tkeep;
  logic              [NUM_HOST_PORTS-1:0]                       tlast;
  host_tx_user_t     [NUM_HOST_PORTS-1:0]                       tuser;
  logic                                                         credit_end_valid;
  credit_end_t                                                  credit_end;
  logic              [   NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] held;
  logic                                                         status_valid;
  source_status_t                                               status;
  logic              [   NUM_CLASSES-1:0]                       paused;
  logic                                                         init_done;
  fi_egress_events_t                                            events;
  fi_class_stat_t                                               class_events;
  logic                                                         flush_valid;
  logic              [   FI_ID_WIDTH-1:0]                       flush_source;
  logic                                                         flush_ready;
  logic              [        NUM_FI-1:0]                       source_open;

  ats_fi_egress #(
      .NUM_FI      (NUM_FI),
      .NUM_PLANES  (NUM_PLANES),
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .frame                     ('0),
      .cfg                       (cfg),
      .link_egress_beat_valid    (beat_valid),
      .link_egress_beat          (beat),
      .link_egress_cell_good     (cell_good),
      .link_egress_up            ('0),
      .fi_host_tvalid            (tvalid),
      .fi_host_tready            (tready),
      .fi_host_tdata             (tdata),
      .fi_host_tkeep             (tkeep),
      .fi_host_tlast             (tlast),
      .fi_host_tuser             (tuser),
      .egress_credit_end_valid   (credit_end_valid),
      .egress_credit_end         (credit_end),
      .egress_credit_held        (held),
      .credit_reseq_status_valid (status_valid),
      .credit_reseq_status       (status),
      .credit_reseq_discard_valid(1'b0),
      .credit_reseq_discard      ('0),
      .hub_egress_cut_valid      (1'b0),
      .hub_egress_cut            ('0),
      .egress_link_paused        (paused),
      .session_egress_flush_valid (flush_valid),
      .session_egress_flush_source(flush_source),
      .egress_session_flush_ready (flush_ready),
      .session_egress_source_open (source_open),
      .init_done                 (init_done),
      .events                    (events),
      .class_events              (class_events)
  );

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  typedef struct {
    cell_header_t                               header;
    logic [PAYLOAD_CHUNKS-1:0][CHUNK_WIDTH-1:0] chunks;
    longint                                     ready_at;
    bit                                         bad;
  } tb_cell_t;

  typedef struct {
    int id;
    int len;
    bit discarded;
    bit complete;
    bit optional;
  } expect_t;

  string               test_name;
  int                  seed;
  int                  errors = 0;
  longint              cycle = 0;
  int                  ready_percent          [NUM_HOST_PORTS];
  bit                  hold_port              [NUM_HOST_PORTS];
  bit                  live = 1'b0;

  // Cells waiting per plane, and the cell on the wire
  tb_cell_t            plane_queue            [    NUM_PLANES] [          $];
  longint              plane_last_at          [    NUM_PLANES];
  tb_cell_t            wire_cell              [    NUM_PLANES];
  int                  wire_beat              [    NUM_PLANES];
  bit                  wire_busy              [    NUM_PLANES];
  bit                  wire_paused            [    NUM_PLANES];
  int                  gap_percent = 5;
  bit                  corrupt_lost = 1'b0;
  int                  good_unicast_cells = 0;
  int                  bad_cells_sent = 0;
  int                  losses_declared = 0;
  int                  mcast_cells_sent = 0;
  int                  sent_at_pause = -1;

  // Sources
  int                  next_id = 1;
  int                  unicast_seq            [        MAX_FI] [NUM_CLASSES];
  int                  mcast_seq              [        MAX_FI] [NUM_CLASSES];
  int                  spray_plane            [        MAX_FI];
  int                  port_map               [NUM_HOST_PORTS];

  // Expected packets per flow key, and packets being received per port
  expect_t             expect_q               [      NUM_KEYS] [          $];
  logic          [7:0] rx_bytes               [NUM_HOST_PORTS] [          $];
  host_tx_user_t       rx_user                [NUM_HOST_PORTS];
  bit                  rx_open                [NUM_HOST_PORTS];
  int                  received = 0;
  int                  discarded_expected = 0;
  int                  discarded_skipped = 0;
  longint              class_bytes            [NUM_HOST_PORTS] [NUM_CLASSES];
  int                  class_order            [NUM_HOST_PORTS] [          $];
  int                  gap_cycles = 0;
  int                  credit_ends = 0;
  int                  unicast_cells_sent = 0;

  // Flush bookkeeping: cells of a closed source at their last beat, quiet
  // drops seen, and credit ends of the flushed source while it is closed
  int                  closed_cells = 0;
  int                  quiet_drops = 0;
  int                  closed_credit_ends = 0;
  int                  closed_losses = 0;
  int                  source_unicast_cells   [        MAX_FI];
  int                  source_credit_ends     [        MAX_FI];
  longint              class_delivered_cells = 0;
  int                  class_discards = 0;

  // Limit and reserve runs: fixed packet lengths, packets that a room drop
  // may take, cells paced at four per 33-cycle frame, and what the monitor saw
  int                  forced_lengths[$];
  bit                  mark_optional = 1'b0;
  int                  optional_sent = 0;
  int                  optional_received = 0;
  int                  optional_missing = 0;
  bit                  frame_rate = 1'b0;
  int                  plane_cells            [    NUM_PLANES];
  int                  cells_dropped = 0;
  int                  room_drops = 0;
  int                  class_room_drops = 0;
  int                  max_mcast_held = 0;
  int                  max_held = 0;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  task automatic fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  function automatic int key_of(bit mcast, int src_fi, int src_port, int traffic_class);
    return ((int'(mcast) * MAX_FI + src_fi) * NUM_HOST_PORTS + src_port) * NUM_CLASSES +
        traffic_class;
  endfunction

  // Packet bytes: the first eight name the packet, the rest follow from it
  function automatic logic [7:0] packet_byte(int key, int id, int len, int index);
    case (index)
      0: return 8'(id);
      1: return 8'(id >> 8);
      2: return 8'(id >> 16);
      3: return 8'(key);
      4: return 8'(key >> 8);
      5: return 8'(len);
      6: return 8'(len >> 8);
      7: return 8'h5a;
      default: return 8'(id * 29 + index * 7 + (index >> 5) + key * 3);
    endcase
  endfunction

  function automatic int packet_size(int mix);
    case (mix)
      0: return 64;
      1: return rand_range(64, 256);
      2: return rand_range(64, 1500);
      3: return rand_range(1500, 9216);
      4: return 9216;
      6: return rand_range(300, 400);
      7: return 1000;
      default: begin
        int pick;
        pick = rand_range(0, 9);
        if (pick < 4) return rand_range(64, 256);
        if (pick < 8) return rand_range(257, 1500);
        return rand_range(1501, 9216);
      end
    endcase
  endfunction

  // Queue a cell on its plane, after the previous one and a skew delay
  task automatic queue_cell(int plane, tb_cell_t cell_in, int delay);
    longint at;
    int spacing;
    spacing = (frame_rate && plane_cells[plane] % 4 == 3) ? 9 : 8;
    plane_cells[plane]++;
    at = cycle + delay;
    if (at < plane_last_at[plane] + spacing) at = plane_last_at[plane] + spacing;
    plane_last_at[plane] = at;
    cell_in.ready_at = at;
    plane_queue[plane].push_back(cell_in);
  endtask

  // ---------------------------------------------------------------------------
  // Packer model: packets back to back into the cells of one segment. lose
  // names a cell of the segment that never arrives (-1 for none), and every
  // packet it touches is expected discarded, and for multicast every packet
  // from there to the end of the segment.
  // ---------------------------------------------------------------------------
  task automatic send_segment(bit mcast, int src_fi, int src_port, int traffic_class, int packets,
                              int mix, int lose, int plane_hint, int skew);
    int lengths[$];
    int ids[$];
    int first_cell[$];
    int last_cell[$];
    int total_chunks;
    int cells;
    int key;
    int chunk_at;
    tb_cell_t cell_list[$];

    key = key_of(mcast, src_fi, src_port, traffic_class);
    // A segment closes at the first packet end at or past SEG_LEN cells
    total_chunks = 0;
    for (int index = 0; index < packets && total_chunks < SEG_LEN * PAYLOAD_CHUNKS; index++) begin
      lengths.push_back((forced_lengths.size() != 0) ? forced_lengths.pop_front() : packet_size(mix));
      ids.push_back(next_id);
      next_id++;
      total_chunks += (lengths[index] + 15) / 16;
    end
    packets  = lengths.size();

    // Chunk positions of every packet in the segment
    chunk_at = 0;
    for (int index = 0; index < packets; index++) begin
      int chunks;
      chunks = (lengths[index] + 15) / 16;
      first_cell.push_back(chunk_at / PAYLOAD_CHUNKS);
      last_cell.push_back((chunk_at + chunks - 1) / PAYLOAD_CHUNKS);
      chunk_at += chunks;
    end
    total_chunks = chunk_at;
    cells = (total_chunks + PAYLOAD_CHUNKS - 1) / PAYLOAD_CHUNKS;

    // Cells
    for (int cell_index = 0; cell_index < cells; cell_index++) begin
      tb_cell_t cell_new;
      int ends;
      int lo;
      int hi;
      cell_new.header = '0;
      cell_new.chunks = '0;
      cell_new.bad = 1'b0;
      lo = cell_index * PAYLOAD_CHUNKS;
      hi = (lo + PAYLOAD_CHUNKS - 1 < total_chunks - 1) ? lo + PAYLOAD_CHUNKS - 1 : total_chunks - 1;
      cell_new.header.cell_type = mcast ? CELL_MCAST : CELL_UNICAST;
      cell_new.header.traffic_class = CLASS_WIDTH'(traffic_class);
      cell_new.header.src_fi = FI_ID_WIDTH'(src_fi);
      cell_new.header.src_port = HOST_PORT_WIDTH'(src_port);
      cell_new.header.dest = mcast ? DEST_WIDTH'(77) : DEST_WIDTH'(NODE_ID);
      cell_new.header.seg_start = cell_index == 0;
      cell_new.header.seg_end = cell_index == cells - 1;
      cell_new.header.seg_len = (mcast && cell_index == 0) ? SEG_LEN_WIDTH'(cells) : '0;
      cell_new.header.num_chunks = CHUNK_INDEX_WIDTH'(hi - lo + 1);
      if (mcast) begin
        cell_new.header.seq = SEQ_WIDTH'(mcast_seq[src_fi][traffic_class]);
        mcast_seq[src_fi][traffic_class] = (mcast_seq[src_fi][traffic_class] + 1) % SEQ_SPACE;
      end else begin
        cell_new.header.seq = SEQ_WIDTH'(unicast_seq[src_fi][traffic_class]);
        unicast_seq[src_fi][traffic_class] = (unicast_seq[src_fi][traffic_class] + 1) % SEQ_SPACE;
      end
      ends = 0;
      chunk_at = 0;
      for (int index = 0; index < packets; index++) begin
        int chunks;
        chunks = (lengths[index] + 15) / 16;
        for (int chunk = 0; chunk < chunks; chunk++) begin
          int position;
          position = chunk_at + chunk;
          if (position >= lo && position <= hi) begin
            for (int offset = 0; offset < CHUNK_BYTES; offset++) begin
              int byte_index;
              byte_index = chunk * CHUNK_BYTES + offset;
              if (byte_index < lengths[index]) begin
                cell_new.chunks[position-lo][offset*8+:8] =
                    packet_byte(key, ids[index], lengths[index], byte_index);
              end
            end
            if (position == lo && chunk != 0) cell_new.header.cont = 1'b1;
            if (chunk == chunks - 1) begin
              cell_new.header.ends[ends].last_chunk = CHUNK_INDEX_WIDTH'(position - lo);
              cell_new.header.ends[ends].last_bytes = 4'((lengths[index] - 1) % CHUNK_BYTES);
              ends++;
            end
          end
        end
        chunk_at += chunks;
      end
      cell_new.header.num_ends = 3'(ends);
      cell_list.push_back(cell_new);
    end

    // Expected packets, with those a lost cell touches marked
    for (int index = 0; index < packets; index++) begin
      expect_t entry;
      entry.id = ids[index];
      entry.len = lengths[index];
      entry.discarded = lose >= 0 && ((first_cell[index] <= lose && last_cell[index] >= lose) ||
                                      (mcast && last_cell[index] >= lose));
      entry.complete = lose < 0 || last_cell[index] < lose;
      entry.optional = mark_optional;
      if (mark_optional) optional_sent++;
      // Packets of a closed source are dropped whole
      if (!source_open[src_fi] && !entry.discarded) begin
        entry.discarded = 1'b1;
        discarded_expected++;
      end
      if (entry.discarded) discarded_expected++;
      expect_q[key].push_back(entry);
    end

    // Spray: unicast over every plane from the source's pointer, multicast on
    // the one plane its group follows
    for (int cell_index = 0; cell_index < cells; cell_index++) begin
      int plane;
      if (mcast) begin
        plane = (src_fi + src_port + traffic_class + plane_hint) % NUM_PLANES;
      end else begin
        plane = spray_plane[src_fi];
        spray_plane[src_fi] = (spray_plane[src_fi] + 1) % NUM_PLANES;
        unicast_cells_sent++;
      end
      if (cell_index != lose) begin
        queue_cell(plane, cell_list[cell_index], rand_range(0, skew));
      end else if (corrupt_lost) begin
        // The lost cell goes out with its check failed, and with damaged data
        cell_list[cell_index].bad = 1'b1;
        cell_list[cell_index].header.seq = ~cell_list[cell_index].header.seq;
        cell_list[cell_index].chunks[3] = ~cell_list[cell_index].chunks[3];
        queue_cell(plane, cell_list[cell_index], rand_range(0, skew));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Plane links: eight beats, at most one cycle of pause inside a cell as at
  // the control slot, planes independent
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles without finishing", cycle);
  end

  always @(posedge clk) begin
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      beat_valid[plane] <= 1'b0;
      cell_good[plane]  <= $urandom_range(1);
      if (!rst_n || !live) begin
        wire_busy[plane] = 1'b0;
      end else begin
        if (!wire_busy[plane] && plane_queue[plane].size() != 0 &&
            plane_queue[plane][0].ready_at <= cycle) begin
          wire_cell[plane] = plane_queue[plane].pop_front();
          wire_busy[plane] = 1'b1;
          wire_beat[plane] = 0;
          wire_paused[plane] = 1'b0;
        end
        if (wire_busy[plane] && wire_beat[plane] != 0 && !wire_paused[plane] &&
            $urandom_range(99) < gap_percent) begin
          wire_paused[plane] = 1'b1;
        end else if (wire_busy[plane]) begin
          logic [BEAT_WIDTH-1:0] data;
          int index;
          index = wire_beat[plane];
          if (index == 0) begin
            data = {wire_cell[plane].chunks[0], CHUNK_WIDTH'(wire_cell[plane].header)};
          end else begin
            data = {wire_cell[plane].chunks[2*index], wire_cell[plane].chunks[2*index-1]};
          end
          beat_valid[plane] <= 1'b1;
          beat[plane] <= '{sop: index == 0, eop: index == BEATS_PER_CELL - 1, data: data};
          if (index == BEATS_PER_CELL - 1) begin
            int src;
            src = int'(wire_cell[plane].header.src_fi);
            cell_good[plane] <= !wire_cell[plane].bad;
            if (wire_cell[plane].bad) bad_cells_sent++;
            else if (!source_open[src]) closed_cells++;
            else if (wire_cell[plane].header.cell_type == CELL_UNICAST) begin
              good_unicast_cells++;
              source_unicast_cells[src]++;
            end else mcast_cells_sent++;
          end
          wire_beat[plane] = index + 1;
          if (wire_beat[plane] == BEATS_PER_CELL) wire_busy[plane] = 1'b0;
        end
      end
    end
  end

  // Source reports, one flow per cycle
  always @(posedge clk) begin
    int flow;
    flow = int'(cycle % (NUM_FI * NUM_CLASSES));
    status_valid <= live;
    status <= '{
        src_fi: FI_ID_WIDTH'(flow / NUM_CLASSES),
        traffic_class: CLASS_WIDTH'(flow % NUM_CLASSES),
        next_seq: SEQ_WIDTH'(unicast_seq[flow/NUM_CLASSES][flow%NUM_CLASSES])
    };
  end

  // ---------------------------------------------------------------------------
  // Host ports: random ready, AXI rules, packets checked against the model
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    for (int port = 0; port < NUM_HOST_PORTS; port++) begin
      tready[port] <= rst_n && !hold_port[port] && ($urandom_range(99) < ready_percent[port]);
    end
  end

  logic [NUM_HOST_PORTS-1:0] prev_valid;
  logic [NUM_HOST_PORTS-1:0] prev_ready;
  logic [NUM_HOST_PORTS-1:0][HOST_DATA_WIDTH-1:0] prev_data;
  logic [NUM_HOST_PORTS-1:0] in_packet;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet  <= '0;
      prev_valid <= '0;
      if (tvalid != '0) fail("tvalid during reset");
    end else begin
      for (int port = 0; port < NUM_HOST_PORTS; port++) begin
        // Valid held until taken, with stable data
        if (prev_valid[port] && !prev_ready[port]) begin
          if (!tvalid[port]) fail($sformatf("port %0d dropped tvalid before tready", port));
          else if (tdata[port] != prev_data[port]) fail($sformatf("port %0d data changed", port));
        end
        // No gap once a packet has started
        if (in_packet[port] && !tvalid[port]) begin
          gap_cycles++;
          fail($sformatf("port %0d gap inside a packet", port));
        end
        if (tvalid[port] && !init_done) fail("tvalid before init done");
        if (tvalid[port] && tready[port]) begin
          take_transfer(port);
          in_packet[port] <= !tlast[port];
        end
        prev_valid[port] <= tvalid[port];
        prev_ready[port] <= tready[port];
        prev_data[port]  <= tdata[port];
      end
      if (credit_end_valid) begin
        credit_ends++;
        source_credit_ends[credit_end.src_fi]++;
        if (!source_open[credit_end.src_fi]) closed_credit_ends++;
      end
      if (events.loss_declared) losses_declared++;
      if (events.cell_dropped) cells_dropped++;
      if (events.mcast_room_drop) room_drops++;
      if (int'(u_dut.u_account.mcast_held_q) > max_mcast_held) begin
        max_mcast_held = int'(u_dut.u_account.mcast_held_q);
      end
      if (stress_cells_held() > max_held) max_held = stress_cells_held();
      if (events.quiet_drop) quiet_drops++;
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        class_delivered_cells += longint'(class_events.cell_delivered[traffic_class]);
        class_discards += int'(class_events.packet_discarded[traffic_class]);
        class_room_drops += int'(class_events.mcast_dropped[traffic_class]);
      end
      if (paused != '0 && sent_at_pause < 0) sent_at_pause = mcast_cells_sent;
    end
  end

  task automatic take_transfer(int port);
    int bytes;
    bit seen_zero;
    if (!rx_open[port]) begin
      rx_open[port] = 1'b1;
      rx_user[port] = tuser[port];
      rx_bytes[port].delete();
    end else if (tuser[port] != rx_user[port]) begin
      fail($sformatf("port %0d tuser changed inside a packet", port));
    end
    bytes = 0;
    seen_zero = 1'b0;
    for (int index = 0; index < HOST_KEEP_WIDTH; index++) begin
      if (tkeep[port][index]) begin
        if (seen_zero) fail($sformatf("port %0d tkeep not contiguous", port));
        bytes++;
      end else begin
        seen_zero = 1'b1;
      end
    end
    if (!tlast[port] && bytes != HOST_KEEP_WIDTH) fail($sformatf("port %0d short non-last", port));
    for (int index = 0; index < bytes; index++) rx_bytes[port].push_back(tdata[port][index*8+:8]);
    if (tlast[port]) begin
      check_packet(port);
      rx_open[port] = 1'b0;
    end
  endtask

  task automatic check_packet(int port);
    host_tx_user_t user;
    int key;
    int id;
    int len;
    expect_t entry;
    user = rx_user[port];
    key  = key_of(user.mcast, int'(user.src_fi), int'(user.src_port), int'(user.traffic_class));
    if (user.reserved != '0) fail("tuser reserved bits set");
    if (port != port_map[user.src_port]) begin
      fail($sformatf("packet of source port %0d on port %0d", user.src_port, port));
    end
    if (rx_bytes[port].size() < 8) begin
      fail($sformatf("port %0d packet of %0d bytes", port, rx_bytes[port].size()));
      return;
    end
    id = int'(rx_bytes[port][0]) | (int'(rx_bytes[port][1]) << 8) | (int'(rx_bytes[port][2]) << 16);
    id = id & 32'hffffff;
    // Skip packets expected to be discarded; the next must match
    forever begin
      if (expect_q[key].size() == 0) begin
        fail($sformatf("port %0d unexpected packet %0d of key %0d", port, id, key));
        return;
      end
      entry = expect_q[key].pop_front();
      // A packet that a room drop may have taken is skipped if it is not this one
      if (entry.optional && !entry.discarded && entry.id != id) begin
        optional_missing++;
        continue;
      end
      if (!entry.discarded) break;
      if (entry.id == id) fail($sformatf("packet %0d delivered though a cell was lost", id));
      discarded_skipped++;
    end
    if (entry.id != id) begin
      string text;
      text = "";
      for (int index = 0; index < 24 && index < rx_bytes[port].size(); index++) begin
        text = {text, $sformatf(" %02x", rx_bytes[port][index])};
      end
      fail($sformatf(
           "port %0d key %0d got packet %0d (%0d bytes:%s), expected %0d of %0d bytes",
           port,
           key,
           id,
           rx_bytes[port].size(),
           text,
           entry.id,
           entry.len
           ));
      return;
    end
    len = rx_bytes[port].size();
    if (len != entry.len)
      fail($sformatf("packet %0d length %0d, expected %0d", id, len, entry.len));
    for (int index = 0; index < len && index < entry.len; index++) begin
      if (rx_bytes[port][index] != packet_byte(key, id, entry.len, index)) begin
        fail($sformatf("packet %0d byte %0d wrong", id, index));
        break;
      end
    end
    received++;
    if (entry.optional) optional_received++;
    class_bytes[port][user.traffic_class] += len;
    class_order[port].push_back(int'(user.traffic_class));
  endtask

  // ---------------------------------------------------------------------------
  // Scenario control
  // ---------------------------------------------------------------------------
  function automatic int outstanding();
    int count;
    count = 0;
    for (int key = 0; key < NUM_KEYS; key++) begin
      foreach (expect_q[key][index]) begin
        if (!expect_q[key][index].discarded && !expect_q[key][index].optional) count++;
      end
    end
    return count;
  endfunction

  function automatic bit planes_idle();
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (plane_queue[plane].size() != 0 || wire_busy[plane]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_drained(int limit, string what);
    int waited;
    waited = 0;
    while ((outstanding() != 0 || !planes_idle()) && waited < limit) begin
      repeat (50) @(posedge clk);
      waited += 50;
    end
    if (outstanding() != 0) begin
      for (int key = 0; key < NUM_KEYS; key++) begin
        foreach (expect_q[key][index]) begin
          if (!expect_q[key][index].discarded && !expect_q[key][index].optional) begin
            $display("  key %0d (multicast %0d, source %0d, port %0d, class %0d): packet %0d",
                     key, key / (MAX_FI * NUM_HOST_PORTS * NUM_CLASSES),
                     (key / (NUM_HOST_PORTS * NUM_CLASSES)) % MAX_FI,
                     (key / NUM_CLASSES) % NUM_HOST_PORTS, key % NUM_CLASSES,
                     expect_q[key][index].id);
          end
        end
      end
      fail($sformatf("%s: %0d packets not delivered", what, outstanding()));
    end
    // Discarded packets left at the tail of a flow are never skipped by a later one
    for (int key = 0; key < NUM_KEYS; key++) begin
      while (expect_q[key].size() != 0 && expect_q[key][0].discarded) begin
        void'(expect_q[key].pop_front());
        discarded_skipped++;
      end
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Sources hold back while any plane has a backlog, as credits would keep
  // plane skew well under the loss timeout
  task automatic wait_planes(int limit);
    bit busy;
    busy = 1'b1;
    while (busy) begin
      busy = 1'b0;
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (plane_queue[plane].size() > limit) busy = 1'b1;
      end
      if (busy) @(posedge clk);
    end
  endtask

  // Mixed unicast and multicast over every port, packed back to back
  task automatic run_traffic(int segments, int mix, int lose_every);
    for (int index = 0; index < segments; index++) begin
      bit mcast;
      int src_fi;
      int src_port;
      int traffic_class;
      int packets;
      int lose;
      mcast = rand_range(0, 4) == 0;
      src_fi = rand_range(0, NUM_FI - 1);
      src_port = rand_range(0, NUM_HOST_PORTS - 1);
      traffic_class = rand_range(0, NUM_CLASSES - 1);
      packets = rand_range(1, 6);
      lose = (lose_every != 0 && index % lose_every == lose_every - 1) ? 1 : -1;
      wait_planes(24);
      send_segment(mcast, src_fi, src_port, traffic_class, packets, mix, lose, 0, 40);
      wait_cycles(rand_range(0, 60));
      if (index % 50 == 49) begin
        $display("[%0d] %0d segments sent, %0d packets received", cycle, index + 1, received);
      end
    end
  endtask

  task automatic set_ready(int percent);
    for (int port = 0; port < NUM_HOST_PORTS; port++) ready_percent[port] = percent;
  endtask

  // Packing cases: several packets per cell, cells full of one packet, and
  // packets that end exactly on a cell boundary
  task automatic run_packing();
    $display("[%0d] packing: short, long and boundary packets", cycle);
    set_ready(70);
    for (int round = 0; round < 8; round++) begin
      send_segment(1'b0, round % NUM_FI, round % 4, 1, 8, 0, -1, 0, 10);
      send_segment(1'b0, (round + 1) % NUM_FI, (round + 1) % 4, 2, 3, 4, -1, 0, 10);
      send_segment(1'b1, (round + 2) % NUM_FI, (round + 2) % 4, 3, 5, 1, -1, 0, 10);
      send_segment(1'b0, (round + 3) % NUM_FI, round % 4, 4, 4, 1, -1, 0, 10);
      wait_cycles(200);
    end
    wait_drained(60000, "packing");
  endtask

  // Lost cells on unicast and multicast flows, each carrying one packet's
  // tail and the next packet's head where the segment allows it
  task automatic run_loss();
    $display("[%0d] loss: a lost cell in one segment of every four", cycle);
    set_ready(80);
    for (int index = 0; index < 60; index++) begin
      bit mcast;
      int lose;
      mcast = index % 3 == 0;
      // Packets of 300 to 400 bytes end inside every cell
      lose  = 1 + index % 3;
      wait_planes(24);
      send_segment(mcast, index % NUM_FI, index % 4, index % NUM_CLASSES, 10, 6, lose, 0, 30);
      send_segment(mcast, index % NUM_FI, index % 4, index % NUM_CLASSES, 3, 2, -1, 0, 30);
      // A lost middle cell of a long packet
      if (index % 5 == 4) begin
        send_segment(mcast, index % NUM_FI, index % 4, index % NUM_CLASSES, 2, 4, 3, 0, 30);
        send_segment(mcast, index % NUM_FI, index % 4, index % NUM_CLASSES, 2, 1, -1, 0, 30);
      end
      wait_cycles(rand_range(50, 150));
      if (index % 20 == 19)
        $display(
            "[%0d] loss: %0d segments, %0d packets received", cycle, 2 * (index + 1), received
        );
    end
    wait_drained(100000, "loss");
    $display("[%0d] loss: %0d packets discarded as expected", cycle, discarded_skipped);
    if (discarded_skipped != discarded_expected) begin
      fail($sformatf(
           "loss: %0d discarded packets accounted, %0d expected",
           discarded_skipped,
           discarded_expected
           ));
    end
  endtask

  // Every checked unicast cell and every declared loss ends one credit, and a
  // cell that failed its check ends none
  task automatic check_credit_ends();
    wait_cycles(LOSS_TIMEOUT * 3);
    $display("[%0d] credit ends: %0d, good unicast cells %0d, losses %0d, failed cells %0d",
             cycle, credit_ends, good_unicast_cells, losses_declared, bad_cells_sent);
    if (bad_cells_sent == 0) fail("no cell was sent with a failed check");
    if (credit_ends != good_unicast_cells + losses_declared) begin
      fail($sformatf("%0d credit ends, expected %0d", credit_ends,
                     good_unicast_cells + losses_declared));
    end
  endtask

  // Strict and weighted shares on one port with its backlog built first
  task automatic run_shares();
    int weights[NUM_WEIGHTED_CLASSES] = '{1, 1, 2, 4, 2, 3};
    longint window_bytes[NUM_CLASSES];
    int start_index;
    int sent_per_class[NUM_CLASSES];
    int total_weight;
    longint total_bytes;
    $display("[%0d] shares: port 0 backlogged, weights 1 1 2 4 2 3", cycle);
    for (int index = 0; index < NUM_WEIGHTED_CLASSES; index++) begin
      cfg.egress_weight[index] = WEIGHT_WIDTH'(weights[index]);
    end
    set_ready(100);
    hold_port[0] = 1'b1;
    // Equal backlog in every class, 1,000-byte packets so a run is one packet
    for (int round = 0; round < 6; round++) begin
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        // Source port 3 maps to egress port 0
        send_segment(1'b0, round % NUM_FI, 3, traffic_class, 4, 7, -1, 0, 0);
        wait_cycles(60);
      end
    end
    while (!planes_idle()) @(posedge clk);
    wait_cycles(2000);
    class_order[0].delete();
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      class_bytes[0][traffic_class] = 0;
    end
    hold_port[0] = 1'b0;
    wait_drained(60000, "shares");

    // After the packets the port had already taken up while held (the words
    // held, four return slots and two descriptors), 7 then 6, then the
    // weighted classes
    begin
      int phase;
      phase = 7;
      for (int index = COMMITTED_PACKETS; index < class_order[0].size(); index++) begin
        int got;
        got = class_order[0][index];
        if (got > phase) fail($sformatf("shares: class %0d after class %0d", got, phase));
        if (got >= 6 && got < phase) phase = got;
        if (got < 6) phase = 5;
      end
    end

    // Weighted window: from the first weighted packet until a class runs out
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      window_bytes[traffic_class]   = 0;
      sent_per_class[traffic_class] = 0;
    end
    start_index = COMMITTED_PACKETS;
    while (start_index < class_order[0].size() && class_order[0][start_index] >= 6) start_index++;
    for (int index = start_index; index < class_order[0].size(); index++) begin
      int got;
      bit exhausted;
      got = class_order[0][index];
      sent_per_class[got]++;
      exhausted = 1'b0;
      for (int traffic_class = 0; traffic_class < NUM_WEIGHTED_CLASSES; traffic_class++) begin
        if (sent_per_class[traffic_class] == 24) exhausted = 1'b1;
      end
      if (exhausted) break;
      window_bytes[got] += 1000;
    end
    total_weight = 0;
    total_bytes  = 0;
    for (int index = 0; index < NUM_WEIGHTED_CLASSES; index++) begin
      total_weight += weights[index];
      total_bytes += window_bytes[index];
    end
    if (total_bytes < 50000) fail($sformatf("shares: only %0d bytes in the window", total_bytes));
    for (int index = 0; index < NUM_WEIGHTED_CLASSES; index++) begin
      real share;
      real target;
      share  = real'(window_bytes[index]) / real'(total_bytes);
      target = real'(weights[index]) / real'(total_weight);
      $display("[%0d] shares: class %0d weight %0d got %0.3f of %0d bytes, target %0.3f", cycle,
               index, weights[index], share, total_bytes, target);
      if (share < target * 0.8 || share > target * 1.2) begin
        fail($sformatf("shares: class %0d share %0.3f, target %0.3f", index, share, target));
      end
    end
  endtask

  function automatic int stress_cells();
    int count;
    count = 0;
    for (int plane = 0; plane < NUM_PLANES; plane++) count += plane_queue[plane].size();
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      count += int'(held[traffic_class]);
    end
    return count + int'(u_dut.u_account.mcast_held_q);
  endfunction

  function automatic int stress_cells_held();
    int count;
    count = int'(u_dut.u_account.mcast_held_q);
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      count += int'(held[traffic_class]);
    end
    return count;
  endfunction

  function automatic int unicast_held();
    int count;
    count = 0;
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      count += int'(held[traffic_class]);
    end
    return count;
  endfunction

  // Thresholds and limits at their reset values of the register chapter
  task automatic set_reset_limits();
    cfg.total_limit = CREDIT_COUNT_WIDTH'(2048);
    cfg.mcast_pause_threshold = CELL_COUNT_WIDTH'(768);
    cfg.mcast_resume_threshold = CELL_COUNT_WIDTH'(640);
    cfg.mcast_total_pause_threshold = CELL_COUNT_WIDTH'(1024);
    cfg.mcast_total_resume_threshold = CELL_COUNT_WIDTH'(896);
  endtask

  // Fill with unicast up to a number of cells sent, every port held
  task automatic fill_unicast(int cells);
    int index;
    index = 0;
    while (unicast_cells_sent < cells) begin
      wait_planes(24);
      send_segment(1'b0, index % NUM_FI, index % 4, index % NUM_CLASSES, 6, 2, -1, 0, 20);
      index++;
    end
    while (!planes_idle()) @(posedge clk);
    wait_cycles(500);
  endtask

  // Send a multicast segment on a given plane. The source and its port
  // follow the plane, so every flow stays on one plane and keeps its order.
  task automatic send_on_plane(int plane, int index, int packets, int mix);
    int src_fi;
    int src_port;
    int traffic_class;
    int hint;
    src_fi = plane % NUM_FI;
    src_port = (plane / NUM_FI) % NUM_HOST_PORTS;
    traffic_class = index % NUM_CLASSES;
    hint = ((plane - src_fi - src_port - traffic_class) % NUM_PLANES + NUM_PLANES) % NUM_PLANES;
    send_segment(1'b1, src_fi, src_port, traffic_class, packets, mix, -1, hint, 0);
  endtask

  // The buffer takes unicast cells far past 2,048 without a drop, and
  // multicast stops at EGRESS_CELLS minus TOTAL_LIMIT, dropping only what the
  // cap refuses
  task automatic run_capacity();
    int target;
    int held_now;
    int cap;
    int mcast_index;
    int base_room;
    int base_received;
    $display("[%0d] capacity: unicast past 2,048 cells, every port held", cycle);
    set_ready(100);
    set_reset_limits();
    cfg.mcast_pause_threshold = CELL_COUNT_WIDTH'(8000);
    cfg.mcast_resume_threshold = CELL_COUNT_WIDTH'(7000);
    cfg.mcast_total_pause_threshold = CELL_COUNT_WIDTH'(8000);
    cfg.mcast_total_resume_threshold = CELL_COUNT_WIDTH'(7000);
    for (int port = 0; port < NUM_HOST_PORTS; port++) hold_port[port] = 1'b1;
    target = EGRESS_CELLS - 128;
    fill_unicast(target);
    held_now = unicast_held();
    $display("[%0d] capacity: %0d unicast cells sent, %0d held, most held %0d, %0d dropped",
             cycle, unicast_cells_sent, held_now, max_held, cells_dropped);
    // The four ports take at most a few dozen cells into their word buffers
    if (held_now < unicast_cells_sent - 64 || held_now > unicast_cells_sent) begin
      fail($sformatf("capacity: %0d unicast cells held of %0d sent", held_now, unicast_cells_sent));
    end
    if (held_now <= 2048) fail("capacity: the buffer held no more than 2,048 cells");
    if (cells_dropped != 0) fail($sformatf("capacity: %0d cells dropped", cells_dropped));
    for (int port = 0; port < NUM_HOST_PORTS; port++) hold_port[port] = 1'b0;
    wait_drained(200000, "capacity unicast");

    // Multicast cap: one 64-byte packet per single-cell segment, so a cell
    // dropped for room takes exactly one packet
    cfg.total_limit = CREDIT_COUNT_WIDTH'(3072);
    cap = EGRESS_CELLS - 3072;
    $display("[%0d] capacity: multicast against a cap of %0d cells", cycle, cap);
    for (int port = 0; port < NUM_HOST_PORTS; port++) hold_port[port] = 1'b1;
    max_mcast_held = 0;
    base_room = room_drops;
    base_received = optional_received;
    mark_optional = 1'b1;
    mcast_index = 0;
    while (optional_sent < cap + 256) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (plane_queue[plane].size() < 4) begin
          send_on_plane(plane, mcast_index, 1, 0);
          mcast_index++;
        end
      end
      @(posedge clk);
    end
    mark_optional = 1'b0;
    while (!planes_idle()) @(posedge clk);
    wait_cycles(500);
    $display("[%0d] capacity: %0d multicast cells sent, most held %0d, %0d dropped for room",
             cycle, optional_sent, max_mcast_held, room_drops - base_room);
    // Cells in flight when the count reached the cap, at most two per plane
    if (max_mcast_held > cap + 2 * NUM_PLANES) begin
      fail($sformatf("capacity: %0d multicast cells held, cap %0d and %0d in flight",
                     max_mcast_held, cap, 2 * NUM_PLANES));
    end
    // The held ports still take a few dozen cells into their word buffers,
    // which frees room for as many more
    if (room_drops - base_room < optional_sent - cap - 64) begin
      fail($sformatf("capacity: %0d drops for room, at least %0d expected", room_drops - base_room,
                     optional_sent - cap - 64));
    end
    if (class_room_drops != room_drops) begin
      fail($sformatf("capacity: %0d class drop events, %0d drop events", class_room_drops,
                     room_drops));
    end
    for (int port = 0; port < NUM_HOST_PORTS; port++) hold_port[port] = 1'b0;
    for (int waited = 0; waited < 200000 &&
         optional_received - base_received + room_drops - base_room < optional_sent; waited += 50)
      wait_cycles(50);
    wait_cycles(2000);
    // The packets left in the model are missing too
    for (int key = 0; key < NUM_KEYS; key++) begin
      while (expect_q[key].size() != 0 && expect_q[key][0].optional) begin
        void'(expect_q[key].pop_front());
        optional_missing++;
      end
    end
    $display("[%0d] capacity: %0d multicast packets delivered, %0d missing, %0d drops for room",
             cycle, optional_received - base_received, optional_missing, room_drops - base_room);
    // Every multicast packet sent was either delivered or dropped for room
    if (optional_received - base_received + optional_missing != optional_sent) begin
      fail($sformatf("capacity: %0d delivered and %0d missing of %0d multicast packets",
                     optional_received - base_received, optional_missing, optional_sent));
    end
    if (optional_missing != room_drops - base_room) begin
      fail($sformatf("capacity: %0d multicast packets missing, %0d drops for room counted",
                     optional_missing, room_drops - base_room));
    end
  endtask

  // Multicast reserve at the reset values: unicast holds its TOTAL_LIMIT and
  // every plane carries 54-cell segments. Once the pause rises, each plane
  // goes on for the pause delay and a lost control beat (132 cycles), then
  // ends its segment and sends one more whole. No multicast cell may be
  // dropped for room.
  task automatic run_reserve();
    longint paused_at;
    longint effect_at;
    int mcast_index;
    int held_at_pause;
    $display("[%0d] reserve: unicast at its limit, 54-cell multicast segments on %0d planes",
             cycle, NUM_PLANES);
    set_ready(100);
    set_reset_limits();
    for (int port = 0; port < NUM_HOST_PORTS; port++) hold_port[port] = 1'b1;
    fill_unicast(2048);
    $display("[%0d] reserve: %0d unicast cells held", cycle, unicast_held());
    frame_rate = 1'b1;
    max_mcast_held = 0;
    mcast_index = 0;
    paused_at = -1;
    effect_at = -1;
    held_at_pause = 0;
    while (effect_at < 0 || cycle < effect_at) begin
      if (paused != '0 && paused_at < 0) begin
        paused_at = cycle;
        effect_at = cycle + 3 * FRAME_CYCLES + FRAME_CYCLES;
        held_at_pause = int'(u_dut.u_account.mcast_held_q);
        $display("[%0d] reserve: pause %b with %0d multicast cells held", cycle, paused,
                 held_at_pause);
      end
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (plane_queue[plane].size() == 0) begin
          // 3,584 bytes of short packets and a 9,216-byte packet make 54 cells
          forced_lengths = '{1792, 1792, 9216};
          send_on_plane(plane, mcast_index, 3, 0);
          mcast_index++;
        end
      end
      @(posedge clk);
    end
    // Pause in effect: each plane ends its segment and starts one more
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      forced_lengths = '{1792, 1792, 9216};
      send_on_plane(plane, mcast_index, 3, 0);
      mcast_index++;
    end
    while (!planes_idle()) @(posedge clk);
    wait_cycles(500);
    $display("[%0d] reserve: %0d segments, most multicast held %0d of %0d, %0d dropped for room",
             cycle, mcast_index, max_mcast_held, EGRESS_CELLS - 2048, room_drops);
    if (paused_at < 0) fail("reserve: multicast never paused");
    if (room_drops != 0) fail($sformatf("reserve: %0d multicast cells dropped for room", room_drops));
    if (cells_dropped != 0) fail($sformatf("reserve: %0d cells dropped", cells_dropped));
    if (max_mcast_held > EGRESS_CELLS - 2048) fail("reserve: multicast above its room");
    frame_rate = 1'b0;
    for (int port = 0; port < NUM_HOST_PORTS; port++) hold_port[port] = 1'b0;
    wait_drained(300000, "reserve");
  endtask

  // Every port held until long packets wait on all four, then all released at
  // once, so the reads of four ports at full rate meet
  task automatic run_stress();
    $display("[%0d] stress: four ports backlogged with long packets, then released", cycle);
    set_ready(100);
    for (int port = 0; port < NUM_HOST_PORTS; port++) hold_port[port] = 1'b1;
    // Stop adding once 700 cells wait, well inside the buffer
    for (int index = 0; index < 40 && stress_cells() < 700; index++) begin
      wait_planes(8);
      send_segment(index % 6 == 5, index % NUM_FI, index % 4, index % NUM_CLASSES, 3,
                   (index % 3 == 0) ? 4 : 3, -1, 0, 20);
    end
    while (!planes_idle()) @(posedge clk);
    wait_cycles(500);
    $display("[%0d] stress: %0d unicast cells held, releasing every port", cycle,
             held[0] + held[1] + held[2] + held[3] + held[4] + held[5] + held[6] + held[7]);
    for (int port = 0; port < NUM_HOST_PORTS; port++) hold_port[port] = 1'b0;
    wait_drained(100000, "stress");
  endtask

  // Multicast pause at one threshold: every port held, multicast sent until
  // the pause must be on, then the ports released and the pause must end.
  // The pause may come only once more cells than the threshold were sent.
  task automatic pause_round(string name, int threshold, int mix, int packets,
                             logic [NUM_CLASSES-1:0] expect_paused, int traffic_class);
    int base;
    $display("[%0d] pause: %s threshold %0d", cycle, name, threshold);
    for (int port = 0; port < NUM_HOST_PORTS; port++) hold_port[port] = 1'b1;
    base = mcast_cells_sent;
    sent_at_pause = -1;
    // The ports take up to about fifty cells into their own buffers
    for (int index = 0; mcast_cells_sent - base <= threshold + 90; index++) begin
      wait_planes(8);
      send_segment(1'b1, index % NUM_FI, index % 4,
                   (traffic_class < 0) ? index % NUM_CLASSES : traffic_class, packets, mix, -1,
                   index % NUM_PLANES, 4);
      while (!planes_idle()) @(posedge clk);
    end
    wait_cycles(60);
    if (paused != expect_paused) begin
      fail($sformatf("%s: pause %b after %0d cells, expected %b", name, paused,
                     mcast_cells_sent - base, expect_paused));
    end
    if (sent_at_pause >= 0 && sent_at_pause - base <= threshold) begin
      fail($sformatf("%s: pause after only %0d cells", name, sent_at_pause - base));
    end
    for (int port = 0; port < NUM_HOST_PORTS; port++) hold_port[port] = 1'b0;
    wait_drained(100000, name);
    wait_cycles(60);
    if (paused != '0) fail($sformatf("%s: pause still on after the buffer drained", name));
    $display("[%0d] pause: %s on after %0d cells, off once drained", cycle, name,
             sent_at_pause - base);
  endtask

  task automatic run_pause();
    set_ready(100);
    // Total threshold: open segments of long packets count
    cfg.mcast_pause_threshold = CELL_COUNT_WIDTH'(4000);
    cfg.mcast_resume_threshold = CELL_COUNT_WIDTH'(3000);
    cfg.mcast_total_pause_threshold = CELL_COUNT_WIDTH'(120);
    cfg.mcast_total_resume_threshold = CELL_COUNT_WIDTH'(60);
    pause_round("total", 120, 4, 2, '1, -1);
    // Threshold of complete packets of one class: short packets of class 3,
    // each complete in its cell, pause class 3 alone
    cfg.mcast_pause_threshold = CELL_COUNT_WIDTH'(100);
    cfg.mcast_resume_threshold = CELL_COUNT_WIDTH'(50);
    cfg.mcast_total_pause_threshold = CELL_COUNT_WIDTH'(4000);
    cfg.mcast_total_resume_threshold = CELL_COUNT_WIDTH'(3000);
    pause_round("complete", 100, 0, 40, 8'b0000_1000, 3);
  endtask

  // Reset in mid-traffic, then traffic again from a new session
  task automatic run_reset();
    $display("[%0d] reset: traffic, then a reset while it flows", cycle);
    set_ready(60);
    run_traffic(60, 5, 0);
    wait_cycles(300);
    // Change reset away from the clock edge, as an asynchronous reset would
    @(negedge clk);
    rst_n = 1'b0;
    live  = 1'b0;
    wait_cycles(3);
    // Everything in flight is gone; sources start again at sequence 0
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      plane_queue[plane].delete();
      plane_last_at[plane] = 0;
    end
    for (int key = 0; key < NUM_KEYS; key++) expect_q[key].delete();
    for (int src = 0; src < MAX_FI; src++) begin
      spray_plane[src] = 0;
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        unicast_seq[src][traffic_class] = 0;
        mcast_seq[src][traffic_class]   = 0;
      end
    end
    for (int port = 0; port < NUM_HOST_PORTS; port++) rx_open[port] = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (tvalid != '0) fail("tvalid in the first cycle after reset");
    wait (init_done);
    live = 1'b1;
    $display("[%0d] reset: init done again", cycle);
    run_traffic(100, 5, 0);
    wait_drained(100000, "reset");
  endtask

  // Ask for a flush of one source and wait until it is taken, changing the
  // request away from the clock edge. Returns the cycle it was taken in.
  task automatic request_flush(int src, output longint taken_at);
    @(negedge clk);
    flush_valid  = 1'b1;
    flush_source = FI_ID_WIDTH'(src);
    while (!flush_ready) @(negedge clk);
    taken_at = cycle;
    @(negedge clk);
    flush_valid = 1'b0;
  endtask

  // Every packet of a source not complete by now will not be delivered
  task automatic expect_flushed(int src);
    for (int mcast = 0; mcast < 2; mcast++) begin
      for (int port = 0; port < NUM_HOST_PORTS; port++) begin
        for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
          int key;
          key = key_of(mcast[0], src, port, traffic_class);
          foreach (expect_q[key][index]) begin
            if (!expect_q[key][index].complete && !expect_q[key][index].discarded) begin
              expect_q[key][index].discarded = 1'b1;
              discarded_expected++;
            end
          end
        end
      end
    end
  endtask

  // Flush of one source with its cells waiting for order, an open packet in
  // reassembly, an open multicast segment and complete packets held at a
  // stalled host port, while the other sources carry on. Cells of the source
  // that arrive during the flush and until it opens again are dropped, and no
  // credit end leaves for it. Then the source starts a new session at
  // sequence number 0.
  task automatic run_flush();
    localparam int VICTIM = 1;
    localparam int VICTIM_PORT = 0;
    localparam int FLUSH_TIMEOUT = 4000;
    longint taken_at;
    longint second_at;
    int credit_before;
    int unicast_before;
    int bound;
    $display("[%0d] flush: source %0d with cells waiting, open packets and a held port", cycle,
             VICTIM);
    // Timeouts well past the flush, so the flush alone ends the waits
    cfg.loss_timeout  = TIMER_WIDTH'(FLUSH_TIMEOUT);
    cfg.mcast_timeout = TIMER_WIDTH'(FLUSH_TIMEOUT);
    set_ready(90);
    hold_port[port_map[VICTIM_PORT]] = 1'b1;

    // Complete packets of the source, queued behind the held port
    send_segment(1'b0, VICTIM, VICTIM_PORT, 2, 4, 1, -1, 0, 10);
    send_segment(1'b0, VICTIM, VICTIM_PORT, 5, 3, 2, -1, 0, 10);
    // A long packet whose eleventh cell never comes: ten cells go to
    // reassembly as an open packet, and the rest wait for order
    send_segment(1'b0, VICTIM, VICTIM_PORT, 3, 1, 4, 10, 0, 10);
    // Short packets behind a missing cell of another class
    send_segment(1'b0, VICTIM, VICTIM_PORT, 6, 12, 0, 0, 0, 10);
    // A multicast segment whose tail never comes
    send_segment(1'b1, VICTIM, VICTIM_PORT, 4, 2, 3, 8, 0, 10);
    // Other sources carry on
    for (int index = 0; index < 12; index++) begin
      send_segment(index % 5 == 0, (index % 2 == 0) ? 0 : 2, index % 4, index % NUM_CLASSES, 3, 5,
                   -1, 0, 20);
    end
    while (!planes_idle()) @(posedge clk);
    wait_cycles(100);
    if (events.mcast_timeout) fail("flush: multicast timeout before the flush");

    // Close the source and flush it
    credit_before = source_credit_ends[VICTIM];
    unicast_before = source_unicast_cells[VICTIM];
    @(negedge clk);
    source_open[VICTIM] = 1'b0;
    request_flush(VICTIM, taken_at);
    $display("[%0d] flush: taken in cycle %0d, %0d credit ends and %0d cells of the source so far",
             cycle, taken_at, credit_before, unicast_before);
    expect_flushed(VICTIM);

    // Cells of the old session arriving during the flush, and a flush of
    // another source asked for at once, which waits for the first
    for (int index = 0; index < 4; index++) begin
      send_segment(index == 3, VICTIM, VICTIM_PORT, index, 3, 1, -1, 0, 5);
    end
    for (int index = 0; index < 6; index++) begin
      send_segment(1'b0, (index % 2 == 0) ? 0 : 3, index % 4, index % NUM_CLASSES, 2, 1, -1, 0, 20);
    end
    request_flush(VICTIM, second_at);
    // Bound of the specification: a sweep period and 64 cycles, and two
    // cycles for each cell of the source that waited for order, of which
    // there were fewer than its cells so far
    bound = NUM_FI * 8 + 64 + 2 * unicast_before;
    $display("[%0d] flush: the first flush ended by cycle %0d, %0d cycles after it was taken",
             cycle, second_at, second_at - taken_at);
    if (second_at - taken_at > bound) begin
      fail($sformatf("flush: took %0d cycles, bound %0d", second_at - taken_at, bound));
    end

    // The old session's cells are dropped and counted, and their losses and
    // credit ends never leave
    while (!planes_idle()) @(posedge clk);
    wait_cycles(FLUSH_TIMEOUT * 2);
    $display("[%0d] flush: %0d cells of the closed source dropped, %0d quiet drops counted",
             cycle, closed_cells, quiet_drops);
    if (closed_cells == 0) fail("flush: no cell arrived while the source was closed");
    if (quiet_drops != closed_cells) begin
      fail($sformatf("flush: %0d quiet drops, %0d cells of the closed source", quiet_drops,
                     closed_cells));
    end
    if (closed_credit_ends != 0) begin
      fail($sformatf("flush: %0d credit ends of the closed source", closed_credit_ends));
    end
    if (source_credit_ends[VICTIM] != credit_before) begin
      fail($sformatf("flush: credit ends of the source went from %0d to %0d", credit_before,
                     source_credit_ends[VICTIM]));
    end
    if (losses_declared != 0) fail($sformatf("flush: %0d losses declared", losses_declared));
    if (events.mcast_timeout) fail("flush: multicast timeout");

    // The complete packets still leave once the port runs
    hold_port[port_map[VICTIM_PORT]] = 1'b0;
    wait_drained(100000, "flush");
    $display("[%0d] flush: complete packets of the source delivered, %0d discarded", cycle,
             discarded_skipped);

    // New session: sequence numbers from 0, multicast epoch new
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      unicast_seq[VICTIM][traffic_class] = 0;
      mcast_seq[VICTIM][traffic_class]   = 0;
    end
    wait_cycles(NUM_FI * NUM_CLASSES + 8);
    @(negedge clk);
    source_open[VICTIM] = 1'b1;
    credit_before  = source_credit_ends[VICTIM];
    unicast_before = source_unicast_cells[VICTIM];
    for (int index = 0; index < 30; index++) begin
      wait_planes(24);
      send_segment(index % 4 == 3, VICTIM, index % 4, index % NUM_CLASSES, 3, 5, -1, 0, 20);
      send_segment(1'b0, 0, index % 4, index % NUM_CLASSES, 2, 1, -1, 0, 20);
    end
    wait_drained(100000, "flush new session");
    if (source_credit_ends[VICTIM] - credit_before !=
        source_unicast_cells[VICTIM] - unicast_before) begin
      fail($sformatf("flush: new session gave %0d credit ends for %0d unicast cells",
                     source_credit_ends[VICTIM] - credit_before,
                     source_unicast_cells[VICTIM] - unicast_before));
    end
    $display("[%0d] flush: new session delivered, %0d cells counted delivered by class",
             cycle, class_delivered_cells);
    if (class_delivered_cells == 0) fail("flush: no delivered cell counted by class");
    if (class_discards == 0) fail("flush: no discarded packet counted by class");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    void'($urandom(seed));
    cfg = '0;
    cfg.node_id = FI_ID_WIDTH'(NODE_ID);
    cfg.loss_timeout = TIMER_WIDTH'(LOSS_TIMEOUT);
    cfg.mcast_timeout = TIMER_WIDTH'(MCAST_TIMEOUT);
    cfg.total_limit = CREDIT_COUNT_WIDTH'(512);
    cfg.mcast_pause_threshold = CELL_COUNT_WIDTH'(200);
    cfg.mcast_resume_threshold = CELL_COUNT_WIDTH'(100);
    cfg.mcast_total_pause_threshold = CELL_COUNT_WIDTH'(576);
    cfg.mcast_total_resume_threshold = CELL_COUNT_WIDTH'(448);
    for (int port = 0; port < NUM_HOST_PORTS; port++) begin
      port_map[port] = (port + 1) % NUM_HOST_PORTS;
      cfg.port_map[port] = HOST_PORT_WIDTH'(port_map[port]);
      ready_percent[port] = 80;
      hold_port[port] = 1'b0;
      rx_open[port] = 1'b0;
    end
    for (int index = 0; index < NUM_WEIGHTED_CLASSES; index++) cfg.egress_weight[index] = 8'd1;
    beat_valid = '0;
    beat = '0;
    flush_valid = 1'b0;
    flush_source = '0;
    source_open = '1;
    cell_good = '0;
    tready = '0;
    $display("egress test %s, seed %0d, %0d FIs, %0d planes", test_name, seed, NUM_FI, NUM_PLANES);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    live = 1'b1;
    $display("[%0d] init done", cycle);

    case (test_name)
      "traffic": begin
        set_ready(75);
        run_traffic(300, 5, 0);
        wait_drained(200000, "traffic");
      end
      "packing": run_packing();
      "loss": run_loss();
      "bad": begin
        corrupt_lost = 1'b1;
        gap_percent  = 20;
        run_loss();
        check_credit_ends();
      end
      "shares": run_shares();
      "pause": run_pause();
      "reset": run_reset();
      "stress": run_stress();
      "flush": run_flush();
      "capacity": run_capacity();
      "reserve": run_reserve();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    wait_cycles(50);
    if (received == 0) fail("no packet was delivered");
    if (events.gap_error) fail("gap error event");
    $display(
        "[%0d] %0d packets delivered intact, %0d discarded as expected, %0d credit ends, %0d errors",
        cycle, received, discarded_skipped, credit_ends, errors);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
