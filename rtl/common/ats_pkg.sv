// Antsirabe-PPS shared definitions

package ats_pkg;

  // ---------------------------------------------------------------------------
  // Fabric dimensions (full size; the tops take NUM_FI, NUM_PLANES, NUM_LINKS
  // and buffer sizes as parameters, bounded by these)
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_FI = 64;
  localparam int unsigned MAX_PLANES = 8;
  localparam int unsigned MAX_LINKS = 64;
  localparam int unsigned NUM_HOST_PORTS = 4;
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned NUM_WEIGHTED_CLASSES = 6;
  localparam int unsigned FIRST_STRICT_CLASS = 6;
  localparam int unsigned NUM_GROUPS = 4096;

  localparam int unsigned FI_ID_WIDTH = 6;
  localparam int unsigned PLANE_ID_WIDTH = 3;
  localparam int unsigned LINK_ID_WIDTH = 6;
  localparam int unsigned CLASS_WIDTH = 3;
  localparam int unsigned HOST_PORT_WIDTH = 2;
  localparam int unsigned GROUP_WIDTH = 12;
  localparam int unsigned DEST_WIDTH = 12;
  localparam int unsigned SEQ_WIDTH = 12;
  localparam int unsigned EPOCH_WIDTH = 2;
  localparam int unsigned CREDIT_COUNT_WIDTH = 14;
  localparam int unsigned SEG_LEN_WIDTH = 7;

  // Cell buffer pointers are sized for the full 32,768-cell VOQ buffer; smaller
  // builds keep the upper bits zero
  localparam int unsigned VOQ_BUFFER_CELLS = 32768;
  localparam int unsigned CELL_PTR_WIDTH = 15;
  localparam int unsigned NUM_UNICAST_VOQS = MAX_FI * NUM_CLASSES;

  // Plane queue bound N - ceil(N/K) of the buffered-demultiplexer analysis
  localparam int unsigned PLANE_QUEUE_DEPTH = MAX_FI - (MAX_FI + MAX_PLANES - 1) / MAX_PLANES;

  // Size sets
  localparam int unsigned FULL_NUM_FI = 64;
  localparam int unsigned FULL_NUM_PLANES = 8;
  localparam int unsigned FULL_VOQ_CELLS = 32768;
  localparam int unsigned FULL_EGRESS_CELLS = 4096;
  localparam int unsigned FULL_PE_LINKS = 64;
  localparam int unsigned FULL_PE_CELLS = 4096;

  localparam int unsigned PNR_NUM_FI = 64;
  localparam int unsigned PNR_NUM_PLANES = 8;
  localparam int unsigned PNR_VOQ_CELLS = 1024;
  localparam int unsigned PNR_EGRESS_CELLS = 4096;
  localparam int unsigned PNR_PE_LINKS = 16;
  localparam int unsigned PNR_PE_CELLS = 1024;

  localparam int unsigned TB_NUM_FI = 4;
  localparam int unsigned TB_NUM_PLANES = 4;
  localparam int unsigned TB_VOQ_CELLS = 1024;
  localparam int unsigned TB_EGRESS_CELLS = 4096;
  localparam int unsigned TB_PE_LINKS = 4;
  localparam int unsigned TB_PE_CELLS = 256;

  // ---------------------------------------------------------------------------
  // Host interface sideband (AXI4-Stream tuser)
  // ---------------------------------------------------------------------------
  localparam int unsigned HOST_USER_WIDTH = 16;

  typedef struct packed {
    logic [DEST_WIDTH-1:0]  dest;
    logic                   mcast;
    logic [CLASS_WIDTH-1:0] traffic_class;
  } host_rx_user_t;

  typedef struct packed {
    logic [3:0]                 reserved;
    logic                       mcast;
    logic [HOST_PORT_WIDTH-1:0] src_port;
    logic [FI_ID_WIDTH-1:0]     src_fi;
    logic [CLASS_WIDTH-1:0]     traffic_class;
  } host_tx_user_t;

  // APB
  localparam int unsigned APB_ADDR_WIDTH = 16;
  localparam int unsigned APB_DATA_WIDTH = 32;

  // ---------------------------------------------------------------------------
  // Cell geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned CELL_BYTES = 256;
  localparam int unsigned CHUNK_BYTES = 16;
  localparam int unsigned CHUNK_WIDTH = 128;
  localparam int unsigned CELL_COLUMNS = 16;
  localparam int unsigned PAYLOAD_CHUNKS = 15;
  localparam int unsigned CHUNK_INDEX_WIDTH = 4;
  localparam int unsigned MAX_PACKET_ENDS = 4;
  localparam int unsigned BEAT_WIDTH = 256;
  localparam int unsigned BEATS_PER_CELL = 8;
  localparam int unsigned BEAT_INDEX_WIDTH = 3;

  localparam int unsigned HOST_DATA_WIDTH = 512;
  localparam int unsigned HOST_KEEP_WIDTH = HOST_DATA_WIDTH / 8;
  localparam int unsigned HOST_CHUNKS = HOST_DATA_WIDTH / CHUNK_WIDTH;
  localparam int unsigned MIN_PACKET_BYTES = 64;
  localparam int unsigned MAX_PACKET_BYTES = 9216;
  localparam int unsigned PACKET_LEN_WIDTH = 14;

  // ---------------------------------------------------------------------------
  // Link frame
  // ---------------------------------------------------------------------------
  localparam int unsigned FRAME_CYCLES = 33;
  localparam int unsigned CONTROL_SLOT_CYCLE = 32;
  localparam int unsigned DATA_SLOTS_PER_FRAME = 32;
  localparam int unsigned CELLS_PER_FRAME = DATA_SLOTS_PER_FRAME / BEATS_PER_CELL;
  localparam int unsigned LINK_SILENCE_LIMIT = 48;
  localparam int unsigned LINK_DOWN_REMOVE_LIMIT = 64;

  typedef struct packed {
    logic [5:0] frame_cycle;
    logic       control_slot;
    logic       data_slot;
    logic [4:0] data_slot_index;
  } frame_t;

  // ---------------------------------------------------------------------------
  // Cell header (beat 0 bits [127:0]; CRC computed with the crc field zero)
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CELL_NONE    = 2'd0,
    CELL_UNICAST = 2'd1,
    CELL_MCAST   = 2'd2,
    CELL_RSVD    = 2'd3
  } cell_type_e;

  typedef struct packed {
    logic [3:0]                   last_bytes;
    logic [CHUNK_INDEX_WIDTH-1:0] last_chunk;
  } packet_end_t;

  typedef struct packed {
    logic [31:0]                       crc;
    logic [7:0]                        reserved;
    packet_end_t [MAX_PACKET_ENDS-1:0] ends;
    logic [2:0]                        num_ends;
    logic [CHUNK_INDEX_WIDTH-1:0]      num_chunks;
    logic                              cont;
    logic [SEG_LEN_WIDTH-1:0]          seg_len;
    logic                              seg_end;
    logic                              seg_start;
    logic [EPOCH_WIDTH-1:0]            epoch;
    logic [SEQ_WIDTH-1:0]              seq;
    logic [DEST_WIDTH-1:0]             dest;
    logic [HOST_PORT_WIDTH-1:0]        src_port;
    logic [FI_ID_WIDTH-1:0]            src_fi;
    logic [CLASS_WIDTH-1:0]            traffic_class;
    cell_type_e                        cell_type;
  } cell_header_t;

  localparam int unsigned HEADER_CRC_LSB = 96;

  // ---------------------------------------------------------------------------
  // Plane link beats
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    logic                  control;
    logic                  sop;
    logic [BEAT_WIDTH-1:0] data;
  } pcs_beat_t;

  typedef struct packed {
    logic                  sop;
    logic                  eop;
    logic [BEAT_WIDTH-1:0] data;
  } cell_beat_t;

  typedef enum logic [1:0] {
    LINK_DOWN     = 2'd0,
    LINK_TRAINING = 2'd1,
    LINK_UP       = 2'd2
  } link_state_e;

  // ---------------------------------------------------------------------------
  // Control entries: four 56-bit entries per control beat, CRC in bits
  // [255:224] computed over the beat with those bits zero
  // ---------------------------------------------------------------------------
  localparam int unsigned ENTRY_WIDTH = 56;
  localparam int unsigned ENTRY_BODY_WIDTH = 52;
  localparam int unsigned ENTRIES_PER_BEAT = 4;
  localparam int unsigned CONTROL_CRC_LSB = 224;

  typedef enum logic [3:0] {
    ENTRY_NONE    = 4'd0,
    ENTRY_HELLO   = 4'd1,
    ENTRY_PAUSE   = 4'd2,
    ENTRY_REACH   = 4'd3,
    ENTRY_ALLOW   = 4'd4,
    ENTRY_REQUEST = 4'd8,
    ENTRY_STATUS  = 4'd9,
    ENTRY_GRANT   = 4'd10,
    ENTRY_DISCARD = 4'd11
  } entry_type_e;

  typedef struct packed {
    entry_type_e                 entry_type;
    logic [ENTRY_BODY_WIDTH-1:0] body;
  } ctrl_entry_t;

  // Addressed entries (switched by the PE on dst_fi)
  localparam int unsigned ENTRY_PAYLOAD_WIDTH = 34;

  typedef struct packed {
    logic [FI_ID_WIDTH-1:0]         dst_fi;
    logic [FI_ID_WIDTH-1:0]         src_fi;
    logic [CLASS_WIDTH-1:0]         traffic_class;
    logic [2:0]                     flags;
    logic [ENTRY_PAYLOAD_WIDTH-1:0] payload;
  } addr_entry_t;

  typedef struct packed {
    logic [5:0]                    reserved;
    logic [CREDIT_COUNT_WIDTH-1:0] req_total;
    logic [CREDIT_COUNT_WIDTH-1:0] seg_end;
  } request_payload_t;

  typedef struct packed {
    logic [7:0]                    reserved;
    logic [CREDIT_COUNT_WIDTH-1:0] ret_total;
    logic [SEQ_WIDTH-1:0]          next_seq;
  } status_payload_t;

  typedef struct packed {
    logic [19:0]                   reserved;
    logic [CREDIT_COUNT_WIDTH-1:0] grant_total;
  } grant_payload_t;

  typedef struct packed {
    logic [8:0]           reserved;
    logic                 b_valid;
    logic [SEQ_WIDTH-1:0] seq_b;
    logic [SEQ_WIDTH-1:0] seq_a;
  } discard_payload_t;

  // DISCARD payload of a multicast segment cut at a dead plane. The flag sits
  // in a bit that a unicast DISCARD leaves zero.
  typedef struct packed {
    logic                      mcast;
    logic [5:0]                reserved;
    logic [PLANE_ID_WIDTH-1:0] plane;
    logic [SEQ_WIDTH-1:0]      seq_cut;
    logic [SEQ_WIDTH-1:0]      seq_first;
  } mcast_discard_payload_t;

  // Link-local entries (consumed by the link at the far end)
  typedef struct packed {
    logic [33:0]               reserved;
    link_state_e               state;
    logic                      is_pe;
    logic [FI_ID_WIDTH-1:0]    node_id;
    logic [PLANE_ID_WIDTH-1:0] plane_id;
    logic [LINK_ID_WIDTH-1:0]  link_id;
  } hello_body_t;

  // An FI's PAUSE entry also carries its multicast counts of the link session
  typedef struct packed {
    logic [15:0]                   reserved;
    logic [CREDIT_COUNT_WIDTH-1:0] mcast_sent;
    logic [CREDIT_COUNT_WIDTH-1:0] mcast_wanted;
    logic [NUM_CLASSES-1:0]        paused;
  } pause_body_t;

  typedef struct packed {
    logic [18:0] reserved;
    logic        half;
    logic [31:0] reachable;
  } reach_body_t;

  typedef struct packed {
    logic [37:0]                   reserved;
    logic [CREDIT_COUNT_WIDTH-1:0] allow_total;
  } allow_body_t;

  // Link-local state offered to, and learnt from, the far end. peer_up is
  // learnt only, from the state in the last HELLO received.
  typedef struct packed {
    logic [NUM_CLASSES-1:0]        paused;
    logic [MAX_FI-1:0]             reachable;
    logic [CREDIT_COUNT_WIDTH-1:0] allow_total;
    logic [CREDIT_COUNT_WIDTH-1:0] mcast_wanted;
    logic [CREDIT_COUNT_WIDTH-1:0] mcast_sent;
    logic                          peer_up;
  } link_local_t;

  typedef struct packed {
    logic                      valid;
    logic                      is_pe;
    logic [FI_ID_WIDTH-1:0]    node_id;
    logic [PLANE_ID_WIDTH-1:0] plane_id;
    logic [LINK_ID_WIDTH-1:0]  link_id;
  } peer_identity_t;

  // ---------------------------------------------------------------------------
  // Link configuration and events
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                      enable;
    logic                      is_pe;
    logic [FI_ID_WIDTH-1:0]    node_id;
    logic [PLANE_ID_WIDTH-1:0] plane_id;
    logic [LINK_ID_WIDTH-1:0]  link_id;
    logic                      check_peer;
    logic [FI_ID_WIDTH-1:0]    expect_node_id;
    logic [PLANE_ID_WIDTH-1:0] expect_plane_id;
    logic [7:0]                crc_error_limit;
    logic [15:0]               crc_error_window;
    logic [15:0]               refresh_interval;
  } link_cfg_t;

  typedef struct packed {
    logic cell_sent;
    logic control_sent;
    logic cell_received;
    logic control_received;
    logic crc_error;
    logic went_down;
    logic went_up;
    logic entry_dropped;
    logic crc_limit;
  } link_events_t;

  // ---------------------------------------------------------------------------
  // FI internal descriptors
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   mcast;
    logic [FI_ID_WIDTH-1:0] dst_fi;
    logic [CLASS_WIDTH-1:0] traffic_class;
  } voq_id_t;

  // Whole segment spliced onto a queue tail
  typedef struct packed {
    voq_id_t                  voq;
    logic [SEG_LEN_WIDTH-1:0] cells;
    logic [GROUP_WIDTH-1:0]   group;
  } seg_enqueue_t;

  // Head-of-queue dequeue issued by the scheduler
  typedef struct packed {voq_id_t voq;} dequeue_req_t;

  typedef struct packed {
    voq_id_t                   voq;
    logic [CELL_PTR_WIDTH-1:0] cell_ptr;
    logic                      seg_start;
    logic                      seg_end;
  } dequeue_rsp_t;

  // Cell handed to the spray allocator, and on to a plane queue
  typedef struct packed {
    logic [CELL_PTR_WIDTH-1:0] cell_ptr;
    cell_type_e                cell_type;
    logic [CLASS_WIDTH-1:0]    traffic_class;
    logic [DEST_WIDTH-1:0]     dest;
    logic [SEQ_WIDTH-1:0]      seq;
    logic [EPOCH_WIDTH-1:0]    epoch;
    logic [SEG_LEN_WIDTH-1:0]  seg_len;
    logic                      seg_start;
    logic                      seg_end;
  } cell_desc_t;

  // Cell buffer read by a plane link, and the release after it
  typedef struct packed {logic [CELL_PTR_WIDTH-1:0] cell_ptr;} cell_read_t;

  // Cell header fields the link overwrites when it sends a cell
  typedef struct packed {
    logic [SEQ_WIDTH-1:0]     seq;
    logic [EPOCH_WIDTH-1:0]   epoch;
    logic [SEG_LEN_WIDTH-1:0] seg_len;
  } header_stamp_t;

  // Unicast cells discarded at a dead plane link, named to their destination
  typedef struct packed {
    logic [FI_ID_WIDTH-1:0] dst_fi;
    logic [CLASS_WIDTH-1:0] traffic_class;
    logic [SEQ_WIDTH-1:0]   seq;
  } discard_note_t;

  // Multicast segment cut at a dead plane link: its first number and the
  // first number discarded. The source is the sender at the far end.
  typedef struct packed {
    logic [FI_ID_WIDTH-1:0]    src_fi;
    logic [CLASS_WIDTH-1:0]    traffic_class;
    logic [PLANE_ID_WIDTH-1:0] plane;
    logic [SEQ_WIDTH-1:0]      seq_first;
    logic [SEQ_WIDTH-1:0]      seq_cut;
  } mcast_cut_t;

  // Credit ends at the egress (cell written, dropped or declared lost)
  typedef struct packed {
    logic [FI_ID_WIDTH-1:0] src_fi;
    logic [CLASS_WIDTH-1:0] traffic_class;
  } credit_end_t;

  // ---------------------------------------------------------------------------
  // Configuration from the CSR block (reset values are in the register map)
  // ---------------------------------------------------------------------------
  localparam int unsigned WEIGHT_WIDTH = 8;
  localparam int unsigned TIMER_WIDTH = 16;
  localparam int unsigned CELL_COUNT_WIDTH = 16;

  typedef struct packed {
    logic [FI_ID_WIDTH-1:0]                            node_id;
    logic [MAX_PLANES-1:0]                             plane_enable;
    logic                                              check_peer;
    logic [7:0]                                        crc_error_limit;
    logic [TIMER_WIDTH-1:0]                            crc_error_window;
    logic [TIMER_WIDTH-1:0]                            refresh_interval;
    logic [TIMER_WIDTH-1:0]                            quiet_time;
    logic [SEG_LEN_WIDTH-1:0]                          seg_len_limit;
    logic [TIMER_WIDTH-1:0]                            idle_close_cycles;
    logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0]      class_threshold;
    logic [2:0]                                        voq_alpha_shift;
    logic [NUM_WEIGHTED_CLASSES-1:0][WEIGHT_WIDTH-1:0] sched_weight;
    logic [CREDIT_COUNT_WIDTH-1:0]                     request_window;
    logic [TIMER_WIDTH-1:0]                            grant_lifetime;
    logic [CREDIT_COUNT_WIDTH-1:0]                     credit_pool;
    logic [NUM_CLASSES-1:0][CREDIT_COUNT_WIDTH-1:0]    class_limit;
    logic [CREDIT_COUNT_WIDTH-1:0]                     total_limit;
    logic [CREDIT_COUNT_WIDTH-1:0]                     source_cap;
    logic [TIMER_WIDTH-1:0]                            loss_timeout;
    logic [TIMER_WIDTH-1:0]                            mcast_timeout;
    logic [NUM_HOST_PORTS-1:0][HOST_PORT_WIDTH-1:0]    port_map;
    logic [NUM_WEIGHTED_CLASSES-1:0][WEIGHT_WIDTH-1:0] egress_weight;
    logic [CELL_COUNT_WIDTH-1:0]                       mcast_pause_threshold;
    logic [CELL_COUNT_WIDTH-1:0]                       mcast_resume_threshold;
    logic [TIMER_WIDTH-1:0]                            epoch_min_interval;
    logic [CELL_COUNT_WIDTH-1:0]                       stop_margin;
    logic [CELL_COUNT_WIDTH-1:0]                       stop_hysteresis;
    logic [CELL_COUNT_WIDTH-1:0]                       mcast_total_pause_threshold;
    logic [CELL_COUNT_WIDTH-1:0]                       mcast_total_resume_threshold;
  } fi_cfg_t;

  typedef struct packed {
    logic [PLANE_ID_WIDTH-1:0]                         plane_id;
    logic [MAX_LINKS-1:0]                              link_enable;
    logic                                              check_peer;
    logic [7:0]                                        crc_error_limit;
    logic [TIMER_WIDTH-1:0]                            crc_error_window;
    logic [TIMER_WIDTH-1:0]                            refresh_interval;
    logic [NUM_WEIGHTED_CLASSES-1:0][WEIGHT_WIDTH-1:0] out_weight;
    logic [NUM_CLASSES-1:0][2:0]                       alpha_shift;
    logic [CELL_COUNT_WIDTH-1:0]                       mcast_cap;
  } pe_cfg_t;

  // ---------------------------------------------------------------------------
  // Configuration tables reached through indirect access
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    TABLE_ROUTE         = 4'd0,
    TABLE_GROUP         = 4'd1,
    TABLE_SOURCE_WEIGHT = 4'd2,
    TABLE_PORT_MAP      = 4'd3
  } table_id_e;

  typedef struct packed {
    logic        write;
    table_id_e   table_id;
    logic [15:0] index;
    logic [31:0] wdata;
  } table_req_t;

  typedef struct packed {logic [31:0] rdata;} table_rsp_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic strict_class(input logic [CLASS_WIDTH-1:0] traffic_class);
    return traffic_class >= CLASS_WIDTH'(FIRST_STRICT_CLASS);
  endfunction

  // Modular cumulative counter: a is ahead of b by 1 to half the range
  function automatic logic count_ahead(input logic [CREDIT_COUNT_WIDTH-1:0] a,
                                       input logic [CREDIT_COUNT_WIDTH-1:0] b);
    logic [CREDIT_COUNT_WIDTH-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[CREDIT_COUNT_WIDTH-1];
  endfunction

  // Sequence number a comes after b within half the sequence space
  function automatic logic seq_after(input logic [SEQ_WIDTH-1:0] a, input logic [SEQ_WIDTH-1:0] b);
    logic [SEQ_WIDTH-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[SEQ_WIDTH-1];
  endfunction

  // ---- unit sections (one per owner) ----

  // ---- pe ----
  // Cell written into the PE shared buffer. A multicast cell carries its
  // segment's group on every cell, and a close marker carries no cell.
  typedef struct packed {
    logic                     mcast;
    logic [CLASS_WIDTH-1:0]   traffic_class;
    logic [LINK_ID_WIDTH-1:0] out_link;
    logic                     seg_first;
    logic                     seg_last;
    logic                     close_only;
    logic [GROUP_WIDTH-1:0]   group;
  } pe_cell_desc_t;

  // Multicast window of an input link. It covers the longest segment an FI
  // forms: 88 cells of segment limit and one 9,216-byte packet, which the
  // 7-bit length field bounds at 127.
  localparam int unsigned PE_MCAST_WINDOW = 127;
  localparam int unsigned PE_MCAST_WINDOW_WIDTH = 7;

  // Cycles after a sent count arrives by which every first cell it counts
  // has arrived on an in-order link: two frames
  localparam int unsigned PE_ALLOW_SETTLE = 2 * FRAME_CYCLES;
  localparam int unsigned PE_COPIES_WIDTH = LINK_ID_WIDTH + 1;

  // Held multicast segment, handed from the write side to replication
  typedef struct packed {
    logic [11:0]              head;
    logic [SEG_LEN_WIDTH-1:0] cells;
    logic [GROUP_WIDTH-1:0]   group;
    logic [CLASS_WIDTH-1:0]   traffic_class;
  } pe_mcast_seg_t;

  // Segment entry on a multicast queue of one output
  typedef struct packed {
    logic [11:0]                head;
    logic [SEG_LEN_WIDTH-1:0]   cells;
    logic [PE_COPIES_WIDTH-1:0] copies;
  } pe_mcast_entry_t;

  // Queue chosen by the PE output scheduler
  typedef struct packed {
    logic                   mcast;
    logic [CLASS_WIDTH-1:0] traffic_class;
  } pe_pick_t;

  // Unicast route entry, one per destination FI (table word: bit 31 valid,
  // bits 5:0 output link)
  localparam int unsigned PE_ROUTE_VALID_BIT = 31;

  typedef struct packed {
    logic                     valid;
    logic [LINK_ID_WIDTH-1:0] out_link;
  } pe_route_t;

  typedef struct packed {
    logic cell_accepted;
    logic header_drop;
    logic down_drop;
    logic elastic_drop;
    logic full_drop;
    logic entry_route_drop;
    logic entry_overflow_drop;
  } pe_input_events_t;

  typedef struct packed {
    logic cell_sent;
    logic cell_discarded;
    logic entry_drop;
  } pe_output_events_t;
  // ---- end pe ----

  // ---- fi_packer ----
  // Packer to VOQ buffer manager, private to the two units
  localparam int unsigned FI_MAX_QUEUES = MAX_FI * NUM_CLASSES + NUM_CLASSES;
  localparam int unsigned BM_READ_LATENCY = 3;
  localparam int unsigned BM_DEQ_LATENCY = 2;
  localparam int unsigned MAX_PACKET_CELLS = 40;
  localparam int unsigned PACKER_SEG_LEN_MAX = 88;

  // Chunk and header writes of one host port in one cycle (column 0 is the header)
  typedef struct packed {
    logic [CELL_COLUMNS-1:0]                     valid;
    logic [CELL_COLUMNS-1:0][CELL_PTR_WIDTH-1:0] cell_ptr;
    logic [CELL_COLUMNS-1:0][CHUNK_WIDTH-1:0]    data;
  } packer_bm_write_t;

  // Sub-lists of every queue and pending chain. Cell i of a chain sits on
  // sub-list i mod BM_SUBLISTS, so each link skips BM_SUBLISTS - 1 cells.
  localparam int unsigned BM_SUBLISTS = 2;

  // Cell BM_SUBLISTS places further on in a pending segment
  typedef struct packed {
    logic [CELL_PTR_WIDTH-1:0] cell_ptr;
    logic [CELL_PTR_WIDTH-1:0] next_ptr;
  } packer_bm_link_t;

  // Whole segment handed over for splicing: its first cells in order
  // (head[0] first) and its last cells from the end (tail[0] last)
  typedef struct packed {
    voq_id_t                                    voq;
    logic [BM_SUBLISTS-1:0][CELL_PTR_WIDTH-1:0] head;
    logic [BM_SUBLISTS-1:0][CELL_PTR_WIDTH-1:0] tail;
    logic [SEG_LEN_WIDTH-1:0]                   cells;
    logic [GROUP_WIDTH-1:0]                     group;
  } packer_bm_splice_t;

  // Packer internals shared by its submodules
  localparam int unsigned PACKER_TIME_WIDTH = 17;
  localparam int unsigned FI_QUEUE_WIDTH = 10;

  // Cells a port takes for a queue and gives back from a dropped packet, one
  // of each per cycle, so queue counts include open and pending cells
  typedef struct packed {
    logic                      take_valid;
    logic [FI_QUEUE_WIDTH-1:0] take_queue;
    logic                      release_valid;
    logic [FI_QUEUE_WIDTH-1:0] release_queue;
  } packer_bm_count_t;

  // Cells given up by a dropped packet, counted to its queue
  typedef struct packed {
    logic                      valid;
    logic [FI_QUEUE_WIDTH-1:0] queue_index;
    logic [SEG_LEN_WIDTH-1:0]  cells;
  } packer_drop_stat_t;

  // Open-cell table entry of one host port and queue
  typedef struct packed {
    logic                              active;
    logic [CELL_PTR_WIDTH-1:0]         cell_ptr;
    logic [CHUNK_INDEX_WIDTH-1:0]      fill;
    logic                              cont;
    logic                              seg_start;
    logic [SEG_LEN_WIDTH-1:0]          seg_count;
    logic [BM_SUBLISTS-1:0][CELL_PTR_WIDTH-1:0] seg_head;
    // Cells of the segment before the open one, newest first
    logic [BM_SUBLISTS-2:0][CELL_PTR_WIDTH-1:0] recent;
    logic [2:0]                        num_ends;
    packet_end_t [MAX_PACKET_ENDS-1:0] ends;
    logic [DEST_WIDTH-1:0]             dest;
    logic [PACKER_TIME_WIDTH-1:0]      stamp;
    logic [31:0]                       crc;
  } packer_entry_t;

  // One step of a host port's pipeline: a beat, an idle close, or both
  typedef struct packed {
    logic                      beat;
    logic                      first;
    logic                      last;
    logic                      cancel;
    logic [2:0]                chunks;
    logic [3:0]                end_bytes;
    logic [FI_QUEUE_WIDTH-1:0] queue_index;
    logic [DEST_WIDTH-1:0]     dest;
    logic                      close;
    logic [FI_QUEUE_WIDTH-1:0] close_queue;
  } packer_op_t;

  // Closed cell: its header and, at a segment end, the splice
  typedef struct packed {
    logic [CELL_PTR_WIDTH-1:0] cell_ptr;
    cell_header_t              header;
    logic                      splice_valid;
    packer_bm_splice_t         splice;
  } packer_close_t;

  // Chunk placement of one beat
  typedef struct packed {
    logic [CELL_PTR_WIDTH-1:0]    cell_x;
    logic [CELL_PTR_WIDTH-1:0]    cell_y;
    logic [CHUNK_INDEX_WIDTH-1:0] fill_x;
    logic [2:0]                   chunks;
    logic                         link_valid;
    packer_bm_link_t              link;
  } packer_place_t;
  // ---- end fi_packer ----

  // ---- fi_voq_sched / fi_spray ----
  // Plane allocation for one committed cell, ahead of its descriptor
  typedef struct packed {
    logic                     mcast;
    logic [FI_ID_WIDTH-1:0]   dst_fi;
    logic [CLASS_WIDTH-1:0]   traffic_class;
    logic                     seg_start;
    logic [SEG_LEN_WIDTH-1:0] seg_cells;
  } spray_alloc_t;

  // Head multicast segment of one class, for the allowance check
  typedef struct packed {
    logic                     valid;
    logic [GROUP_WIDTH-1:0]   group;
    logic [SEG_LEN_WIDTH-1:0] cells;
  } mcast_head_t;

  // Plane queue entry
  typedef struct packed {
    logic [CELL_PTR_WIDTH-1:0] cell_ptr;
    logic                      mcast;
    logic [FI_ID_WIDTH-1:0]    dst_fi;
    logic [CLASS_WIDTH-1:0]    traffic_class;
    header_stamp_t             stamp;
  } spray_entry_t;
  // ---- end fi_voq_sched / fi_spray ----

  // ---- fi_egress ----
  // Next sequence number a source reports for one class (status entry)
  typedef struct packed {
    logic [FI_ID_WIDTH-1:0] src_fi;
    logic [CLASS_WIDTH-1:0] traffic_class;
    logic [SEQ_WIDTH-1:0]   next_seq;
  } source_status_t;

  // Unicast cells a source discarded at a dead plane (discard entry)
  typedef struct packed {
    logic [FI_ID_WIDTH-1:0] src_fi;
    logic [CLASS_WIDTH-1:0] traffic_class;
    logic                   b_valid;
    logic [SEQ_WIDTH-1:0]   seq_b;
    logic [SEQ_WIDTH-1:0]   seq_a;
  } source_discard_t;

  // Egress event pulses for the statistics
  typedef struct packed {
    logic                      cell_written;
    logic                      cell_dropped;
    logic                      mcast_dropped;
    logic [NUM_HOST_PORTS-1:0] packet_sent;
    logic                      packet_discarded;
    logic                      loss_declared;
    logic                      mcast_timeout;
    logic                      gap_error;
    logic                      quiet_drop;
    logic                      mcast_room_drop;
    logic                      discard_outside;
  } fi_egress_events_t;
  // ---- end fi_egress ----

  // ---- fi_session ----
  // Reset value of QUIET_TIME; the plane links stay DOWN for twice this after a reset
  localparam int unsigned QUIET_TIME_RESET_VALUE = 8192;

  typedef enum logic [1:0] {
    SESSION_QUIET = 2'd0,
    SESSION_SYNC  = 2'd1,
    SESSION_UP    = 2'd2
  } session_state_e;

  // Flags of an addressed entry
  typedef struct packed {
    logic up;
    logic ack;
    logic sync;
  } entry_flags_t;

  localparam int unsigned ENTRY_FLAGS_LSB = ENTRY_PAYLOAD_WIDTH;
  localparam int unsigned ENTRY_CLASS_LSB = ENTRY_FLAGS_LSB + $bits(entry_flags_t);

  // A session entry is a STATUS entry for class 0 with SYNC set
  function automatic logic session_entry(input ctrl_entry_t entry);
    return entry.entry_type == ENTRY_STATUS && entry.body[ENTRY_CLASS_LSB+:CLASS_WIDTH] == '0 &&
        entry.body[ENTRY_FLAGS_LSB];
  endfunction
  // ---- end fi_session ----

  // ---- csr ----
  // Error status bits, one per event (register chapter, error status table)
  localparam int unsigned CSR_ERR_BITS = 13;
  localparam int unsigned CSR_ERR_TABLE = 6;
  localparam int unsigned CSR_QUEUES = FI_MAX_QUEUES;
  localparam int unsigned CSR_BYTES_WIDTH = $clog2(HOST_KEEP_WIDTH + 1);

  // Reason of a host packet drop
  typedef enum logic [1:0] {
    DROP_UNSPECIFIED = 2'd0,
    DROP_SHORT       = 2'd1,
    DROP_LONG        = 2'd2,
    DROP_MALFORMED   = 2'd3
  } packet_drop_reason_e;

  // VOQ events, one of each kind per cycle
  typedef struct packed {
    logic                      enqueue_valid;
    logic [FI_QUEUE_WIDTH-1:0] enqueue_queue;
    logic [SEG_LEN_WIDTH-1:0]  enqueue_cells;
    logic                      dequeue_valid;
    logic [FI_QUEUE_WIDTH-1:0] dequeue_queue;
    logic                      drop_valid;
    logic [FI_QUEUE_WIDTH-1:0] drop_queue;
    logic [SEG_LEN_WIDTH-1:0]  drop_cells;
  } fi_voq_stat_t;

  // Host port transfers and drops, per port
  typedef struct packed {
    logic                       in_beat;
    logic                       in_last;
    logic [CSR_BYTES_WIDTH-1:0] in_bytes;
    logic                       out_beat;
    logic                       out_last;
    logic [CSR_BYTES_WIDTH-1:0] out_bytes;
    logic [CLASS_WIDTH-1:0]     out_class;
    logic                       drop;
    packet_drop_reason_e        drop_reason;
  } fi_host_stat_t;

  // Egress events by class; paused is a level and each rise counts. Up to
  // two cells of one class are delivered in a cycle.
  typedef struct packed {
    logic [NUM_CLASSES-1:0][1:0] cell_delivered;
    logic [NUM_CLASSES-1:0] paused;
    logic [NUM_CLASSES-1:0] packet_discarded;
    logic [NUM_CLASSES-1:0] loss_declared;
    logic [NUM_CLASSES-1:0] mcast_dropped;
  } fi_class_stat_t;

  // Plane events beyond the link's own
  typedef struct packed {logic entry_overflow;} fi_plane_stat_t;

  // Control entries dropped outside the links
  typedef struct packed {
    logic entry_no_plane;
    logic credit_entry_dropped;
    logic grant_dropped;
  } fi_chip_stat_t;

  typedef struct packed {
    logic loss_declared;
    logic quiet_drop;
    logic crc_limit;
    logic reassembly_timeout;
    logic mcast_room_drop;
    logic plane_queue_over;
    logic credit_violation;
  } fi_error_events_t;

  // PE link events beyond the input and output units' own
  typedef struct packed {
    logic mcast_no_allowance_drop;
    logic pause_received;
  } pe_link_stat_t;

  // PE output events by class, one class of each kind per output and cycle
  localparam int unsigned PE_STAT_AMOUNT_WIDTH = 4;

  typedef struct packed {
    logic                            sent_valid;
    logic [CLASS_WIDTH-1:0]          sent_class;
    logic                            refused_valid;
    logic [CLASS_WIDTH-1:0]          refused_class;
    logic [PE_STAT_AMOUNT_WIDTH-1:0] refused_cells;
    logic                            full_drop_valid;
    logic [CLASS_WIDTH-1:0]          full_drop_class;
    logic [PE_STAT_AMOUNT_WIDTH-1:0] full_drop_cells;
  } pe_class_stat_t;

  typedef struct packed {
    logic crc_limit;
    logic mcast_room_drop;
  } pe_error_events_t;

  // Counter index of a VOQ: 8 x destination + class, multicast after the unicast queues
  function automatic logic [FI_QUEUE_WIDTH-1:0] csr_queue_index(voq_id_t voq);
    if (voq.mcast) return FI_QUEUE_WIDTH'(NUM_UNICAST_VOQS) + FI_QUEUE_WIDTH'(voq.traffic_class);
    return {1'b0, voq.dst_fi, voq.traffic_class};
  endfunction

  // Bytes marked valid in a host beat
  function automatic logic [CSR_BYTES_WIDTH-1:0] keep_bytes(logic [HOST_KEEP_WIDTH-1:0] keep);
    logic [CSR_BYTES_WIDTH-1:0] count;
    count = '0;
    for (int lane = 0; lane < HOST_KEEP_WIDTH; lane++) count += CSR_BYTES_WIDTH'(keep[lane]);
    return count;
  endfunction
  // ---- end csr ----

endpackage
