// Fabric testbench types

// Planes of the fabric; fabric8.f builds the eight-plane one
`ifndef ATS_FABRIC_PLANES
`define ATS_FABRIC_PLANES 4
`endif

package ats_fabric_pkg;
  import ats_pkg::*;

  localparam int FABRIC_PLANES = `ATS_FABRIC_PLANES;

  // Common registers
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_PARAMS = 16'h004;
  localparam logic [15:0] REG_CTRL = 16'h008;
  localparam logic [15:0] REG_STATUS = 16'h00C;
  localparam logic [15:0] REG_ERR_STATUS = 16'h010;
  localparam logic [15:0] REG_ERR_ENABLE = 16'h014;
  localparam logic [15:0] REG_NODE_ID = 16'h020;
  localparam logic [15:0] REG_LINK_ENABLE_LO = 16'h024;
  localparam logic [15:0] REG_LINK_ENABLE_HI = 16'h028;
  localparam logic [15:0] REG_LINK_CFG = 16'h02C;
  localparam logic [15:0] REG_REFRESH = 16'h030;
  localparam logic [15:0] REG_LINK_STATE0 = 16'h040;
  localparam logic [15:0] REG_TBL_ADDR = 16'h200;
  localparam logic [15:0] REG_TBL_WDATA0 = 16'h204;
  localparam logic [15:0] REG_TBL_WDATA1 = 16'h208;
  localparam logic [15:0] REG_TBL_CMD = 16'h20C;
  localparam logic [15:0] REG_TBL_STATUS = 16'h210;
  localparam logic [15:0] REG_TBL_RDATA0 = 16'h214;
  localparam logic [15:0] REG_TBL_RDATA1 = 16'h218;

  // FI registers
  localparam logic [15:0] REG_SEG_LEN = 16'h100;
  localparam logic [15:0] REG_IDLE_CLOSE = 16'h104;
  localparam logic [15:0] REG_VOQ_ALPHA = 16'h108;
  localparam logic [15:0] REG_CLASS_THRESHOLD0 = 16'h110;
  localparam logic [15:0] REG_SCHED_WEIGHT0 = 16'h130;
  localparam logic [15:0] REG_REQUEST_WINDOW = 16'h148;
  localparam logic [15:0] REG_GRANT_LIFETIME = 16'h14C;
  localparam logic [15:0] REG_CREDIT_POOL = 16'h150;
  localparam logic [15:0] REG_TOTAL_LIMIT = 16'h154;
  localparam logic [15:0] REG_SOURCE_CAP = 16'h158;
  localparam logic [15:0] REG_CLASS_LIMIT0 = 16'h160;
  localparam logic [15:0] REG_LOSS_TIMEOUT = 16'h180;
  localparam logic [15:0] REG_MCAST_TIMEOUT = 16'h184;
  localparam logic [15:0] REG_PORT_MAP = 16'h188;
  localparam logic [15:0] REG_EGRESS_WEIGHT0 = 16'h190;
  localparam logic [15:0] REG_MCAST_PAUSE = 16'h1A8;
  localparam logic [15:0] REG_MCAST_RESUME = 16'h1AC;
  localparam logic [15:0] REG_EPOCH_MIN = 16'h1B0;
  localparam logic [15:0] REG_QUIET_TIME = 16'h1B4;
  localparam logic [15:0] REG_STOP_MARGIN = 16'h1B8;
  localparam logic [15:0] REG_STOP_HYSTERESIS = 16'h1BC;
  localparam logic [15:0] REG_MCAST_TOTAL_PAUSE = 16'h1C0;
  localparam logic [15:0] REG_MCAST_TOTAL_RESUME = 16'h1C4;

  // PE registers
  localparam logic [15:0] REG_OUT_WEIGHT0 = 16'h100;
  localparam logic [15:0] REG_ALPHA = 16'h118;
  localparam logic [15:0] REG_MCAST_CAP = 16'h11C;

  // Counters
  localparam logic [15:0] REG_PKT_DROP = 16'h300;
  localparam logic [15:0] REG_HDR_DROP = 16'h304;
  localparam logic [15:0] REG_ENTRY_DROP = 16'h308;
  localparam logic [15:0] REG_LINK_CELLS_TX = 16'h400;
  localparam logic [15:0] REG_LINK_CELLS_RX = 16'h404;
  localparam logic [15:0] REG_LINK_CRC_ERR = 16'h408;
  localparam logic [15:0] REG_LINK_DOWN = 16'h40C;
  localparam logic [15:0] REG_HOST_COUNTERS = 16'h3200;
  localparam logic [15:0] REG_VOQ_ENQ = 16'h8000;
  localparam logic [15:0] REG_VOQ_DEQ = 16'hA000;
  localparam logic [15:0] REG_LINK_COUNTERS = 16'h1000;
  localparam logic [15:0] REG_PE_OUT_CELLS = 16'h4000;
  localparam logic [15:0] REG_PE_OUT_REFUSED = 16'h5000;
  localparam logic [15:0] REG_PE_OUT_FULL_DROP = 16'h6000;
  localparam int LINK_FIELD_FULL_DROP = 10;
  localparam int LINK_FIELD_NO_ALLOWANCE = 11;
  localparam int ERR_PE_FULL_DROP = 4;
  localparam int ERR_PE_MCAST_DROP = 8;

  // Tables and reset values
  localparam int TBL_ROUTE = 0;
  localparam int TBL_GROUP = 1;
  localparam int TBL_SOURCE_WEIGHT = 2;
  localparam logic [31:0] ID_FI = 32'h4154_0101;
  localparam logic [31:0] ID_PE = 32'h4154_0201;
  localparam logic [7:0] PORT_MAP_IDENTITY = 8'hE4;

  // Error status bits
  localparam int ERR_FI_PKT_DROP = 0;
  localparam int ERR_LINK_LEFT_UP = 1;
  localparam int ERR_BAD_CRC = 2;
  localparam int ERR_ENTRY_DROP = 3;
  localparam int ERR_FI_CELL_LOST = 4;
  localparam int ERR_FI_QUIET_DROP = 5;
  localparam int ERR_TABLE = 6;
  localparam int ERR_CRC_LIMIT = 7;
  localparam int ERR_FI_QUEUE_OVER = 11;
  localparam int ERR_FI_MCAST_TIMEOUT = 9;
  localparam int ERR_FI_CREDIT_UNDERFLOW = 12;

  // Link states
  localparam int STATE_DOWN = 0;
  localparam int STATE_TRAINING = 1;
  localparam int STATE_UP = 2;

  // Host stop vector: unicast destination x 8 + class, then 512 + class
  localparam int STOP_BITS = 520;
  localparam int STOP_MCAST_BASE = 512;

  // Reset values the tests rely on
  localparam int QUIET_TIME_RESET = 8192;
  localparam int REFRESH_RESET = 4096;
  // Links UP to every session UP: REACH entries, then a session entry each
  // way, resent at the reset REFRESH if the first one finds no plane
  localparam int SESSION_UP_CYCLES = REFRESH_RESET + 1000;
  localparam int LINK_SILENCE_CYCLES = 48;

  localparam int PORTS = 4;
  localparam int PORT_BYTES = 64;
  localparam int CELL_PAYLOAD_CHUNKS = 15;

  // Splitmix generator, so both simulators draw the same numbers
  class ats_fab_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h5851_F42D_4C95_7F2D;
    endfunction

    function int unsigned next();
      longint unsigned z;
      state += 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      z = z ^ (z >> 31);
      return z[31:0];
    endfunction

    // Value in lo..hi
    function int range(int lo, int hi);
      int unsigned span;
      span = int'(hi - lo + 1);
      return lo + int'(next() % span);
    endfunction

    function bit chance(int permille);
      return int'(next() % 1000) < permille;
    endfunction
  endclass

  // CRC-32 of IEEE 802.3 over bytes in order
  function automatic logic [31:0] crc32_update(logic [31:0] crc, logic [7:0] data);
    crc ^= {24'h0, data};
    for (int i = 0; i < 8; i++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    return crc;
  endfunction

  function automatic logic [31:0] crc32_beat(logic [31:0] crc, logic [255:0] beat);
    for (int i = 0; i < 32; i++) crc = crc32_update(crc, beat[8*i+:8]);
    return crc;
  endfunction

  // Control beat CRC, taken over the beat with bits 255:224 zero
  function automatic logic [31:0] control_crc(logic [255:0] beat);
    beat[255:224] = '0;
    return ~crc32_beat(32'hFFFF_FFFF, beat);
  endfunction

  // Cell CRC, taken over the eight beats with header bits 127:96 zero
  function automatic logic [31:0] cell_crc(logic [255:0] beats[8]);
    logic [ 31:0] crc;
    logic [255:0] beat;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 8; b++) begin
      beat = beats[b];
      if (b == 0) beat[127:96] = '0;
      crc = crc32_beat(crc, beat);
    end
    return ~crc;
  endfunction

  // One unicast cell holding a whole packet, with its cell CRC
  function automatic void unicast_cell(int src_fi, int src_port, int traffic_class, int dest,
                                       int seq, int unsigned id, int length,
                                       output logic [255:0] beats[8]);
    logic [127:0] header;
    logic [127:0] chunk;
    int chunks;
    chunks = (length + 15) / 16;
    header = '0;
    header[1:0] = 2'd1;
    header[4:2] = 3'(traffic_class);
    header[10:5] = 6'(src_fi);
    header[12:11] = 2'(src_port);
    header[24:13] = 12'(dest);
    header[36:25] = 12'(seq);
    header[39] = 1'b1;
    header[40] = 1'b1;
    header[52:49] = 4'(chunks);
    header[55:53] = 3'd1;
    header[59:56] = 4'(chunks - 1);
    header[63:60] = 4'(length - 16 * (chunks - 1) - 1);
    foreach (beats[b]) beats[b] = '0;
    beats[0][127:0] = header;

    // Payload words as a host packet carries them
    for (int c = 0; c < CELL_PAYLOAD_CHUNKS; c++) begin
      chunk = '0;
      if (c < chunks)
        for (int w = 0; w < 4; w++)
          if (16 * c + 4 * w < length) chunk[32*w+:32] = payload_word(id, 4 * c + w);
      if (c % 2 == 1) beats[(c+1)/2][127:0] = chunk;
      else beats[(c+1)/2][255:128] = chunk;
    end
    beats[0][127:96] = cell_crc(beats);
  endfunction

  // Cell header fields, decoded by bit position
  typedef struct {
    int cell_type;
    int traffic_class;
    int src_fi;
    int src_port;
    int dest;
    int seq;
    int epoch;
    bit seg_start;
    bit seg_end;
    int seg_len;
    bit cont;
    int num_chunks;
    int num_ends;
    int end_chunk[4];
    int end_bytes[4];
    int reserved;
    logic [31:0] crc;
  } header_fields_t;

  function automatic header_fields_t decode_header(logic [127:0] h);
    header_fields_t f;
    f.cell_type = int'(h[1:0]);
    f.traffic_class = int'(h[4:2]);
    f.src_fi = int'(h[10:5]);
    f.src_port = int'(h[12:11]);
    f.dest = int'(h[24:13]);
    f.seq = int'(h[36:25]);
    f.epoch = int'(h[38:37]);
    f.seg_start = h[39];
    f.seg_end = h[40];
    f.seg_len = int'(h[47:41]);
    f.cont = h[48];
    f.num_chunks = int'(h[52:49]);
    f.num_ends = int'(h[55:53]);
    for (int k = 0; k < 4; k++) begin
      f.end_chunk[k] = int'(h[56+8*k+:4]);
      f.end_bytes[k] = int'(h[60+8*k+:4]) + 1;
    end
    f.reserved = int'(h[95:88]);
    f.crc = h[127:96];
    return f;
  endfunction

  // Payload chunk c (0 to 14) of a cell
  function automatic logic [127:0] cell_chunk(logic [255:0] beats[8], int c);
    int b;
    b = (c + 1) / 2;
    return (c % 2 == 1) ? beats[b][127:0] : beats[b][255:128];
  endfunction

  // Packet payload: the first word of every 16-byte chunk is the packet id,
  // so a chunk seen on a link names its packet
  function automatic logic [31:0] payload_word(int unsigned id, int unsigned word);
    logic [31:0] h;
    if (word % 4 == 0) return id;
    h = id * 32'h9E37_79B1 + word * 32'h85EB_CA77 + 32'h1656_67B1;
    h ^= h >> 15;
    h *= 32'h2C1B_3C6D;
    h ^= h >> 12;
    return h;
  endfunction

  function automatic logic [63:0] keep_bytes(int count);
    if (count >= 64) return '1;
    if (count <= 0) return '0;
    return (64'd1 << count) - 64'd1;
  endfunction

  function automatic int popcount64(logic [63:0] value);
    int n;
    n = 0;
    for (int i = 0; i < 64; i++) n += int'(value[i]);
    return n;
  endfunction

  // Kinds of host packet; every kind but PKT_GOOD breaks a drop rule
  typedef enum int {
    PKT_GOOD,
    PKT_SHORT,
    PKT_LONG,
    PKT_KEEP_ZERO,
    PKT_KEEP_HOLE,
    PKT_MID_PARTIAL,
    PKT_BAD_DEST
  } packet_kind_e;

  class ats_fab_packet;
    static int unsigned next_id = 32'h0001_0000;

    int unsigned id;
    int src_fi;
    int src_port;
    int traffic_class;
    bit mcast;
    int dest;
    int length;
    packet_kind_e kind;

    // Cycles: scheduled offer, first and last transfer accepted
    longint offer_cycle;
    longint first_cycle;
    longint done_cycle;

    // Per-flow order at the source, and exposure to a fault
    int flow_index;
    int stream_index;
    bit exposed;
    string exposed_by;

    // Transfers of schedule left idle ahead of the packet, for packets that
    // a pattern drew and left out
    int idle_beats;

    function new(int src_fi, int src_port, int traffic_class, bit mcast, int dest, int length,
                 packet_kind_e kind = PKT_GOOD);
      this.id = next_id;
      next_id++;
      this.src_fi = src_fi;
      this.src_port = src_port;
      this.traffic_class = traffic_class;
      this.mcast = mcast;
      this.dest = dest;
      this.length = length;
      this.kind = kind;
      offer_cycle = -1;
      first_cycle = -1;
      done_cycle = -1;
    endfunction

    virtual function logic [15:0] user();
      return {dest[11:0], mcast, traffic_class[2:0]};
    endfunction

    virtual function int beats();
      int n;
      n = (length + PORT_BYTES - 1) / PORT_BYTES;
      if (kind == PKT_KEEP_ZERO) n++;
      return n;
    endfunction

    function int chunks();
      return (length + 15) / 16;
    endfunction

    function int stop_bit();
      return mcast ? STOP_MCAST_BASE + traffic_class : 8 * dest + traffic_class;
    endfunction

    // Data of transfer b as the host sends it
    virtual function logic [511:0] beat_data(int b);
      logic [511:0] data;
      int valid;
      data  = '0;
      valid = length - PORT_BYTES * b;
      if (valid > PORT_BYTES) valid = PORT_BYTES;
      for (int w = 0; w < 16; w++) begin
        if (4 * w < valid) data[32*w+:32] = payload_word(id, 16 * b + w);
      end
      for (int i = 0; i < 64; i++) if (i >= valid) data[8*i+:8] = '0;
      return data;
    endfunction

    virtual function logic [63:0] beat_keep(int b);
      int last;
      logic [63:0] keep;
      last = beats() - 1;
      keep = keep_bytes(length - PORT_BYTES * b);
      case (kind)
        PKT_KEEP_ZERO: if (b == last) keep = '0;
        PKT_KEEP_HOLE: if (b == last) keep = (keep[1] ? keep : 64'h3) & ~64'h1;
        PKT_MID_PARTIAL: if (b == 0) keep = keep_bytes(32);
        default: ;
      endcase
      return keep;
    endfunction

    function string describe();
      return $sformatf(
          "pkt %0h fi%0d.p%0d c%0d %s%0d %0dB%s",
          id,
          src_fi,
          src_port,
          traffic_class,
          mcast ? "group " : "fi",
          dest,
          length,
          kind == PKT_GOOD ? "" : $sformatf(
              " kind %0d", kind
          )
      );
    endfunction
  endclass

  // Packet as a host port saw it
  class ats_fab_rx_packet;
    int fi;
    int port;
    logic [15:0] user;
    logic [511:0] data[$];
    logic [63:0] keep[$];
    int length;
    longint first_cycle;
    longint last_cycle;
    bit keep_zero;
    bit keep_hole;
    bit mid_partial;

    function new(int fi, int port);
      this.fi = fi;
      this.port = port;
      length = 0;
    endfunction

    function void add(logic [511:0] beat_data, logic [63:0] beat_keep, bit last);
      int count;
      count = popcount64(beat_keep);
      if (beat_keep == '0) keep_zero = 1'b1;
      else if (beat_keep != keep_bytes(count)) keep_hole = 1'b1;
      if (!last && beat_keep != '1) mid_partial = 1'b1;
      data.push_back(beat_data);
      keep.push_back(beat_keep);
      length += count;
    endfunction

    function int unsigned id();
      return (data.size() > 0) ? data[0][31:0] : 0;
    endfunction
  endclass

  // Packet resent with the transfers and tuser of a received one
  class ats_fab_raw_packet extends ats_fab_packet;
    logic [511:0] raw_data [$];
    logic [ 63:0] raw_keep [$];
    logic [ 15:0] raw_user;

    function new(ats_fab_rx_packet rx, logic [15:0] user);
      super.new(0, 0, 0, 1'b0, 0, rx.length);
      raw_data = rx.data;
      raw_keep = rx.keep;
      raw_user = user;
    endfunction

    virtual function logic [15:0] user();
      return raw_user;
    endfunction

    virtual function int beats();
      return raw_data.size();
    endfunction

    virtual function logic [511:0] beat_data(int b);
      return raw_data[b];
    endfunction

    virtual function logic [63:0] beat_keep(int b);
      return raw_keep[b];
    endfunction
  endclass

  // Receivers of packets seen at host ports
  virtual class ats_fab_ingress_listener;
    pure virtual function void packet_sent(ats_fab_packet pkt);
  endclass

  virtual class ats_fab_egress_listener;
    pure virtual function void packet_received(ats_fab_rx_packet rx);
  endclass

  // Receiver of the cells a link model passes into a PE and takes from it,
  // and of the cycle its link loses lock
  typedef class ats_fab_cell_record;

  virtual class ats_fab_cell_listener;
    pure virtual function void cell_arrived(int fi, int plane, ats_fab_cell_record record,
                                            longint cycle);
    pure virtual function void cell_sent(int fi, int plane, logic [127:0] header, longint cycle);
    pure virtual function void link_lost(int fi, int plane, longint cycle);
  endclass

  // Traffic pattern: the next packet a host port sends, or null
  virtual class ats_fab_traffic;
    pure virtual function ats_fab_packet next(int fi, int port, longint cycle);
  endclass

  // Cell seen on a link model, kept when a fault hit it
  class ats_fab_cell_record;
    int tag;
    longint cycle;

    // Cycle in which the far end sees beat 0
    longint first_out;
    logic [255:0] beats[8];
    int beats_in;
    int beats_out;
    string fault;
    bit reported;

    function header_fields_t header();
      return decode_header(beats[0][127:0]);
    endfunction

    // Ids named by the chunks that hold data
    function void chunk_ids(ref int unsigned ids[$]);
      header_fields_t h;
      int count;
      h = header();
      count = (h.num_chunks > CELL_PAYLOAD_CHUNKS) ? CELL_PAYLOAD_CHUNKS : h.num_chunks;
      for (int c = 0; c < count; c++) ids.push_back(cell_chunk(beats, c) [31:0]);
    endfunction
  endclass

  // Percentile of a list of values
  function automatic longint percentile(longint values[$], int percent);
    longint sorted[$];
    int index;
    if (values.size() == 0) return 0;
    sorted = values;
    sorted.sort();
    index = (sorted.size() * percent + 99) / 100 - 1;
    if (index < 0) index = 0;
    if (index >= sorted.size()) index = sorted.size() - 1;
    return sorted[index];
  endfunction

endpackage
