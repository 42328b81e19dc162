// FI ingress testbench model

package fi_ingress_tb_pkg;

  import ats_pkg::*;

  localparam int PORTS = NUM_HOST_PORTS;
  localparam int KEYS = PORTS * 1024;

  typedef enum int {
    PKT_GOOD,
    PKT_SHORT,
    PKT_LONG,
    PKT_KEEP_ZERO,
    PKT_KEEP_GAP,
    PKT_MIDDLE_PARTIAL,
    PKT_BAD_DEST
  } pkt_kind_e;

  // One host packet with its transfers
  class fi_packet;
    int id;
    int port;
    int len;
    byte unsigned data[];
    bit mcast;
    int traffic_class;
    int dest;
    int queue;
    pkt_kind_e kind;
    longint first_time;
    longint last_time;
    logic [HOST_DATA_WIDTH-1:0] beat_data[$];
    logic [HOST_KEEP_WIDTH-1:0] beat_keep[$];

    function bit bad();
      return kind != PKT_GOOD;
    endfunction

    // Build the transfers, with the fault of its kind
    function void build(int num_fi);
      int beats;
      int fault_beat;
      beats = (len + 63) / 64;
      queue = mcast ? num_fi * NUM_CLASSES + traffic_class : dest * NUM_CLASSES + traffic_class;
      beat_data.delete();
      beat_keep.delete();
      fault_beat = (beats > 1) ? int'($urandom_range(beats - 1, 0)) : 0;
      if (kind == PKT_MIDDLE_PARTIAL)
        fault_beat = (beats > 1) ? int'($urandom_range(beats - 2, 0)) : 0;
      for (int b = 0; b < beats; b++) begin
        logic [HOST_DATA_WIDTH-1:0] word;
        logic [HOST_KEEP_WIDTH-1:0] keep;
        int count;
        count = (b == beats - 1) ? len - 64 * b : 64;
        for (int i = 0; i < 16; i++) word[32*i+:32] = $urandom;
        keep = '0;
        for (int i = 0; i < count; i++) begin
          word[8*i+:8] = data[64*b+i];
          keep[i] = 1'b1;
        end
        if (kind == PKT_KEEP_ZERO && b == fault_beat) keep = '0;
        if (kind == PKT_KEEP_GAP && b == beats - 1) begin
          keep = '0;
          keep[0] = 1'b1;
          keep[2+$urandom_range(count>3?count-3 : 0, 0)] = 1'b1;
        end
        if (kind == PKT_MIDDLE_PARTIAL && b == fault_beat && b != beats - 1) begin
          keep = '0;
          for (int i = 0; i < 33; i++) keep[i] = 1'b1;
        end
        beat_data.push_back(word);
        beat_keep.push_back(keep);
      end
    endfunction
  endclass

  // A packet's end counts from when its last transfer leaves the port's input
  // slice, because a packet waiting for admission sits there with tready
  // high. The testbench queues each packet at its first transfer, and a monitor
  // bound into each port takes it off when its last transfer leaves.
  fi_packet entering[PORTS][$];
  longint now_cycle;

  int slice_calls;
  int slice_hits;

  // Keep the counters. Without a store to a package variable here, the
  // optimizer of Verilator 5.052 dropped the store to the packet, and the
  // model saw no end times. The model reports an end time of zero as an error.
  function automatic void slice_last(int port);
    slice_calls++;
    if (entering[port].size() == 0) return;
    slice_hits++;
    entering[port][0].last_time = now_cycle;
    void'(entering[port].pop_front());
  endfunction

  // Packing model: walks every cell read out of a queue against the packets
  // sent to it and the rules of the cell format
  // CRC-32 of zlib, bit by bit, written from the polynomial alone
  function automatic logic [31:0] zlib_crc32(byte unsigned bytes[CELL_BYTES]);
    logic [31:0] state;
    state = 32'hFFFF_FFFF;
    for (int n = 0; n < CELL_BYTES; n++) begin
      state ^= 32'(bytes[n]);
      for (int b = 0; b < 8; b++) state = state[0] ? (state >> 1) ^ 32'hEDB8_8320 : state >> 1;
    end
    return ~state;
  endfunction

  class fi_pack_model;
    int num_fi;
    int node_id;
    int seg_limit;
    int idle;
    int idle_floor;
    int sweep_bound;
    int errors;
    int cells;
    int packets;
    int segments;
    int idle_closes;
    int limit_closes;
    int full_end_closes;
    int group_closes;
    int max_ends;
    int crc_cells;
    int crc_idle_cells;
    int crc_limit_cells;
    longint min_idle_gap = 64'h7fffffff;
    int max_error_print = 20;

    fi_packet expected[KEYS][$];
    int offset[KEYS];
    int seg_cells[KEYS];
    bit in_seg[KEYS];
    longint last_end_time[KEYS];
    int last_group[KEYS];
    int seg_owner[1024];
    longint notice_time[1024][$];
    int notice_cells[1024][$];
    int notice_group[1024][$];
    fi_packet dropped[KEYS][$];

    function new(int num_fi, int node_id, int seg_limit, int idle);
      this.num_fi = num_fi;
      this.node_id = node_id;
      // The limit in force is SEG_LEN held to 1 to 88
      this.seg_limit = (seg_limit < 1) ? 1 : (seg_limit > PACKER_SEG_LEN_MAX) ? PACKER_SEG_LEN_MAX :
          seg_limit;
      this.idle = idle;
      this.idle_floor = idle;
      this.sweep_bound = 2 * (num_fi * NUM_CLASSES + NUM_CLASSES) + 64;
      for (int i = 0; i < KEYS; i++) begin
        offset[i] = 0;
        seg_cells[i] = 0;
        in_seg[i] = 0;
        last_end_time[i] = 0;
        last_group[i] = -1;
      end
      for (int q = 0; q < 1024; q++) seg_owner[q] = -1;
    endfunction

    function void error(string text);
      errors++;
      if (errors <= max_error_print) $display("ERROR model: %s", text);
    endfunction

    function void add_packet(fi_packet packet);
      expected[packet.port*1024+packet.queue].push_back(packet);
    endfunction

    // A dropped multicast packet still closes an open cell of another group
    function void add_dropped(fi_packet packet);
      if (packet.mcast) dropped[packet.port*1024+packet.queue].push_back(packet);
    endfunction

    function bit dropped_group_change(int key, longint from_time, longint to_time, int group);
      while (dropped[key].size() != 0 && dropped[key][0].first_time < from_time)
      void'(dropped[key].pop_front());
      foreach (dropped[key][i]) begin
        if (dropped[key][i].first_time <= to_time && dropped[key][i].dest != group) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void seg_notice(int queue, longint now, int cells, int group);
      notice_time[queue].push_back(now);
      notice_cells[queue].push_back(cells);
      notice_group[queue].push_back(group);
    endfunction

    // Every packet accounted for at the end
    function void final_check();
      for (int k = 0; k < KEYS; k++) begin
        if (expected[k].size() != 0) begin
          error($sformatf(
                "port %0d queue %0d: %0d packets never delivered",
                k / 1024,
                k % 1024,
                expected[k].size()
                ));
        end
        if (in_seg[k])
          error($sformatf("port %0d queue %0d: segment left open", k / 1024, k % 1024));
      end
      for (int q = 0; q < 1024; q++) begin
        if (notice_time[q].size() != 0) begin
          error($sformatf("queue %0d: %0d segment notices without cells", q, notice_time[q].size()
                ));
        end
      end
    endfunction

    function void check_cell(int queue, logic [CELL_BYTES*8-1:0] cell_bits, bit rsp_start,
                             bit rsp_end, longint now);
      cell_header_t header;
      int port;
      int key;
      bit is_mcast;
      int ends_seen;
      int end_chunk[MAX_PACKET_ENDS];
      bit last_is_end;
      int chunk_count;
      byte unsigned image[CELL_BYTES];

      cells++;
      header = cell_bits[127:0];
      port = header.src_port;
      key = port * 1024 + queue;
      is_mcast = (queue >= num_fi * NUM_CLASSES);

      // Fixed header fields
      if (header.cell_type != (is_mcast ? CELL_MCAST : CELL_UNICAST)) begin
        error($sformatf("queue %0d: cell type %0d", queue, header.cell_type));
      end
      if (header.traffic_class != 3'(queue % NUM_CLASSES)) begin
        error($sformatf("queue %0d: class %0d", queue, header.traffic_class));
      end
      if (header.src_fi != 6'(node_id))
        error($sformatf("queue %0d: src_fi %0d", queue, header.src_fi));
      if (!is_mcast && header.dest != 12'(queue / NUM_CLASSES)) begin
        error($sformatf("queue %0d: dest %0d", queue, header.dest));
      end
      if (header.seq != 0 || header.epoch != 0 || header.seg_len != 0 || header.reserved != 0) begin
        error($sformatf("queue %0d: stamped fields not zero", queue));
      end
      if (header.seg_start != rsp_start || header.seg_end != rsp_end) begin
        error($sformatf(
              "queue %0d: dequeue flags %0d%0d, header %0d%0d",
              queue,
              rsp_start,
              rsp_end,
              header.seg_start,
              header.seg_end
              ));
      end

      // Whole segments, never two ports inside one
      if (seg_owner[queue] < 0) begin
        if (!header.seg_start) error($sformatf("queue %0d: cell without segment start", queue));
        seg_owner[queue] = port;
      end else if (seg_owner[queue] != port || header.seg_start) begin
        error($sformatf(
              "queue %0d: port %0d inside a segment of port %0d", queue, port, seg_owner[queue]));
        seg_owner[queue] = port;
      end
      if (header.seg_start == in_seg[key]) begin
        error($sformatf("port %0d queue %0d: seg_start %0d", port, queue, header.seg_start));
      end
      in_seg[key] = 1'b1;
      seg_cells[key]++;

      if (header.cont != (offset[key] != 0)) begin
        error($sformatf(
              "port %0d queue %0d: cont %0d, offset %0d", port, queue, header.cont, offset[key]));
      end
      chunk_count = header.num_chunks;
      if (chunk_count < 1 || chunk_count > PAYLOAD_CHUNKS || header.num_ends > MAX_PACKET_ENDS) begin
        error($sformatf(
              "port %0d queue %0d: num_chunks %0d num_ends %0d",
              port,
              queue,
              chunk_count,
              header.num_ends
              ));
        return;
      end

      // Walk the chunks against the packets, and build the cell they make
      foreach (image[n]) image[n] = 8'h00;
      ends_seen   = 0;
      last_is_end = 1'b0;
      for (int c = 0; c < chunk_count; c++) begin
        fi_packet packet;
        fi_packet finished;
        int count;
        last_is_end = 1'b0;
        if (expected[key].size() == 0) begin
          error($sformatf("port %0d queue %0d: chunk %0d with no packet expected", port, queue, c));
          return;
        end
        packet = expected[key][0];
        if (offset[key] == 0) begin
          // Packet start: joins this segment only if it came soon enough
          if (is_mcast && packet.dest != int'(header.dest)) begin
            error($sformatf(
                  "port %0d queue %0d: group %0d in a cell of group %0d",
                  port,
                  queue,
                  packet.dest,
                  header.dest
                  ));
          end
          if (!(header.seg_start && c == 0) && last_end_time[key] != 0 &&
              packet.first_time - last_end_time[key] > longint'(idle + sweep_bound)) begin
            error($sformatf(
                  "port %0d queue %0d: packet %0d joined after %0d idle cycles",
                  port,
                  queue,
                  packet.id,
                  packet.first_time - last_end_time[key]
                  ));
          end
        end
        count = packet.len - offset[key];
        if (count > CHUNK_BYTES) count = CHUNK_BYTES;
        for (int i = 0; i < count; i++) begin
          image[CHUNK_BYTES*(c+1)+i] = packet.data[offset[key]+i];
          if (cell_bits[8*(CHUNK_BYTES*(c+1)+i)+:8] != packet.data[offset[key]+i]) begin
            error($sformatf(
                  "port %0d queue %0d: packet %0d byte %0d differs",
                  port,
                  queue,
                  packet.id,
                  offset[key] + i
                  ));
            return;
          end
        end
        offset[key] += count;
        if (offset[key] == packet.len) begin
          packet_end_t expect_end;
          expect_end.last_chunk = 4'(c);
          expect_end.last_bytes = 4'(count - 1);
          if (ends_seen >= MAX_PACKET_ENDS) begin
            error($sformatf("port %0d queue %0d: more than four ends", port, queue));
          end else begin
            if (header.ends[ends_seen] != expect_end) begin
              error($sformatf(
                    "port %0d queue %0d: end %0d is %02h, expected %02h",
                    port,
                    queue,
                    ends_seen,
                    header.ends[ends_seen],
                    expect_end
                    ));
            end
            end_chunk[ends_seen] = c;
          end
          ends_seen++;
          offset[key] = 0;
          // Take the times from the popped handle itself
          finished = expected[key].pop_front();
          if (finished.last_time == 0) begin
            error($sformatf(
                  "port %0d queue %0d: packet %0d has no end time", port, queue, finished.id));
          end
          last_end_time[key] = finished.last_time;
          last_group[key] = finished.dest;
          packets++;
          last_is_end = 1'b1;
        end
      end
      if (ends_seen > max_ends) max_ends = ends_seen;

      // Padding and unused chunks read as zero, and the CRC covers the whole
      // cell with the CRC and the later stamped fields zero
      for (int n = CHUNK_BYTES; n < CELL_BYTES; n++) begin
        if (cell_bits[8*n+:8] != image[n]) begin
          error($sformatf(
                "port %0d queue %0d: byte %0d of the cell is %02h, expected %02h",
                port,
                queue,
                n,
                cell_bits[8*n+:8],
                image[n]
                ));
          break;
        end
      end
      begin
        cell_header_t bare;
        logic [31:0] expect_crc;
        bare = header;
        bare.crc = '0;
        for (int n = 0; n < CHUNK_BYTES; n++) image[n] = bare[8*n+:8];
        expect_crc = zlib_crc32(image);
        crc_cells++;
        if (header.crc != expect_crc) begin
          error($sformatf(
                "port %0d queue %0d: cell CRC %08h, expected %08h",
                port,
                queue,
                header.crc,
                expect_crc
                ));
        end
      end

      if (int'(header.num_ends) != ends_seen) begin
        error($sformatf(
              "port %0d queue %0d: num_ends %0d, expected %0d",
              port,
              queue,
              header.num_ends,
              ends_seen
              ));
      end
      for (int k = ends_seen; k < MAX_PACKET_ENDS; k++) begin
        if (header.ends[k] != '0)
          error($sformatf("port %0d queue %0d: unused end %0d set", port, queue, k));
      end

      // Close rules
      for (int k = 0; k < ends_seen && k < MAX_PACKET_ENDS; k++) begin
        if (seg_cells[key] >= seg_limit && end_chunk[k] != chunk_count - 1) begin
          error($sformatf(
                "port %0d queue %0d: segment of %0d cells went on past an end",
                port,
                queue,
                seg_cells[key]
                ));
        end
      end
      if (header.seg_end && !last_is_end) begin
        error($sformatf("port %0d queue %0d: segment ends inside a packet", port, queue));
      end
      if (chunk_count < PAYLOAD_CHUNKS && !header.seg_end) begin
        error($sformatf("port %0d queue %0d: part cell closed without a segment end", port, queue));
      end
      if (chunk_count == PAYLOAD_CHUNKS && last_is_end && !header.seg_end) begin
        error($sformatf(
              "port %0d queue %0d: full cell at a packet end without a segment end", port, queue));
      end
      if (chunk_count == PAYLOAD_CHUNKS && !last_is_end && header.seg_end) begin
        error($sformatf("port %0d queue %0d: segment end inside a packet", port, queue));
      end
      if (last_is_end && seg_cells[key] >= seg_limit && !header.seg_end) begin
        error($sformatf("port %0d queue %0d: segment limit passed", port, queue));
      end

      // Segment end against its notice
      if (header.seg_end) begin
        longint notice;
        int notice_count;
        int group;
        segments++;
        if (notice_time[queue].size() == 0) begin
          error($sformatf("queue %0d: segment end with no notice", queue));
          notice = now;
          notice_count = seg_cells[key];
          group = int'(header.dest);
        end else begin
          notice = notice_time[queue].pop_front();
          notice_count = notice_cells[queue].pop_front();
          group = notice_group[queue].pop_front();
        end
        if (notice_count != seg_cells[key]) begin
          error(
              $sformatf(
              "queue %0d: notice of %0d cells, segment has %0d", queue, notice_count, seg_cells[key]
              ));
        end
        if (group != (is_mcast ? int'(header.dest) : 0)) begin
          error($sformatf("queue %0d: notice group %0d", queue, group));
        end
        if (chunk_count == PAYLOAD_CHUNKS) begin
          full_end_closes++;
        end else if (seg_cells[key] >= seg_limit) begin
          limit_closes++;
          crc_limit_cells++;
        end else if (is_mcast && ((expected[key].size() != 0 &&
                     expected[key][0].dest != last_group[key]) ||
                     dropped_group_change(
                key, last_end_time[key], notice, last_group[key]
            ))) begin
          group_closes++;
        end else begin
          idle_closes++;
          crc_idle_cells++;
          if (idle_floor == idle && notice - last_end_time[key] < min_idle_gap)
            min_idle_gap = notice - last_end_time[key];
          if (notice - last_end_time[key] < longint'(idle_floor)) begin
            error($sformatf(
                  "port %0d queue %0d: idle close %0d cycles after the last end",
                  port,
                  queue,
                  notice - last_end_time[key]
                  ));
          end
        end
        seg_owner[queue] = -1;
        in_seg[key] = 1'b0;
        seg_cells[key] = 0;
        last_end_time[key] = 0;
      end
    endfunction
  endclass

endpackage
