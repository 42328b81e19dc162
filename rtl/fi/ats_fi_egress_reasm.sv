// Egress reassembly

module ats_fi_egress_reasm
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int EGRESS_CELLS = 4096
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [NUM_HOST_PORTS-1:0][PORT_WIDTH-1:0] port_map,
    output logic                                      init_done,

    // Header fields of every written cell. Cell numbers are sized for eight
    // banks, so their top bits can be unused.
    input logic                           meta_wr_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [CELL_ID_WIDTH-1:0] meta_wr_cell,
    /* verilator lint_on UNUSEDSIGNAL */
    input cell_meta_t                     meta_wr_data,

    // Cells in context order
    input  logic           release_valid,
    output logic           release_ready,
    input  reseq_release_t release_cell,

    // Runs and broken packets for the host port queues
    output logic            enqueue_valid,
    input  logic            enqueue_ready,
    output egress_enqueue_t enqueue,

    // Cells freed without being read
    output logic         free_valid,
    input  logic         free_ready,
    output egress_free_t free_cell,

    // Next cell of a context, one copy per pair of host ports
    input  logic [1:0]                    chain_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [1:0][CELL_ID_WIDTH-1:0] chain_rd_cell,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [1:0][CELL_ID_WIDTH-1:0] chain_rd_next,

    // Multicast cells that belong to open packets
    output logic                   mcast_open_add,
    output logic [CLASS_WIDTH-1:0] mcast_open_add_class,
    output logic [            5:0] mcast_open_sub,
    output logic [CLASS_WIDTH-1:0] mcast_open_sub_class,

    output logic packet_discarded
);

  localparam int NUM_FLOWS = NUM_FI * NUM_CLASSES;
  localparam int NUM_CONTEXTS = NUM_FLOWS + NUM_PLANES;
  localparam int CONTEXT_INDEX_WIDTH = $clog2(NUM_CONTEXTS);
  localparam int FLOW_INDEX_WIDTH = $clog2(NUM_FLOWS);
  localparam int CELL_INDEX_WIDTH = $clog2(EGRESS_CELLS);
  localparam int ENQUEUE_DEPTH = 16;
  localparam int ENQUEUE_PTR_WIDTH = $clog2(ENQUEUE_DEPTH);
  localparam int FREE_DEPTH = 8;

  typedef struct packed {
    logic                         open;
    logic                         discarding;
    logic                         seg_valid;
    logic [PORT_WIDTH-1:0]        seg_port;
    logic [PORT_WIDTH-1:0]        open_port;
    host_tx_user_t                open_user;
    logic [CELL_ID_WIDTH-1:0]     start_cell;
    logic [CHUNK_INDEX_WIDTH-1:0] start_chunk;
    logic [CELL_ID_WIDTH-1:0]     tail;
    logic [CHUNK_COUNT_WIDTH-1:0] len;
    logic [5:0]                   cells;
  } context_t;

  // Initialization of the context RAM
  logic                           init_q;
  logic [CONTEXT_INDEX_WIDTH-1:0] init_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q       <= 1'b1;
      init_index_q <= '0;
    end else begin
      if (init_q) begin
        init_index_q <= init_index_q + 1'b1;
        if (init_index_q == CONTEXT_INDEX_WIDTH'(NUM_CONTEXTS - 1)) init_q <= 1'b0;
      end
    end
  end

  assign init_done = !init_q;

  // -------------------------------------------------------------------------
  // Stage R0: read the context and the cell's header fields
  // -------------------------------------------------------------------------
  logic                                      accept;
  logic           [ CONTEXT_INDEX_WIDTH-1:0] r0_context;
  logic                                      r1_valid_q;
  reseq_release_t                            r1_event_q;
  logic           [ CONTEXT_INDEX_WIDTH-1:0] r1_context_q;
  logic                                      r1_forward_q;
  context_t                                  forward_q;
  context_t                                  context_rd;
  context_t                                  r1_context;
  cell_meta_t                                meta_rd;
  logic                                      r2_valid_q;
  // The context index was used in R0
  /* verilator lint_off UNUSEDSIGNAL */
  reseq_release_t                            r2_event_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [ CONTEXT_INDEX_WIDTH-1:0] r2_context_index_q;
  context_t                                  r2_context_q;
  // The segment end is checked when the cell is written
  /* verilator lint_off UNUSEDSIGNAL */
  cell_meta_t                                r2_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  context_t                                  next_context;
  logic                                      context_wr_en;
  logic           [ CONTEXT_INDEX_WIDTH-1:0] context_wr_index;
  context_t                                  context_wr_data;
  logic                                      context_hit;
  logic           [     ENQUEUE_PTR_WIDTH:0] enqueue_count_q;
  logic           [$clog2(FREE_DEPTH+1)-1:0] free_count;

  assign r0_context = release_cell.mcast ?
      CONTEXT_INDEX_WIDTH'(NUM_FLOWS + int'(release_cell.index[PLANE_ID_WIDTH-1:0])) :
      CONTEXT_INDEX_WIDTH'(release_cell.index[FLOW_INDEX_WIDTH-1:0]);

  // Leave room for two enqueues and a free from each event in R1 and R2 and
  // from this one
  assign release_ready = !init_q && enqueue_count_q <= (ENQUEUE_PTR_WIDTH + 1)'(ENQUEUE_DEPTH - 6) &&
      32'(free_count) <= FREE_DEPTH - 3;
  assign accept = release_valid && release_ready;
  assign context_hit = context_wr_en && context_wr_index == r0_context;

  ats_ram_1r1w #(
      .DATA_WIDTH($bits(context_t)),
      .DEPTH     (NUM_CONTEXTS)
  ) u_context_ram (
      .clk    (clk),
      .rd_en  (accept && !context_hit),
      .rd_addr(r0_context),
      .rd_data(context_rd),
      .wr_en  (context_wr_en),
      .wr_addr(context_wr_index),
      .wr_data(context_wr_data)
  );

  ats_ram_1r1w #(
      .DATA_WIDTH($bits(cell_meta_t)),
      .DEPTH     (EGRESS_CELLS)
  ) u_meta_ram (
      .clk    (clk),
      .rd_en  (accept && release_cell.has_cell),
      .rd_addr(release_cell.cell_id[CELL_INDEX_WIDTH-1:0]),
      .rd_data(meta_rd),
      .wr_en  (meta_wr_en),
      .wr_addr(meta_wr_cell[CELL_INDEX_WIDTH-1:0]),
      .wr_data(meta_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q   <= 1'b0;
      r1_event_q   <= '0;
      r1_context_q <= '0;
      r1_forward_q <= 1'b0;
      forward_q    <= '0;
    end else begin
      if (accept || r1_valid_q) r1_valid_q <= accept;
      if (accept) begin
        r1_event_q   <= release_cell;
        r1_context_q <= r0_context;
        r1_forward_q <= context_hit;
        forward_q    <= context_wr_data;
      end
    end
  end

  assign r1_context = r1_forward_q ? forward_q : context_rd;

  // -------------------------------------------------------------------------
  // Stage R1: register the context and the header fields
  // -------------------------------------------------------------------------
  // Take the context from R2 when the event ahead is for the same one, because
  // its write-back has not reached the RAM yet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid_q         <= 1'b0;
      r2_event_q         <= '0;
      r2_context_index_q <= '0;
      r2_context_q       <= '0;
      r2_meta_q          <= '0;
    end else begin
      if (r1_valid_q || r2_valid_q) r2_valid_q <= r1_valid_q;
      if (r1_valid_q) begin
        r2_event_q <= r1_event_q;
        r2_context_index_q <= r1_context_q;
        r2_context_q       <= (r2_valid_q && r2_context_index_q == r1_context_q) ?
            next_context : r1_context;
        r2_meta_q <= meta_rd;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage R2: split the cell into pieces
  // -------------------------------------------------------------------------
  logic                                discard_open;
  logic                                group_valid;
  logic                                direct_free;
  logic                                chain_wr_en;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [CELL_ID_WIDTH-1:0] chain_wr_cell;
  /* verilator lint_on UNUSEDSIGNAL */
  egress_enqueue_t                     discard_entry;
  egress_enqueue_t                     group_entry;
  logic                                add_open;
  logic            [              5:0] sub_open;

  always_comb begin
    logic lost_before;
    logic usable;
    logic cont_open;
    logic garbage_head;
    logic trailing;
    logic [2:0] num_ends;
    logic [MAX_PACKET_ENDS-1:0][CHUNK_INDEX_WIDTH-1:0] ends;
    logic [CHUNK_INDEX_WIDTH-1:0] last_end;
    logic [CHUNK_INDEX_WIDTH-1:0] first_end;
    logic [CHUNK_INDEX_WIDTH-1:0] trail_start;
    logic [PORT_WIDTH-1:0] port;
    host_tx_user_t user;
    egress_desc_t desc;

    next_context = r2_context_q;
    discard_open = 1'b0;
    group_valid = 1'b0;
    direct_free = 1'b0;
    chain_wr_en = 1'b0;
    chain_wr_cell = r2_context_q.tail;
    add_open = 1'b0;
    sub_open = '0;
    discard_entry = '0;
    group_entry = '0;
    desc = '0;

    num_ends = (r2_meta_q.num_ends > 3'(MAX_PACKET_ENDS)) ? 3'(MAX_PACKET_ENDS) : r2_meta_q.num_ends;
    for (int index = 0; index < MAX_PACKET_ENDS; index++) begin
      ends[index] = r2_meta_q.ends[index].last_chunk;
    end
    last_end = '0;
    for (int index = 0; index < MAX_PACKET_ENDS; index++) begin
      if (3'(index) < num_ends) last_end = ends[index];
    end

    // A missing or unusable cell breaks the open packet, and so does a cell
    // that starts a packet while one is open
    lost_before = r2_event_q.gap || (r2_event_q.has_cell && !r2_event_q.drop && r2_meta_q.malformed);
    usable = r2_event_q.has_cell && !r2_event_q.drop && !r2_meta_q.malformed;
    discard_open = r2_valid_q && r2_context_q.open && (lost_before || (usable && !r2_meta_q.cont));

    discard_entry.target = {r2_context_q.open_port, r2_context_q.open_user.traffic_class};
    discard_entry.id = '{discard: 1'b1, cell_id: r2_context_q.tail};
    discard_entry.desc = '{
        discard: 1'b1,
        first_cell: r2_context_q.start_cell,
        first_chunk: r2_context_q.start_chunk,
        last_chunk: CHUNK_INDEX_WIDTH'(LAST_CHUNK),
        free_last: 1'b1,
        first_len: '0,
        chunks: '0,
        user: r2_context_q.open_user
    };
    if (discard_open) begin
      next_context.open = 1'b0;
      sub_open = r2_context_q.cells;
    end
    if (lost_before) next_context.discarding = 1'b1;

    user = '{
        reserved: '0,
        mcast: r2_meta_q.mcast,
        src_port: r2_meta_q.src_port,
        src_fi: r2_meta_q.src_fi,
        traffic_class: r2_meta_q.traffic_class
    };
    port = r2_context_q.seg_port;
    if (usable && (r2_meta_q.seg_start || lost_before || !r2_context_q.seg_valid)) begin
      port = port_map[r2_meta_q.src_port];
      next_context.seg_port = port;
      next_context.seg_valid = 1'b1;
    end

    cont_open = usable && r2_meta_q.cont && r2_context_q.open && !lost_before;
    garbage_head = usable && r2_meta_q.cont && !cont_open;
    // Chunks after the last end start a packet, and so does a cell without an
    // end that does not continue one
    trailing = usable && ((num_ends == '0) ? !r2_meta_q.cont : last_end != r2_meta_q.num_chunks - 1'b1);
    trail_start = (num_ends == '0) ? '0 : last_end + 1'b1;
    first_end = ends[0];

    if (r2_event_q.has_cell && !usable) direct_free = 1'b1;

    if (cont_open) begin
      chain_wr_en = 1'b1;
      if (num_ends == '0) begin
        // Middle cell of the open packet
        next_context.tail  = r2_event_q.cell_id;
        next_context.len   = r2_context_q.len + CHUNK_COUNT_WIDTH'(r2_meta_q.num_chunks);
        next_context.cells = r2_context_q.cells + 1'b1;
        add_open           = 1'b1;
      end else begin
        // The open packet ends here
        group_valid             = 1'b1;
        desc.first_cell         = r2_context_q.start_cell;
        desc.first_chunk        = r2_context_q.start_chunk;
        desc.first_len          = r2_context_q.len + CHUNK_COUNT_WIDTH'(ends[0]) + 1'b1;
        sub_open                = r2_context_q.cells;
        next_context.discarding = 1'b0;
      end
    end else if (garbage_head) begin
      // The head continues a discarded packet; whole packets may follow
      if (num_ends >= 3'd2) begin
        group_valid      = 1'b1;
        desc.first_cell  = r2_event_q.cell_id;
        desc.first_chunk = ends[0] + 1'b1;
        desc.first_len   = CHUNK_COUNT_WIDTH'(ends[1] - ends[0]);
        first_end        = ends[1];
      end
      if (num_ends != '0) next_context.discarding = 1'b0;
      if (!group_valid && !trailing) direct_free = 1'b1;
    end else if (usable) begin
      // The cell starts with a packet
      next_context.discarding = 1'b0;
      if (num_ends != '0) begin
        group_valid      = 1'b1;
        desc.first_cell  = r2_event_q.cell_id;
        desc.first_chunk = '0;
        desc.first_len   = CHUNK_COUNT_WIDTH'(ends[0]) + 1'b1;
      end
    end

    desc.discard       = 1'b0;
    desc.last_chunk    = last_end;
    desc.free_last     = !trailing;
    desc.chunks        = desc.first_len + CHUNK_COUNT_WIDTH'(last_end - first_end);
    desc.user          = user;
    group_entry.target = {port, r2_meta_q.traffic_class};
    group_entry.id     = '{discard: 1'b0, cell_id: r2_event_q.cell_id};
    group_entry.desc   = desc;

    // A packet that continues in the next cell opens here
    if (trailing) begin
      next_context.open        = 1'b1;
      next_context.start_cell  = r2_event_q.cell_id;
      next_context.start_chunk = trail_start;
      next_context.len         = CHUNK_COUNT_WIDTH'(r2_meta_q.num_chunks - trail_start);
      next_context.tail        = r2_event_q.cell_id;
      next_context.cells       = 6'd1;
      next_context.open_port   = port;
      next_context.open_user   = user;
      add_open                 = 1'b1;
    end else if (cont_open && num_ends != '0) begin
      next_context.open = 1'b0;
    end

    if (!r2_valid_q) begin
      direct_free = 1'b0;
      group_valid = 1'b0;
      chain_wr_en = 1'b0;
      add_open    = 1'b0;
      sub_open    = '0;
    end
    if (!r2_event_q.mcast) begin
      add_open = 1'b0;
      sub_open = '0;
    end
  end

  assign context_wr_en = init_q || r2_valid_q;
  assign context_wr_index = init_q ? init_index_q : r2_context_index_q;
  assign context_wr_data = init_q ? '0 : next_context;

  // A cell added to an open packet has the class of its packet, and the cells
  // taken off are those of the packet that was open
  assign mcast_open_add = add_open;
  assign mcast_open_add_class = r2_meta_q.traffic_class;
  assign mcast_open_sub = sub_open;
  assign mcast_open_sub_class = r2_context_q.open_user.traffic_class;
  assign packet_discarded = discard_open;

  // Chain of each context, one copy per pair of readers
  for (genvar copy = 0; copy < 2; copy++) begin : gen_chain
    ats_ram_1r1w #(
        .DATA_WIDTH(CELL_ID_WIDTH),
        .DEPTH     (EGRESS_CELLS)
    ) u_chain_ram (
        .clk    (clk),
        .rd_en  (chain_rd_en[copy]),
        .rd_addr(chain_rd_cell[copy][CELL_INDEX_WIDTH-1:0]),
        .rd_data(chain_rd_next[copy]),
        .wr_en  (chain_wr_en),
        .wr_addr(chain_wr_cell[CELL_INDEX_WIDTH-1:0]),
        .wr_data(r2_event_q.cell_id)
    );
  end

  // -------------------------------------------------------------------------
  // Enqueue FIFO: a broken packet and a run can leave one event together
  // -------------------------------------------------------------------------
  egress_enqueue_t                         enqueue_q      [ENQUEUE_DEPTH];
  logic            [ENQUEUE_PTR_WIDTH-1:0] enqueue_wr_q;
  logic            [ENQUEUE_PTR_WIDTH-1:0] enqueue_rd_q;
  logic                                    enqueue_pop;
  logic            [                  1:0] enqueue_pushes;

  assign enqueue_pushes = 2'(discard_open) + 2'(group_valid);
  assign enqueue_valid = enqueue_count_q != '0;
  assign enqueue = enqueue_q[enqueue_rd_q];
  assign enqueue_pop = enqueue_valid && enqueue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enqueue_wr_q    <= '0;
      enqueue_rd_q    <= '0;
      enqueue_count_q <= '0;
    end else begin
      if (enqueue_pushes != '0) enqueue_wr_q <= enqueue_wr_q + ENQUEUE_PTR_WIDTH'(enqueue_pushes);
      if (enqueue_pop) enqueue_rd_q <= enqueue_rd_q + 1'b1;
      if (enqueue_pushes != '0 || enqueue_pop) begin
        enqueue_count_q <= enqueue_count_q + (ENQUEUE_PTR_WIDTH + 1)'(enqueue_pushes) -
            (ENQUEUE_PTR_WIDTH + 1)'(enqueue_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (discard_open) enqueue_q[enqueue_wr_q] <= discard_entry;
    if (group_valid) begin
      enqueue_q[enqueue_wr_q+ENQUEUE_PTR_WIDTH'(discard_open)] <= group_entry;
    end
  end

  // Direct frees
  egress_free_t free_entry;
  // Room is checked before an event is taken, so ready is only watched by the
  // bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic         free_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign free_entry = '{
          cell_id: r2_event_q.cell_id,
          mcast: r2_meta_q.mcast,
          traffic_class: r2_meta_q.traffic_class
      };

  ats_fifo_flop #(
      .WIDTH($bits(egress_free_t)),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (direct_free),
      .in_ready (free_in_ready),
      .in_data  (free_entry),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data (free_cell),
      .count    (free_count)
  );

endmodule
