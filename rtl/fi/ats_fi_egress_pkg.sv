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

  // State of a flow held by the release engine, active or queued. Heads are
  // kept for every plane of the largest build, and a smaller build keeps the
  // upper heads invalid.
  typedef struct packed {
    logic [FLOW_WIDTH-1:0]                    flow;
    logic                                     flush;
    logic [SEQ_WIDTH-1:0]                     expect_seq;
    logic                                     gap;
    logic                                     skip;
    logic [SEQ_WIDTH-1:0]                     skip_seq;
    logic [MAX_PLANES-1:0]                    head_valid;
    logic [MAX_PLANES-1:0][CELL_ID_WIDTH-1:0] head_cell;
    logic [MAX_PLANES-1:0][SEQ_WIDTH-1:0]     head_seq;
    logic [MAX_PLANES-1:0]                    head_linked;
  } reseq_flow_state_t;

  // New list head from the append pipeline
  typedef struct packed {
    logic                     en;
    logic [FLOW_WIDTH-1:0]    flow;
    logic [MAX_PLANES-1:0]    onehot;
    logic [CELL_ID_WIDTH-1:0] cell_id;
    logic [SEQ_WIDTH-1:0]     seq;
  } reseq_head_set_t;

  // Head chosen for a pop
  typedef struct packed {
    logic                      valid;
    logic                      stale;
    logic [MAX_PLANES-1:0]     onehot;
    logic [PLANE_ID_WIDTH-1:0] plane;
  } reseq_pick_t;

  // Heads of a queued flow that hold its expected number and that lie behind it
  typedef struct packed {
    logic [MAX_PLANES-1:0] due;
    logic [MAX_PLANES-1:0] behind;
  } reseq_marks_t;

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

  // Merge new heads of the flow into a state
  function automatic reseq_flow_state_t reseq_merge_heads(input reseq_flow_state_t state,
                                                          input reseq_head_set_t [1:0] head_sets);
    reseq_flow_state_t result;
    result = state;
    for (int port = 0; port < 2; port++) begin
      for (int plane = 0; plane < MAX_PLANES; plane++) begin
        if (head_sets[port].en && head_sets[port].onehot[plane] &&
            head_sets[port].flow == state.flow) begin
          result.head_valid[plane]  = 1'b1;
          result.head_cell[plane]   = head_sets[port].cell_id;
          result.head_seq[plane]    = head_sets[port].seq;
          result.head_linked[plane] = 1'b0;
        end
      end
    end
    return result;
  endfunction

  // Planes of a flow that get a new head in this cycle
  function automatic logic [MAX_PLANES-1:0] reseq_set_planes(
      input reseq_head_set_t [1:0] head_sets, input logic [FLOW_WIDTH-1:0] flow);
    logic [MAX_PLANES-1:0] planes;
    planes = '0;
    for (int port = 0; port < 2; port++) begin
      if (head_sets[port].en && head_sets[port].flow == flow) planes = planes | head_sets[port].onehot;
    end
    return planes;
  endfunction

  // Note a link made behind a head in this cycle
  function automatic reseq_flow_state_t reseq_note_link(input reseq_flow_state_t state,
                                                        input logic link_en,
                                                        input logic [CELL_ID_WIDTH-1:0] link_tail);
    reseq_flow_state_t result;
    result = state;
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      if (link_en && state.head_valid[plane] && state.head_cell[plane] == link_tail) begin
        result.head_linked[plane] = 1'b1;
      end
    end
    return result;
  endfunction

  // Head to pop from the heads that hold the expected number and those behind
  // it: the expected number first, the lowest plane first
  function automatic reseq_pick_t reseq_pick_of(input logic [MAX_PLANES-1:0] due,
                                                input logic [MAX_PLANES-1:0] behind);
    reseq_pick_t result;
    logic [MAX_PLANES-1:0] candidates;
    result = '0;
    candidates = (due != '0) ? due : behind;
    result.valid = candidates != '0;
    result.stale = due == '0;
    result.onehot = candidates & (~candidates + 1'b1);
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      if (result.onehot[plane]) result.plane = PLANE_ID_WIDTH'(plane);
    end
    return result;
  endfunction

  // The helpers below take a whole flow state and use part of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic reseq_marks_t reseq_marks_of(input reseq_flow_state_t state);
    reseq_marks_t result;
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      result.due[plane] = !state.flush && state.head_valid[plane] &&
          state.head_seq[plane] == state.expect_seq;
      result.behind[plane] = state.head_valid[plane] &&
          (state.flush || seq_after(state.expect_seq, state.head_seq[plane]));
    end
    return result;
  endfunction

  // Marks of a queued flow after the new heads of this cycle
  function automatic reseq_marks_t reseq_merge_marks(input reseq_marks_t marks,
                                                     input reseq_flow_state_t state,
                                                     input reseq_head_set_t [1:0] head_sets);
    reseq_marks_t result;
    result = marks;
    for (int port = 0; port < 2; port++) begin
      logic due;
      logic behind;
      due = !state.flush && head_sets[port].seq == state.expect_seq;
      behind = state.flush || seq_after(state.expect_seq, head_sets[port].seq);
      for (int plane = 0; plane < MAX_PLANES; plane++) begin
        if (head_sets[port].en && head_sets[port].onehot[plane] &&
            head_sets[port].flow == state.flow) begin
          result.due[plane]    = due;
          result.behind[plane] = behind;
        end
      end
    end
    return result;
  endfunction

  function automatic logic reseq_skip_ready(input reseq_flow_state_t state);
    return state.skip && state.skip_seq == state.expect_seq;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
