// FI egress types

package ats_fi_egress_pkg;

  import ats_pkg::*;

  // The package serves the resequencer and the egress, and a build of the
  // resequencer alone uses part of it
  /* verilator lint_off UNUSEDPARAM */

  // Egress buffer geometry: banks of 256 cells, each cell eight 256-bit beats
  localparam int unsigned BANK_CELLS = 256;
  localparam int unsigned BANK_ROW_WIDTH = 8;
  localparam int unsigned MAX_BANKS = 16;
  localparam int unsigned BANK_WIDTH = 4;
  localparam int unsigned CELL_ID_WIDTH = BANK_WIDTH + BANK_ROW_WIDTH;
  localparam int unsigned READ_STREAMS = 2;

  // Flows and reassembly contexts
  localparam int unsigned FLOW_WIDTH = FI_ID_WIDTH + CLASS_WIDTH;
  localparam int unsigned LAST_CHUNK = PAYLOAD_CHUNKS - 1;
  localparam int unsigned CHUNK_COUNT_WIDTH = 10;
  localparam int unsigned WORD_COUNT_WIDTH = 8;

  // Host port side
  localparam int unsigned PORT_WIDTH = HOST_PORT_WIDTH;
  localparam int unsigned QUEUE_WIDTH = PORT_WIDTH + CLASS_WIDTH;
  localparam int unsigned NUM_QUEUES = NUM_HOST_PORTS * NUM_CLASSES;
  localparam int unsigned RETURN_SLOTS = 4;
  localparam int unsigned SLOT_WIDTH = 2;
  localparam int unsigned WORD_FIFO_DEPTH = 32;
  localparam int unsigned START_MARGIN_WORDS = 12;
  localparam int unsigned DRR_QUANTUM_SHIFT = 5;
  localparam int unsigned DEFICIT_WIDTH = 16;

  // Staging of received beats per plane, see the write stage
  localparam int unsigned STAGE_DEPTH = 11;
  /* verilator lint_on UNUSEDPARAM */

  // Cell written into the egress buffer, told to the resequencer
  typedef struct packed {
    logic [CELL_ID_WIDTH-1:0]  cell_id;
    logic [PLANE_ID_WIDTH-1:0] plane;
    logic                      mcast;
    logic [FI_ID_WIDTH-1:0]    src_fi;
    logic [CLASS_WIDTH-1:0]    traffic_class;
    logic [SEQ_WIDTH-1:0]      seq;
    logic [EPOCH_WIDTH-1:0]    epoch;
    logic                      seg_start;
    logic                      seg_end;
  } reseq_cell_t;

  // Cell handed to reassembly in context order. A unicast context is a flow
  // (source FI and class), a multicast context is a plane. gap says cells are
  // missing before this one, drop that the cell is to be freed unused. An event
  // without a cell only closes the context's open packet.
  typedef struct packed {
    logic                     has_cell;
    logic [CELL_ID_WIDTH-1:0] cell_id;
    logic                     mcast;
    logic [FLOW_WIDTH-1:0]    index;
    logic                     gap;
    logic                     drop;
  } reseq_release_t;

  // Release engine stages. Flow numbers are carried at full width, and a
  // smaller build keeps the upper bits zero.
  localparam int unsigned RESEQ_QUEUE_DEPTH = 3;

  typedef struct packed {
    logic                  valid;
    logic [FLOW_WIDTH-1:0] flow;
  } reseq_flow_ref_t;

  // Expected number of a flow, and whether cells are missing before it
  typedef struct packed {
    logic                 gap;
    logic [SEQ_WIDTH-1:0] seq;
  } reseq_expect_t;

  typedef struct packed {
    logic                  valid;
    logic [FLOW_WIDTH-1:0] flow;
    reseq_expect_t         expected;
  } reseq_expect_write_t;

  // Flow issued for loading, in the request and the load stage
  typedef struct packed {
    logic                  valid;
    logic [FLOW_WIDTH-1:0] flow;
    logic                  skip;
    logic                  flush;
    logic [SEQ_WIDTH-1:0]  skip_seq;
  } reseq_load_t;

  // Skip merged into a flow the engine holds
  typedef struct packed {
    logic                  valid;
    logic [FLOW_WIDTH-1:0] flow;
    logic [SEQ_WIDTH-1:0]  skip_seq;
  } reseq_skip_merge_t;

  // Flows held by the active slot and the loaded flow queue
  typedef struct packed {
    logic                                         active_valid;
    logic                                         active_exit;
    logic [FLOW_WIDTH-1:0]                        active_flow;
    logic [1:0]                                   queue_count;
    logic [RESEQ_QUEUE_DEPTH-1:0][FLOW_WIDTH-1:0] queue_flow;
  } reseq_held_t;

  // Flows leaving the active slot: in their write-back stages, and woken
  // again after giving up the slot
  typedef struct packed {
    reseq_flow_ref_t wb;
    reseq_flow_ref_t pending2;
    reseq_flow_ref_t pending3;
    reseq_flow_ref_t yield_wake;
  } reseq_leaving_t;

  // Header fields kept per cell for reassembly
  typedef struct packed {
    logic                              malformed;
    logic                              mcast;
    logic [FI_ID_WIDTH-1:0]            src_fi;
    logic [HOST_PORT_WIDTH-1:0]        src_port;
    logic [CLASS_WIDTH-1:0]            traffic_class;
    logic                              seg_start;
    logic                              seg_end;
    logic                              cont;
    logic [CHUNK_INDEX_WIDTH-1:0]      num_chunks;
    logic [2:0]                        num_ends;
    packet_end_t [MAX_PACKET_ENDS-1:0] ends;
  } cell_meta_t;

  // A run of whole packets, or a broken packet to free, queued for a host port.
  // The run ends in the cell that names the descriptor.
  typedef struct packed {
    logic                         discard;
    logic [CELL_ID_WIDTH-1:0]     first_cell;
    logic [CHUNK_INDEX_WIDTH-1:0] first_chunk;
    logic [CHUNK_INDEX_WIDTH-1:0] last_chunk;
    logic                         free_last;
    logic [CHUNK_COUNT_WIDTH-1:0] first_len;
    logic [CHUNK_COUNT_WIDTH-1:0] chunks;
    host_tx_user_t                user;
  } egress_desc_t;

  // Descriptor identity: kind (run or discard) and its last cell
  typedef struct packed {
    logic                     discard;
    logic [CELL_ID_WIDTH-1:0] cell_id;
  } desc_id_t;

  typedef struct packed {
    logic [QUEUE_WIDTH-1:0] target;
    desc_id_t               id;
    egress_desc_t           desc;
  } egress_enqueue_t;

  // One cell of a descriptor, read or freed by a host port
  typedef struct packed {
    logic [CELL_ID_WIDTH-1:0]     cell_id;
    logic [CHUNK_INDEX_WIDTH-1:0] lo;
    logic [CHUNK_INDEX_WIDTH-1:0] hi;
    logic                         free;
    logic                         data;
    logic                         run_start;
    logic [CHUNK_COUNT_WIDTH-1:0] first_len;
    host_tx_user_t                user;
  } egress_visit_t;

  // Freed cell, with what the counters need
  typedef struct packed {
    logic [CELL_ID_WIDTH-1:0] cell_id;
    logic                     mcast;
    logic [CLASS_WIDTH-1:0]   traffic_class;
  } egress_free_t;

  // Word for a host port: up to four chunks
  typedef struct packed {
    logic [HOST_DATA_WIDTH-1:0]  data;
    logic [1:0]                  chunks_minus_one;
    logic [3:0]                  last_bytes;
    logic                        first;
    logic                        last;
    logic [WORD_COUNT_WIDTH-1:0] packet_words;
    host_tx_user_t               user;
  } egress_word_t;

  // Chunk c of a cell sits in beat (c + 1) / 2, in its upper half when c is even
  function automatic logic [BEAT_INDEX_WIDTH-1:0] chunk_beat(
      input logic [CHUNK_INDEX_WIDTH-1:0] chunk);
    return BEAT_INDEX_WIDTH'((32'(chunk) + 1) >> 1);
  endfunction

  // Words of a packet of the given length in chunks
  function automatic logic [WORD_COUNT_WIDTH-1:0] packet_words(
      input logic [CHUNK_COUNT_WIDTH-1:0] chunks);
    return WORD_COUNT_WIDTH'((32'(chunks) + 3) >> 2);
  endfunction

endpackage
