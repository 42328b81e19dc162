// Packer chunk placement and cell closes

module ats_fi_packer_place #(
    parameter int NUM_FI = 64,
    parameter int PORT   = 0
) (
    input ats_pkg::packer_op_t op,
    input ats_pkg::packer_entry_t table_entry,
    input logic context_valid,
    input logic [ats_pkg::FI_QUEUE_WIDTH-1:0] context_queue,
    input ats_pkg::packer_entry_t context_entry,
    input logic [ats_pkg::FI_ID_WIDTH-1:0] node_id,
    input logic [ats_pkg::SEG_LEN_WIDTH-1:0] seg_limit,
    input logic idle_expired,
    input logic [ats_pkg::PACKER_TIME_WIDTH-1:0] now,
    input logic [ats_pkg::CELL_PTR_WIDTH-1:0] free_cell,
    input logic [ats_pkg::HOST_CHUNKS:1][ats_crc32_pkg::CRC32_WIDTH-1:0] crc_x_term,
    input logic [ats_pkg::HOST_CHUNKS-1:0][ats_crc32_pkg::CRC32_WIDTH-1:0] crc_y_term,
    output logic alloc,
    output logic next_context_valid,
    output logic [ats_pkg::FI_QUEUE_WIDTH-1:0] next_context_queue,
    output ats_pkg::packer_entry_t next_context_entry,
    output logic table_write,
    output logic [ats_pkg::FI_QUEUE_WIDTH-1:0] table_queue,
    output ats_pkg::packer_entry_t table_data,
    output logic [1:0] close_valid,
    output ats_pkg::packer_close_t [1:0] close,
    output ats_pkg::packer_place_t place,
    output logic commit,
    output logic cancel
);

  import ats_pkg::*;
  import ats_fi_packer_crc_pkg::*;

  localparam logic [CHUNK_INDEX_WIDTH-1:0] FULL = CHUNK_INDEX_WIDTH'(PAYLOAD_CHUNKS);
  localparam logic [6:0] MCAST_BASE = 7'(NUM_FI);

  function automatic voq_id_t queue_voq(logic [FI_QUEUE_WIDTH-1:0] target);
    voq_id_t result;
    result.mcast = (target[FI_QUEUE_WIDTH-1:CLASS_WIDTH] == MCAST_BASE);
    result.dst_fi = result.mcast ? '0 : target[CLASS_WIDTH+:FI_ID_WIDTH];
    result.traffic_class = target[CLASS_WIDTH-1:0];
    return result;
  endfunction

  function automatic cell_header_t make_header(
      logic [FI_ID_WIDTH-1:0] source, logic mcast, logic [CLASS_WIDTH-1:0] traffic_class,
      logic [DEST_WIDTH-1:0] dest, logic seg_start, logic seg_end, logic cont,
      logic [CHUNK_INDEX_WIDTH-1:0] num_chunks, logic [2:0] num_ends,
      packet_end_t [MAX_PACKET_ENDS-1:0] ends, logic [31:0] crc);
    cell_header_t header;
    header = '0;
    header.cell_type = mcast ? CELL_MCAST : CELL_UNICAST;
    header.traffic_class = traffic_class;
    header.src_fi = source;
    header.src_port = HOST_PORT_WIDTH'(PORT);
    header.dest = dest;
    header.seg_start = seg_start;
    header.seg_end = seg_end;
    header.cont = cont;
    header.num_chunks = num_chunks;
    header.num_ends = num_ends;
    header.ends = ends;
    header.crc = crc;
    return header;
  endfunction

  function automatic packer_close_t make_close(
      logic [FI_QUEUE_WIDTH-1:0] target, logic [CELL_PTR_WIDTH-1:0] closed_cell,
      logic [BM_SUBLISTS-2:0][CELL_PTR_WIDTH-1:0] earlier, cell_header_t header,
      logic [BM_SUBLISTS-1:0][CELL_PTR_WIDTH-1:0] first_cells, logic [SEG_LEN_WIDTH-1:0] cells);
    packer_close_t record;
    record.cell_ptr = closed_cell;
    record.header = header;
    record.splice_valid = header.seg_end;
    record.splice.voq = queue_voq(target);
    record.splice.head = first_cells;
    record.splice.tail = {earlier, closed_cell};
    record.splice.cells = cells;
    record.splice.group = header.dest;
    return record;
  endfunction

  // Cells before a new cell, newest first, given the cell ahead of it and that cell's own
  function automatic logic [BM_SUBLISTS-2:0][CELL_PTR_WIDTH-1:0] push_recent(
      logic [CELL_PTR_WIDTH-1:0] ahead, logic [BM_SUBLISTS-2:0][CELL_PTR_WIDTH-1:0] earlier);
    logic [BM_SUBLISTS-2:0][CELL_PTR_WIDTH-1:0] result;
    result[0] = ahead;
    for (int k = 1; k < BM_SUBLISTS - 1; k++) result[k] = earlier[k-1];
    return result;
  endfunction

  // First cells of a segment after its cell number index is taken
  function automatic logic [BM_SUBLISTS-1:0][CELL_PTR_WIDTH-1:0] add_head(
      logic [BM_SUBLISTS-1:0][CELL_PTR_WIDTH-1:0] heads, logic [SEG_LEN_WIDTH-1:0] index,
      logic [CELL_PTR_WIDTH-1:0] new_cell);
    logic [BM_SUBLISTS-1:0][CELL_PTR_WIDTH-1:0] result;
    result = heads;
    for (int k = 0; k < BM_SUBLISTS; k++) begin
      if (index == SEG_LEN_WIDTH'(k)) result[k] = new_cell;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Place the beat
  // ---------------------------------------------------------------------------
  logic [FI_QUEUE_WIDTH-1:0] beat_queue;
  packer_entry_t base;
  logic beat_mcast;
  logic group_change;
  packer_entry_t start;

  assign beat_queue = op.first ? op.queue_index : context_queue;
  assign base = op.first ? table_entry : context_entry;
  assign beat_mcast = (beat_queue[FI_QUEUE_WIDTH-1:CLASS_WIDTH] == MCAST_BASE);

  // Close an open multicast cell of another group before the packet joins
  assign group_change = op.beat && op.first && beat_mcast && base.active && base.dest != op.dest;

  always_comb begin
    start = base;
    if (group_change) start.active = 1'b0;
    if (op.first) start.dest = op.dest;
  end

  // Cell X takes the beat from the fill on, cell Y whatever X has no room for
  logic need_new;
  logic [CELL_PTR_WIDTH-1:0] cell_x;
  logic [CHUNK_INDEX_WIDTH-1:0] fill_x;
  logic cont_x;
  logic seg_start_x;
  logic [SEG_LEN_WIDTH-1:0] count_x;
  logic [BM_SUBLISTS-1:0][CELL_PTR_WIDTH-1:0] seg_head;
  logic [BM_SUBLISTS-2:0][CELL_PTR_WIDTH-1:0] recent_x;
  logic [2:0] num_ends_x;
  packet_end_t [MAX_PACKET_ENDS-1:0] ends_x;
  logic [CHUNK_INDEX_WIDTH-1:0] room_x;
  logic [2:0] chunks;
  logic [2:0] chunks_x;
  logic [2:0] spill;
  logic full_x;
  logic [SEG_LEN_WIDTH-1:0] count_y;

  assign need_new = !start.active || start.fill == FULL;
  assign chunks   = op.chunks;

  always_comb begin
    if (need_new) begin
      cell_x = free_cell;
      fill_x = '0;
      cont_x = !op.first;
      seg_start_x = !start.active;
      count_x = start.active ? start.seg_count + 1'b1 : SEG_LEN_WIDTH'(1);
      seg_head = add_head(start.active ? start.seg_head : '0, start.active ? start.seg_count : '0,
                          free_cell);
      recent_x = push_recent(start.cell_ptr, start.recent);
      num_ends_x = '0;
      ends_x = '0;
    end else begin
      cell_x = start.cell_ptr;
      fill_x = start.fill;
      cont_x = start.cont;
      seg_start_x = start.seg_start;
      count_x = start.seg_count;
      seg_head = start.seg_head;
      recent_x = start.recent;
      num_ends_x = start.num_ends;
      ends_x = start.ends;
    end
  end

  // Running CRC of X and Y after the beat
  logic [31:0] crc_x_in;
  logic [31:0] crc_x;
  logic [31:0] crc_y;

  assign crc_x_in = need_new ? '0 : start.crc;

  always_comb begin
    crc_x = crc_x_in;
    crc_y = '0;
    for (int k = 1; k <= HOST_CHUNKS; k++) begin
      if (chunks_x == 3'(k)) crc_x = crc_apply(CRC_SHIFT[k], crc_x_in) ^ crc_x_term[k];
    end
    for (int a = 0; a < HOST_CHUNKS; a++) begin
      if (chunks_x == 3'(a)) crc_y = crc_y_term[a];
    end
  end

  assign room_x = FULL - fill_x;
  assign chunks_x = (CHUNK_INDEX_WIDTH'(chunks) < room_x) ? chunks : 3'(room_x);
  assign spill = chunks - chunks_x;
  assign full_x = (CHUNK_INDEX_WIDTH'(chunks) >= room_x);
  assign count_y = count_x + 1'b1;

  // Record the packet end
  logic beat_live;
  logic end_x;
  logic end_y;
  packet_end_t end_info;
  packet_end_t [MAX_PACKET_ENDS-1:0] ends_x_out;
  logic [2:0] num_ends_x_out;

  assign beat_live = op.beat && !op.cancel;
  assign end_x = beat_live && op.last && (spill == '0);
  assign end_y = beat_live && op.last && (spill != '0);
  assign end_info.last_chunk = end_x ? fill_x + CHUNK_INDEX_WIDTH'(chunks) - 1'b1 :
      CHUNK_INDEX_WIDTH'(spill) - 1'b1;
  assign end_info.last_bytes = op.end_bytes;

  always_comb begin
    ends_x_out = ends_x;
    for (int k = 0; k < MAX_PACKET_ENDS; k++) begin
      if (end_x && num_ends_x == 3'(k)) ends_x_out[k] = end_info;
    end
  end
  assign num_ends_x_out = num_ends_x + 3'(end_x);

  // Closes: X when full or at the segment limit, Y at the segment limit
  logic close_x;
  logic seg_end_x;
  logic close_y;
  cell_header_t header_x;
  cell_header_t header_y;
  cell_header_t header_old;
  packet_end_t [MAX_PACKET_ENDS-1:0] ends_y;

  assign seg_end_x = end_x && (full_x || count_x >= seg_limit);
  assign close_x = beat_live && (full_x || seg_end_x);
  assign close_y = end_y && (count_y >= seg_limit);
  assign ends_y = {{(MAX_PACKET_ENDS - 1) {8'h00}}, end_info};

  assign header_x = make_header(
      node_id,
      beat_mcast,
      beat_queue[CLASS_WIDTH-1:0],
      start.dest,
      seg_start_x,
      seg_end_x,
      cont_x,
      full_x ? FULL : fill_x + CHUNK_INDEX_WIDTH'(chunks),
      num_ends_x_out,
      ends_x_out,
      crc_x
  );
  assign header_y = make_header(
      node_id,
      beat_mcast,
      beat_queue[CLASS_WIDTH-1:0],
      start.dest,
      1'b0,
      1'b1,
      1'b1,
      CHUNK_INDEX_WIDTH'(spill),
      3'd1,
      ends_y,
      crc_y
  );
  assign header_old = make_header(
      node_id,
      beat_mcast,
      beat_queue[CLASS_WIDTH-1:0],
      base.dest,
      base.seg_start,
      1'b1,
      base.cont,
      base.fill,
      base.num_ends,
      base.ends,
      base.crc
  );

  // Update the state after the beat
  packer_entry_t after;

  always_comb begin
    after = start;
    after.stamp = now;
    if (spill != '0) begin
      after.active = !close_y;
      after.cell_ptr = free_cell;
      after.fill = CHUNK_INDEX_WIDTH'(spill);
      after.cont = 1'b1;
      after.seg_start = 1'b0;
      after.seg_count = count_y;
      after.seg_head = add_head(seg_head, count_x, free_cell);
      after.recent = push_recent(cell_x, recent_x);
      after.num_ends = 3'(end_y);
      after.ends = end_y ? ends_y : '0;
      after.crc = crc_y;
    end else begin
      after.active = !seg_end_x;
      after.cell_ptr = cell_x;
      after.fill = full_x ? FULL : fill_x + CHUNK_INDEX_WIDTH'(chunks);
      after.cont = cont_x;
      after.seg_start = seg_start_x;
      after.seg_count = count_x;
      after.seg_head = seg_head;
      after.recent = recent_x;
      after.num_ends = num_ends_x_out;
      after.ends = ends_x_out;
      after.crc = crc_x;
    end
  end

  // ---------------------------------------------------------------------------
  // Idle close, never of the queue whose packet is in progress
  // ---------------------------------------------------------------------------
  logic idle_close;
  logic close_mcast;
  cell_header_t header_idle;
  packer_entry_t closed_entry;

  assign idle_close = op.close && table_entry.active && idle_expired &&
      !(context_valid && context_queue == op.close_queue);
  assign close_mcast = (op.close_queue[FI_QUEUE_WIDTH-1:CLASS_WIDTH] == MCAST_BASE);
  assign header_idle = make_header(
      node_id,
      close_mcast,
      op.close_queue[CLASS_WIDTH-1:0],
      table_entry.dest,
      table_entry.seg_start,
      1'b1,
      table_entry.cont,
      table_entry.fill,
      table_entry.num_ends,
      table_entry.ends,
      table_entry.crc
  );

  always_comb begin
    closed_entry = table_entry;
    closed_entry.active = 1'b0;
    closed_entry.stamp = now;
  end

  // ---------------------------------------------------------------------------
  // Drive the outputs
  // ---------------------------------------------------------------------------
  assign alloc = beat_live && (need_new || spill != '0);

  // Keep the context of the packet in progress
  always_comb begin
    next_context_valid = context_valid;
    next_context_queue = context_queue;
    next_context_entry = context_entry;
    if (op.beat) begin
      next_context_valid = !op.last && !op.cancel;
      next_context_queue = beat_queue;
      next_context_entry = after;
    end
  end

  // Table write at the packet end, at a group change, or at an idle close
  always_comb begin
    table_write = 1'b0;
    table_queue = beat_queue;
    table_data  = after;
    if (beat_live && op.last) begin
      table_write = 1'b1;
    end else if (group_change && !op.cancel) begin
      table_write = 1'b1;
      table_data = start;
      table_data.stamp = now;
    end else if (idle_close) begin
      table_write = 1'b1;
      table_queue = op.close_queue;
      table_data  = closed_entry;
    end
  end

  // At most two closes: group change then X or Y, X then Y, or X and an idle close
  always_comb begin
    close_valid = '0;
    close = '0;
    if (group_change && !op.cancel) begin
      close_valid[0] = 1'b1;
      close[0] = make_close(beat_queue, base.cell_ptr, base.recent, header_old, base.seg_head,
                            base.seg_count);
      if (close_x) begin
        close_valid[1] = 1'b1;
        close[1] = make_close(beat_queue, cell_x, recent_x, header_x, seg_head, count_x);
      end
    end else begin
      if (close_x) begin
        close_valid[0] = 1'b1;
        close[0] = make_close(beat_queue, cell_x, recent_x, header_x, seg_head, count_x);
      end
      if (close_y) begin
        close_valid[1] = 1'b1;
        close[1] = make_close(beat_queue, free_cell, push_recent(cell_x, recent_x), header_y,
                              add_head(seg_head, count_x, free_cell), count_y);
      end else if (idle_close) begin
        close_valid[1] = 1'b1;
        close[1] = make_close(
          op.close_queue,
          table_entry.cell_ptr,
          table_entry.recent,
          header_idle,
          table_entry.seg_head,
          table_entry.seg_count
        );
      end
    end
  end

  // Write chunks, and link a new cell behind the cell BM_SUBLISTS places back
  always_comb begin
    place = '0;
    if (beat_live) begin
      place.cell_x = cell_x;
      place.cell_y = free_cell;
      place.fill_x = fill_x;
      place.chunks = chunks;
      if (need_new && start.active) begin
        place.link_valid = (start.seg_count >= SEG_LEN_WIDTH'(BM_SUBLISTS));
        place.link.cell_ptr = start.recent[BM_SUBLISTS-2];
        place.link.next_ptr = free_cell;
      end else if (spill != '0) begin
        place.link_valid = (count_x >= SEG_LEN_WIDTH'(BM_SUBLISTS));
        place.link.cell_ptr = recent_x[BM_SUBLISTS-2];
        place.link.next_ptr = free_cell;
      end
    end
  end

  assign commit = beat_live && op.last;
  assign cancel = op.beat && op.cancel;

endmodule
