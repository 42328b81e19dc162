// Packer pipeline of one host port

module ats_fi_packer_lane #(
    parameter int NUM_FI = 64,
    parameter int PORT = 0,
    parameter int NUM_QUEUES = NUM_FI * ats_pkg::NUM_CLASSES + ats_pkg::NUM_CLASSES,
    parameter int QUEUE_WIDTH = $clog2(NUM_QUEUES),
    parameter int RING_DEPTH = 64,
    parameter int CLOSE_WAIT = 16
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                       [      ats_pkg::FI_ID_WIDTH-1:0] node_id,
    input  logic                       [    ats_pkg::SEG_LEN_WIDTH-1:0] seg_limit,
    input  logic                       [      ats_pkg::TIMER_WIDTH-1:0] idle_limit,
    input  logic                       [ats_pkg::PACKER_TIME_WIDTH-1:0] now,
    // Host port
    input  logic                                                        host_tvalid,
    output logic                                                        host_tready,
    input  logic                       [  ats_pkg::HOST_DATA_WIDTH-1:0] host_tdata,
    input  logic                       [  ats_pkg::HOST_KEEP_WIDTH-1:0] host_tkeep,
    input  logic                                                        host_tlast,
    input  ats_pkg::host_rx_user_t                                      host_tuser,
    // Buffer manager
    input  logic                                                        bm_init_done,
    output ats_pkg::packer_bm_write_t                                   write,
    input  logic                       [     ats_pkg::CELL_COLUMNS-1:0] write_ready,
    output logic                                                        link_valid,
    output ats_pkg::packer_bm_link_t                                    link,
    input  logic                       [   ats_pkg::NUM_HOST_PORTS-1:0] link_ready,
    output ats_pkg::packer_bm_count_t                                   count_event,
    output logic                                                        splice_valid,
    output ats_pkg::packer_bm_splice_t                                  splice,
    input  logic                                                        splice_ready,
    input  logic                                                        pool_valid,
    input  logic                       [   ats_pkg::CELL_PTR_WIDTH-1:0] pool_cell,
    output logic                                                        pool_pop,
    input  logic                       [ ats_pkg::CELL_COUNT_WIDTH-1:0] free_count,
    input  logic                       [                NUM_QUEUES-1:0] queue_over,
    input  logic                       [      ats_pkg::NUM_CLASSES-1:0] class_over,
    // Status
    output logic                                                        init_done,
    output logic                                                        drop,
    output ats_pkg::packet_drop_reason_e                                drop_reason,
    output ats_pkg::packer_drop_stat_t                                  drop_stat,
    input  logic                                                        drop_stat_taken,
    output logic                       [ ats_pkg::CELL_COUNT_WIDTH-1:0] spare_cells
);

  import ats_pkg::*;

  localparam int BYTE_COUNT_WIDTH = $clog2(HOST_KEEP_WIDTH + 1);
  localparam int BEAT_WIDTH_ALL = HOST_DATA_WIDTH + BYTE_COUNT_WIDTH + 2 + HOST_USER_WIDTH;
  localparam int RING_COUNT_WIDTH = $clog2(RING_DEPTH) + 1;
  localparam int MAX_BEATS = MAX_PACKET_BYTES / HOST_KEEP_WIDTH;
  localparam int WAIT_WIDTH = $clog2(CLOSE_WAIT + 1);
  localparam int RESERVE_MARGIN = 4;
  localparam int PORT_RESERVE = MAX_PACKET_CELLS + RESERVE_MARGIN;
  localparam int SHARED_RESERVE = NUM_HOST_PORTS * PORT_RESERVE;
  localparam logic [QUEUE_WIDTH-1:0] LAST_QUEUE = QUEUE_WIDTH'(NUM_QUEUES - 1);
  localparam logic [FI_QUEUE_WIDTH-1:0] MCAST_BASE = FI_QUEUE_WIDTH'(NUM_FI * NUM_CLASSES);

  // ---------------------------------------------------------------------------
  // Clear the table after reset
  // ---------------------------------------------------------------------------
  logic clearing_q;
  logic [QUEUE_WIDTH-1:0] clear_queue_q;
  logic run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q    <= 1'b1;
      clear_queue_q <= '0;
    end else if (clearing_q) begin
      clear_queue_q <= clear_queue_q + 1'b1;
      clearing_q    <= (clear_queue_q != LAST_QUEUE);
    end
  end

  // Wait for the last clear, which leaves through the write register
  logic cleared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else begin
      cleared_q <= !clearing_q;
    end
  end

  assign init_done = cleared_q;
  assign run = init_done && bm_init_done;

  // ---------------------------------------------------------------------------
  // Take transfers into the slice
  // ---------------------------------------------------------------------------
  logic skid_in_ready;
  logic a_valid;
  logic a_pop;
  logic [HOST_DATA_WIDTH-1:0] a_data;
  logic [BYTE_COUNT_WIDTH-1:0] bytes;
  logic a_keep_ok;
  logic a_last;
  host_rx_user_t a_user;
  logic [BYTE_COUNT_WIDTH-1:0] host_bytes;
  logic host_keep_ok;

  assign host_tready = skid_in_ready && run;

  // Count and check tkeep ahead of the slice, off the admission path
  always_comb begin
    host_bytes = '0;
    for (int i = 0; i < HOST_KEEP_WIDTH; i++)
    host_bytes = host_bytes + BYTE_COUNT_WIDTH'(host_tkeep[i]);
  end

  assign host_keep_ok = (host_tkeep != '0) && (((host_tkeep >> 1) & ~host_tkeep) == '0) &&
      (host_tlast || &host_tkeep);

  // Clear the bytes outside tkeep, so every stored byte and the cell CRC are defined
  logic [HOST_DATA_WIDTH-1:0] host_data;

  always_comb begin
    for (int i = 0; i < HOST_KEEP_WIDTH; i++)
    host_data[8*i+:8] = host_tkeep[i] ? host_tdata[8*i+:8] : '0;
  end

  ats_skid_buffer #(
      .WIDTH(BEAT_WIDTH_ALL)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (host_tvalid && run),
      .in_ready (skid_in_ready),
      .in_data  ({host_data, host_bytes, host_keep_ok, host_tlast, host_tuser}),
      .out_valid(a_valid),
      .out_ready(a_pop),
      .out_data ({a_data, bytes, a_keep_ok, a_last, a_user})
  );

  // ---------------------------------------------------------------------------
  // Stage A: check, admit, read the table
  // ---------------------------------------------------------------------------
  logic in_packet_q;
  logic dropping_q;
  logic [7:0] beat_count_q;
  logic first;
  logic bad;
  logic [FI_QUEUE_WIDTH-1:0] a_queue;
  logic reserve_ok_q;
  logic admitted;

  assign first = !in_packet_q;
  assign bad = !a_keep_ok || (beat_count_q >= 8'(MAX_BEATS)) ||
      (first && a_last && bytes < 7'(MIN_PACKET_BYTES)) ||
      (first && !a_user.mcast && a_user.dest >= DEST_WIDTH'(NUM_FI));
  assign a_queue = a_user.mcast ? MCAST_BASE + FI_QUEUE_WIDTH'(a_user.traffic_class) :
      FI_QUEUE_WIDTH'({a_user.dest[FI_ID_WIDTH-1:0], a_user.traffic_class});
  assign admitted = (32'(a_queue) < NUM_QUEUES) && !queue_over[QUEUE_WIDTH'(a_queue)] && !class_over[a_user.traffic_class] &&
      reserve_ok_q;

  // A port starts a packet only when the shared free cells cover a whole
  // packet on every port, or its own spares cover one. Every packet in
  // progress then finishes without waiting for a freed cell. The margin
  // covers the cells that beats still in B and C may take, and the lag of
  // the free count.
  logic [RING_COUNT_WIDTH-1:0] spare_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_ok_q <= 1'b0;
    end else begin
      reserve_ok_q <= (free_count >= CELL_COUNT_WIDTH'(SHARED_RESERVE)) ||
          (spare_count >= RING_COUNT_WIDTH'(PORT_RESERVE));
    end
  end

  // Sort the beat
  logic discard;
  logic beat_wants;
  logic middle;
  packer_op_t beat_op;

  assign discard = a_valid && (dropping_q || (first && bad));
  assign beat_wants = a_valid && !discard && (!first || admitted);
  assign middle = beat_wants && !first && !a_last && !bad;

  always_comb begin
    beat_op = '0;
    beat_op.beat = 1'b1;
    beat_op.first = first;
    beat_op.last = a_last;
    beat_op.cancel = bad;
    beat_op.chunks = 3'((bytes + 7'd15) >> 4);
    beat_op.end_bytes = 4'(bytes - 1'b1);
    beat_op.queue_index = a_queue;
    beat_op.dest = a_user.dest;
  end

  // Idle closes ride on middle beats, else take a free slot, else wait a while
  logic close_valid;
  logic [QUEUE_WIDTH-1:0] close_queue;
  logic close_take;
  logic [WAIT_WIDTH-1:0] close_wait_q;
  logic close_starved;
  logic beat_go;
  logic close_go;
  logic a_has_op;
  logic a_move;
  logic a_read;
  logic [QUEUE_WIDTH-1:0] a_read_queue;
  logic b_valid_q;
  logic b_move;

  assign close_starved = (close_wait_q == WAIT_WIDTH'(CLOSE_WAIT));
  assign beat_go = beat_wants && !(close_valid && close_starved && !middle);
  assign close_go = close_valid && (middle || !beat_go);

  assign a_has_op = run && (beat_go || close_go);
  assign a_move = a_has_op && (!b_valid_q || b_move);
  assign a_pop = run && (discard || (beat_go && a_move));
  assign close_take = close_go && a_move;
  assign a_read_queue = close_go ? close_queue : QUEUE_WIDTH'(beat_op.queue_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_wait_q <= '0;
    end else if (close_take || !close_valid) begin
      close_wait_q <= '0;
    end else if (!close_starved) begin
      close_wait_q <= close_wait_q + 1'b1;
    end
  end

  // Name the fault of a dropped packet
  packet_drop_reason_e reason;

  always_comb begin
    if (!a_keep_ok || (first && !a_user.mcast && a_user.dest >= DEST_WIDTH'(NUM_FI))) begin
      reason = DROP_MALFORMED;
    end else if (beat_count_q >= 8'(MAX_BEATS)) begin
      reason = DROP_LONG;
    end else begin
      reason = DROP_SHORT;
    end
  end

  // Track the packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q  <= 1'b0;
      dropping_q   <= 1'b0;
      beat_count_q <= '0;
      drop         <= 1'b0;
      drop_reason  <= DROP_UNSPECIFIED;
    end else begin
      drop <= a_pop && !dropping_q && bad;
      if (a_pop && !dropping_q && bad) drop_reason <= reason;
      if (a_pop) begin
        in_packet_q  <= !a_last;
        dropping_q   <= !a_last && (dropping_q || bad);
        beat_count_q <= a_last ? '0 : (beat_count_q == 8'hff ? beat_count_q : beat_count_q + 1'b1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Keep the open-cell table
  // ---------------------------------------------------------------------------
  logic table_write;
  // Queue numbers stay below NUM_QUEUES, so the upper bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FI_QUEUE_WIDTH-1:0] table_queue;
  /* verilator lint_on UNUSEDSIGNAL */
  packer_entry_t table_data;
  logic c_done;
  logic ram_write;
  logic [QUEUE_WIDTH-1:0] ram_write_queue;
  packer_entry_t ram_write_data;
  packer_entry_t ram_rdata;
  logic [1:0] history_valid_q;
  logic [QUEUE_WIDTH-1:0] history_queue_q[2];
  packer_entry_t history_entry_q[2];

  // Register the table write, so the read below never waits on stage C. The
  // data is taken every cycle and only the valid bit waits on the step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write <= 1'b0;
    end else begin
      ram_write <= clearing_q || (c_done && table_write);
    end
  end

  always_ff @(posedge clk) begin
    ram_write_queue <= clearing_q ? clear_queue_q : QUEUE_WIDTH'(table_queue);
    ram_write_data  <= clearing_q ? '0 : table_data;
  end

  // Last two table writes, which a read may have missed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else if (c_done && table_write) begin
      history_valid_q <= {history_valid_q[0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (c_done && table_write) begin
      history_queue_q[0] <= QUEUE_WIDTH'(table_queue);
      history_entry_q[0] <= table_data;
      history_queue_q[1] <= history_queue_q[0];
      history_entry_q[1] <= history_entry_q[0];
    end
  end

  // Compare both candidates with the write in flight, then pick
  logic write_meets_close;
  logic write_meets_beat;

  assign write_meets_close = ram_write && ram_write_queue == close_queue;
  assign write_meets_beat = ram_write && ram_write_queue == QUEUE_WIDTH'(beat_op.queue_index);
  assign a_read = a_move && ((beat_go && beat_op.first) || close_go) &&
      !(close_go ? write_meets_close : write_meets_beat);

  ats_ram_1r1w #(
      .DATA_WIDTH($bits(packer_entry_t)),
      .DEPTH     (NUM_QUEUES)
  ) u_table (
      .clk    (clk),
      .rd_en  (a_read),
      .rd_addr(a_read_queue),
      .rd_data(ram_rdata),
      .wr_en  (ram_write),
      .wr_addr(ram_write_queue),
      .wr_data(ram_write_data)
  );

  // ---------------------------------------------------------------------------
  // Stage B: forward the table data
  // ---------------------------------------------------------------------------
  packer_op_t b_beat_op_q;
  logic b_beat_q;
  logic b_close_q;
  logic [QUEUE_WIDTH-1:0] b_close_queue_q;
  packer_op_t b_op;
  logic [HOST_DATA_WIDTH-1:0] b_data_q;
  logic [QUEUE_WIDTH-1:0] b_read_queue;
  packer_entry_t b_entry;
  logic c_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (a_move || b_move) begin
      b_valid_q <= a_move;
    end
  end

  // Load the data whenever B is free, and the beat and close decisions as two
  // bits, so the admission decision reaches only a few flops. A step that
  // does not move leaves B empty, and the data it loaded is never used.
  logic b_free;

  assign b_free = !b_valid_q || b_move;

  always_ff @(posedge clk) begin
    if (b_free) begin
      b_beat_op_q     <= beat_op;
      b_beat_q        <= beat_go;
      b_close_q       <= close_go;
      b_close_queue_q <= close_queue;
      b_data_q        <= a_data;
    end
  end

  always_comb begin
    b_op = b_beat_q ? b_beat_op_q : '0;
    b_op.close = b_close_q;
    b_op.close_queue = FI_QUEUE_WIDTH'(b_close_queue_q);
  end

  assign b_read_queue = b_close_q ? b_close_queue_q : QUEUE_WIDTH'(b_beat_op_q.queue_index);

  always_comb begin
    if (history_valid_q[0] && history_queue_q[0] == b_read_queue) begin
      b_entry = history_entry_q[0];
    end else if (history_valid_q[1] && history_queue_q[1] == b_read_queue) begin
      b_entry = history_entry_q[1];
    end else begin
      b_entry = ram_rdata;
    end
  end

  assign b_move = b_valid_q && (!c_valid_q || c_done);

  // Judge the idle time a cycle early, for stage C to use as it is. A stall
  // in C only delays a close, which the sweep asks for again.
  logic [PACKER_TIME_WIDTH-1:0] b_idle_time;
  logic b_idle_expired;

  assign b_idle_time = now + 1'b1 - b_entry.stamp;
  assign b_idle_expired = b_idle_time >= PACKER_TIME_WIDTH'(idle_limit);

  // ---------------------------------------------------------------------------
  // Stage C: place the beat
  // ---------------------------------------------------------------------------
  packer_op_t c_op_q;
  logic [HOST_DATA_WIDTH-1:0] c_data_q;
  packer_entry_t c_entry_q;
  packer_entry_t c_entry;
  logic c_forward;
  logic [HOST_CHUNKS:1][31:0] c_crc_x_term;
  logic [HOST_CHUNKS-1:0][31:0] c_crc_y_term;
  logic c_idle_expired_q;
  logic c_idle_expired;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
    end else if (b_move || c_done) begin
      c_valid_q <= b_move;
    end
  end

  always_ff @(posedge clk) begin
    if (b_move) begin
      c_op_q           <= b_op;
      c_data_q         <= b_data_q;
      c_entry_q        <= b_entry;
      c_idle_expired_q <= b_idle_expired;
    end
  end

  // Age the newest table write too, for a step that takes it. A fresh write
  // is one cycle old when stage C sees it.
  logic history_expired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_expired_q <= 1'b0;
    end else if (c_done && table_write) begin
      history_expired_q <= (idle_limit <= TIMER_WIDTH'(1));
    end else begin
      history_expired_q <= PACKER_TIME_WIDTH'(now + 1'b1 - history_entry_q[0].stamp) >=
          PACKER_TIME_WIDTH'(idle_limit);
    end
  end

  // Take the write of the step just ahead
  // Only a write in the cycle the step entered C can be missing from its
  // entry, so the match is made then and registered
  logic c_forward_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_forward_q <= 1'b0;
    end else if (b_move) begin
      c_forward_q <= c_done && table_write && QUEUE_WIDTH'(table_queue) == b_read_queue;
    end
  end

  assign c_forward = c_forward_q;
  assign c_entry = c_forward ? history_entry_q[0] : c_entry_q;
  assign c_idle_expired = c_forward ? history_expired_q : c_idle_expired_q;

  // Form the beat's CRC terms from the registered data, ahead of the placement
  ats_fi_packer_crc_terms u_crc_terms (
      .data  (c_data_q),
      .chunks(c_op_q.chunks),
      .x_term(c_crc_x_term),
      .y_term(c_crc_y_term)
  );

  logic context_valid_q;
  logic [FI_QUEUE_WIDTH-1:0] context_queue_q;
  packer_entry_t context_entry_q;
  logic spare_valid;
  logic [CELL_PTR_WIDTH-1:0] spare_cell;
  logic alloc;
  logic next_context_valid;
  logic [FI_QUEUE_WIDTH-1:0] next_context_queue;
  packer_entry_t next_context_entry;
  logic [1:0] close_push;
  packer_close_t [1:0] close_data;
  packer_place_t place;
  logic commit;
  logic cancel;

  ats_fi_packer_place #(
      .NUM_FI(NUM_FI),
      .PORT  (PORT)
  ) u_place (
      .op                (c_op_q),
      .table_entry       (c_entry),
      .context_valid     (context_valid_q),
      .context_queue     (context_queue_q),
      .context_entry     (context_entry_q),
      .node_id           (node_id),
      .seg_limit         (seg_limit),
      .idle_expired      (c_idle_expired),
      .now               (now),
      .free_cell         (spare_valid ? spare_cell : pool_cell),
      .crc_x_term        (c_crc_x_term),
      .crc_y_term        (c_crc_y_term),
      .alloc             (alloc),
      .next_context_valid(next_context_valid),
      .next_context_queue(next_context_queue),
      .next_context_entry(next_context_entry),
      .table_write       (table_write),
      .table_queue       (table_queue),
      .table_data        (table_data),
      .close_valid       (close_push),
      .close             (close_data),
      .place             (place),
      .commit            (commit),
      .cancel            (cancel)
  );

  logic w_clear;
  logic close_room;

  logic release_busy;

  assign c_done = c_valid_q && w_clear && close_room &&
      (!alloc || spare_valid || pool_valid) && !(cancel && release_busy);
  assign pool_pop = c_done && alloc && !spare_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_valid_q <= 1'b0;
      context_queue_q <= '0;
      context_entry_q <= '0;
    end else if (c_done) begin
      context_valid_q <= next_context_valid;
      context_queue_q <= next_context_queue;
      context_entry_q <= next_context_entry;
    end
  end

  assign spare_cells = CELL_COUNT_WIDTH'(spare_count);

  // Count every cell taken for a queue, and give back the cells of a dropped
  // packet one per cycle. A second drop waits while the first is given back.
  logic [FI_QUEUE_WIDTH-1:0] c_queue;
  logic [RING_COUNT_WIDTH-1:0] packet_cells;
  logic take_q;
  logic [FI_QUEUE_WIDTH-1:0] take_queue_q;
  logic cancel_q;
  logic [RING_COUNT_WIDTH-1:0] cancel_cells_q;
  logic [FI_QUEUE_WIDTH-1:0] cancel_queue_q;
  logic [RING_COUNT_WIDTH-1:0] release_left_q;
  logic [FI_QUEUE_WIDTH-1:0] release_queue_q;

  assign c_queue = c_op_q.first ? c_op_q.queue_index : context_queue_q;
  assign release_busy = cancel_q || (release_left_q != '0) || drop_stat.valid;

  // Register the step's queue and cells every cycle, and only the valid bits
  // on the step's completion, which keeps c_done's load small
  always_ff @(posedge clk) begin
    take_queue_q   <= c_queue;
    cancel_cells_q <= packet_cells;
    cancel_queue_q <= c_queue;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q          <= 1'b0;
      cancel_q        <= 1'b0;
      release_left_q  <= '0;
      release_queue_q <= '0;
      drop_stat       <= '0;
    end else begin
      take_q   <= c_done && alloc;
      cancel_q <= c_done && cancel;
      if (cancel_q) begin
        release_left_q  <= cancel_cells_q;
        release_queue_q <= cancel_queue_q;
      end else if (release_left_q != '0) begin
        release_left_q <= release_left_q - 1'b1;
      end
      if (cancel_q && cancel_cells_q != '0) begin
        drop_stat.valid       <= 1'b1;
        drop_stat.queue_index <= cancel_queue_q;
        drop_stat.cells       <= SEG_LEN_WIDTH'(cancel_cells_q);
      end else if (drop_stat_taken) begin
        drop_stat.valid <= 1'b0;
      end
    end
  end

  always_comb begin
    count_event = '0;
    count_event.take_valid = take_q;
    count_event.take_queue = take_queue_q;
    count_event.release_valid = (release_left_q != '0);
    count_event.release_queue = release_queue_q;
  end

  ats_fi_packer_ring #(
      .DEPTH(RING_DEPTH)
  ) u_ring (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (c_done && alloc),
      .alloc_spare(spare_valid),
      .alloc_cell (spare_valid ? spare_cell : pool_cell),
      .commit     (c_done && commit),
      .cancel     (c_done && cancel),
      .spare_valid(spare_valid),
      .spare_cell (spare_cell),
      .spare_count(spare_count),
      .packet_count(packet_cells)
  );

  // Sweep for idle cells, fed with every table write
  ats_fi_packer_sweep #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (run),
      .write_valid (ram_write),
      .write_queue (ram_write_queue),
      .write_active(ram_write_data.active),
      .write_stamp (ram_write_data.stamp),
      .now         (now),
      .idle_limit  (idle_limit),
      .busy_valid  (context_valid_q),
      .busy_queue  (QUEUE_WIDTH'(context_queue_q)),
      .close_valid (close_valid),
      .close_queue (close_queue),
      .close_take  (close_take)
  );

  // ---------------------------------------------------------------------------
  // Write chunks, headers and links, and splice
  // ---------------------------------------------------------------------------
  ats_fi_packer_write u_write (
      .clk         (clk),
      .rst_n       (rst_n),
      .close_push  (close_push),
      .close_data  (close_data),
      .c_done      (c_done),
      .place       (place),
      .c_data      (c_data_q),
      .close_room  (close_room),
      .w_clear     (w_clear),
      .write       (write),
      .write_ready (write_ready),
      .link_valid  (link_valid),
      .link        (link),
      .link_ready  (link_ready),
      .splice_valid(splice_valid),
      .splice      (splice),
      .splice_ready(splice_ready)
  );

endmodule
