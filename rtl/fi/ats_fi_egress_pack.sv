// Egress repacking for one host port

module ats_fi_egress_pack
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // Data visit granted to this port, and the slot it will fill
    input  logic                           grant_valid,
    input  egress_visit_t                  grant_visit,
    output logic                           slot_free,
    output logic          [SLOT_WIDTH-1:0] slot_next,

    // Beats read from the buffer
    input logic [READ_STREAMS-1:0][BEATS_PER_CELL-1:0]                 ret_valid,
    input logic [READ_STREAMS-1:0][BEATS_PER_CELL-1:0][PORT_WIDTH-1:0] ret_port,
    input logic [READ_STREAMS-1:0][BEATS_PER_CELL-1:0][SLOT_WIDTH-1:0] ret_slot,
    input logic [READ_STREAMS-1:0][BEATS_PER_CELL-1:0][BEAT_WIDTH-1:0] ret_data,

    // AXI4-Stream master
    output logic                                tvalid,
    input  logic                                tready,
    output logic          [HOST_DATA_WIDTH-1:0] tdata,
    output logic          [HOST_KEEP_WIDTH-1:0] tkeep,
    output logic                                tlast,
    output host_tx_user_t                       tuser,

    output logic packet_sent,
    output logic gap_error
);

  localparam int POSITIONS = 2 * BEATS_PER_CELL;
  localparam int WORD_COUNT_BITS = $clog2(WORD_FIFO_DEPTH + 1);
  localparam int PUSH_AGE = 5;

  // Return slots
  logic          [  RETURN_SLOTS-1:0]                     used_q;
  logic          [  RETURN_SLOTS-1:0]                     drained_q;
  egress_visit_t                                          visit_q   [RETURN_SLOTS];
  logic          [  RETURN_SLOTS-1:0][BEATS_PER_CELL-1:0] arrived_q;
  logic          [BEATS_PER_CELL-1:0][    BEAT_WIDTH-1:0] slot_beats;
  logic          [    SLOT_WIDTH-1:0]                     wr_slot_q;
  logic          [    SLOT_WIDTH-1:0]                     rd_slot_q;

  // Repacker: a queue of chunks, each with what its word needs
  localparam int QUEUE_CHUNKS = 12;
  localparam int TAKE_CHUNKS = 8;
  localparam int QUEUE_COUNT_WIDTH = $clog2(QUEUE_CHUNKS + 1);

  typedef struct packed {
    logic [CHUNK_WIDTH-1:0]      data;
    logic                        first;
    logic                        last;
    logic [3:0]                  last_bytes;
    logic [WORD_COUNT_WIDTH-1:0] packet_words;
    host_tx_user_t               user;
  } chunk_t;

  // Packet boundaries of each chunk position of a slot's cell, from its header
  typedef struct packed {
    logic                        last;
    logic [3:0]                  last_bytes;
    logic                        after_end;
    logic [WORD_COUNT_WIDTH-1:0] words;
  } bound_t;

  chunk_t                                                 queue_q        [QUEUE_CHUNKS];
  bound_t        [   PAYLOAD_CHUNKS-1:0]                  bounds_q       [RETURN_SLOTS];
  bound_t        [   PAYLOAD_CHUNKS-1:0]                  bounds;
  logic          [QUEUE_COUNT_WIDTH-1:0]                  queue_count_q;
  logic          [CHUNK_INDEX_WIDTH-1:0]                  pos_q;
  logic                                                   fresh_q;

  // The cell number and free flag were for the read
  /* verilator lint_off UNUSEDSIGNAL */
  egress_visit_t                                          visit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [        POSITIONS-1:0][CHUNK_WIDTH-1:0] positions;
  logic                                                   header_ready;
  logic          [CHUNK_INDEX_WIDTH-1:0]                  pos;
  logic          [  CHUNK_INDEX_WIDTH:0]                  arrived_end;
  logic          [  CHUNK_INDEX_WIDTH:0]                  available_end;
  logic          [  CHUNK_INDEX_WIDTH:0]                  span;
  logic          [                  3:0]                  take;
  logic          [CHUNK_INDEX_WIDTH-1:0]                  take_last;
  logic                                                   slot_done;
  chunk_t        [      TAKE_CHUNKS-1:0]                  window;
  logic          [                  2:0]                  emit_chunks;
  logic                                                   emit;
  logic                                                   word_last;
  egress_word_t                                           word;
  logic                                                   word_in_ready;
  logic          [QUEUE_COUNT_WIDTH-1:0]                  kept;
  logic          [QUEUE_COUNT_WIDTH-1:0]                  room;
  chunk_t        [QUEUE_CHUNKS+TAKE_CHUNKS-1:0]          placed;
  logic          [                  2:0]                  sent_chunks;

  // Output
  logic                                                   word_valid;
  egress_word_t                                           word_out;
  logic          [  WORD_COUNT_BITS-1:0]                  word_count;
  logic                                                   sending_q;
  logic                                                   start;
  logic          [ WORD_COUNT_WIDTH-1:0]                  start_words;
  logic          [         PUSH_AGE-1:0]                  push_history_q;
  logic          [  WORD_COUNT_BITS-1:0]                  aged_count;

  // -------------------------------------------------------------------------
  // Slots, filled in grant order and drained in the same order
  // -------------------------------------------------------------------------
  assign slot_free = !used_q[wr_slot_q];
  assign slot_next = wr_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q    <= '0;
      drained_q <= '0;
      arrived_q <= '0;
      wr_slot_q <= '0;
      rd_slot_q <= '0;
      for (int slot = 0; slot < RETURN_SLOTS; slot++) visit_q[slot] <= '0;
    end else begin
      for (int stream = 0; stream < READ_STREAMS; stream++) begin
        for (int beat = 0; beat < BEATS_PER_CELL; beat++) begin
          if (ret_valid[stream][beat] && ret_port[stream][beat] == PORT_WIDTH'(PORT)) begin
            arrived_q[ret_slot[stream][beat]][beat] <= 1'b1;
          end
        end
      end
      // A slot is free again once drained and its last beat has arrived, so
      // no beat of an old read lands in a new one
      for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
        if (used_q[slot] && drained_q[slot] && arrived_q[slot][BEATS_PER_CELL-1]) begin
          used_q[slot]    <= 1'b0;
          drained_q[slot] <= 1'b0;
        end
      end
      if (slot_done) begin
        drained_q[rd_slot_q] <= 1'b1;
        rd_slot_q            <= rd_slot_q + 1'b1;
      end
      if (grant_valid) begin
        used_q[wr_slot_q]    <= 1'b1;
        arrived_q[wr_slot_q] <= '0;
        visit_q[wr_slot_q]   <= grant_visit;
        wr_slot_q            <= wr_slot_q + 1'b1;
      end
    end
  end

  // Slot data, one small array per beat. Two streams never return the same
  // beat of a cell in one cycle.
  for (genvar beat = 0; beat < BEATS_PER_CELL; beat++) begin : gen_beat
    logic [BEAT_WIDTH-1:0] slot_q[RETURN_SLOTS];

    always_ff @(posedge clk) begin
      for (int stream = 0; stream < READ_STREAMS; stream++) begin
        if (ret_valid[stream][beat] && ret_port[stream][beat] == PORT_WIDTH'(PORT)) begin
          slot_q[ret_slot[stream][beat]] <= ret_data[stream][beat];
        end
      end
    end

    assign slot_beats[beat] = slot_q[rd_slot_q];
  end

  // Boundaries of every chunk position, found as the header arrives so that
  // the repacker only looks them up. A port gets at most one header a cycle.
  // Only the ends of the header are used.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bound_t [PAYLOAD_CHUNKS-1:0] bounds_of(input cell_header_t header);
    bound_t [PAYLOAD_CHUNKS-1:0] result;
    for (int chunk = 0; chunk < PAYLOAD_CHUNKS; chunk++) begin
      logic [CHUNK_INDEX_WIDTH-1:0] next_end;
      next_end = '0;
      result[chunk] = '0;
      for (int index = MAX_PACKET_ENDS - 1; index >= 0; index--) begin
        if (3'(index) < header.num_ends && 32'(header.ends[index].last_chunk) >= chunk) begin
          next_end = header.ends[index].last_chunk;
        end
      end
      for (int index = 0; index < MAX_PACKET_ENDS; index++) begin
        if (3'(index) < header.num_ends && 32'(header.ends[index].last_chunk) == chunk) begin
          result[chunk].last       = 1'b1;
          result[chunk].last_bytes = header.ends[index].last_bytes;
        end
        if (3'(index) < header.num_ends && 32'(header.ends[index].last_chunk) + 1 == chunk) begin
          result[chunk].after_end = 1'b1;
        end
      end
      result[chunk].words = packet_words(
          CHUNK_COUNT_WIDTH'({1'b0, next_end} - (CHUNK_INDEX_WIDTH + 1)'(chunk)) + 1'b1);
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      if (ret_valid[stream][0] && ret_port[stream][0] == PORT_WIDTH'(PORT)) begin
        bounds_q[ret_slot[stream][0]] <= bounds_of(cell_header_t'(ret_data[stream][0][CHUNK_WIDTH-1:0]));
      end
    end
  end

  // -------------------------------------------------------------------------
  // Repacker: up to eight chunks a cycle from the oldest slot into the queue,
  // and one word a cycle out of it, a packet end closing its word
  // -------------------------------------------------------------------------
  assign visit = visit_q[rd_slot_q];
  assign positions = slot_beats;
  assign bounds = bounds_q[rd_slot_q];
  assign header_ready = used_q[rd_slot_q] && !drained_q[rd_slot_q] && arrived_q[rd_slot_q][0];
  assign pos = fresh_q ? visit.lo : pos_q;

  // Last chunk whose beat has arrived, within the visit. Beats arrive in
  // order, and beat b holds chunks 2b - 1 and 2b.
  always_comb begin
    arrived_end = '0;
    for (int beat = 0; beat < BEATS_PER_CELL; beat++) begin
      if (arrived_q[rd_slot_q][beat]) arrived_end = (CHUNK_INDEX_WIDTH + 1)'(2 * beat);
    end
    available_end = (arrived_end > {1'b0, visit.hi}) ? {1'b0, visit.hi} : arrived_end;
  end

  // Output word: up to four chunks, up to and including a packet end
  always_comb begin
    emit_chunks = '0;
    word_last   = 1'b0;
    for (int index = HOST_CHUNKS - 1; index >= 0; index--) begin
      if (QUEUE_COUNT_WIDTH'(index) < queue_count_q && queue_q[index].last) begin
        emit_chunks = 3'(index + 1);
        word_last   = 1'b1;
      end
    end
    if (!word_last && queue_count_q >= QUEUE_COUNT_WIDTH'(HOST_CHUNKS))
      emit_chunks = 3'(HOST_CHUNKS);
  end

  assign emit = emit_chunks != '0 && word_in_ready;

  always_comb begin
    word.data = '0;
    for (int index = 0; index < HOST_CHUNKS; index++) begin
      if (3'(index) < emit_chunks) word.data[index*CHUNK_WIDTH+:CHUNK_WIDTH] = queue_q[index].data;
    end
    word.chunks_minus_one = 2'(emit_chunks - 1'b1);
    word.last_bytes       = '0;
    for (int index = 0; index < HOST_CHUNKS; index++) begin
      if (3'(index + 1) == emit_chunks) word.last_bytes = queue_q[index].last_bytes;
    end
    word.first        = queue_q[0].first;
    word.last         = word_last;
    word.packet_words = queue_q[0].packet_words;
    word.user         = queue_q[0].user;
  end

  // Chunks taken this cycle. The room counts the queue as it was, not less
  // the word sent in this cycle, so the take does not wait for the word
  // choice. Eight chunks in, four out, the queue still passes a word a cycle.
  assign kept = queue_count_q - (emit ? QUEUE_COUNT_WIDTH'(emit_chunks) : '0);
  assign room = QUEUE_COUNT_WIDTH'(QUEUE_CHUNKS) - queue_count_q;

  always_comb begin
    logic [CHUNK_INDEX_WIDTH:0] limit;
    take  = '0;
    limit = '0;
    if (header_ready && available_end >= {1'b0, pos}) begin
      limit = available_end - {1'b0, pos} + 1'b1;
      take  = 4'(TAKE_CHUNKS);
      if ((CHUNK_INDEX_WIDTH + 1)'(take) > limit) take = 4'(limit);
      if (QUEUE_COUNT_WIDTH'(take) > room) take = 4'(room);
    end
  end

  assign take_last = pos + CHUNK_INDEX_WIDTH'(take) - 1'b1;

  // The take ends the visit exactly when the chunks left in it have arrived
  // and fit both the take and the room. This is found from the span left,
  // in parallel with the take, so the slot's step does not wait for the take.
  assign span = {1'b0, visit.hi} - {1'b0, pos} + 1'b1;
  assign slot_done = header_ready && arrived_end >= {1'b0, visit.hi} && visit.hi >= pos &&
      span <= (CHUNK_INDEX_WIDTH + 1)'(TAKE_CHUNKS) && span <= (CHUNK_INDEX_WIDTH + 1)'(room);

  // Each chunk of the window, with its packet boundaries from the header. The
  // run's first packet has its length in the visit, every other packet lies
  // within this cell.
  always_comb begin
    for (int slot = 0; slot < TAKE_CHUNKS; slot++) begin
      logic [CHUNK_INDEX_WIDTH:0] chunk;
      logic [CHUNK_INDEX_WIDTH-1:0] position;
      bound_t bound;
      chunk = {1'b0, pos} + (CHUNK_INDEX_WIDTH + 1)'(slot);
      bound = '0;
      for (int index = 0; index < PAYLOAD_CHUNKS; index++) begin
        if (chunk == (CHUNK_INDEX_WIDTH + 1)'(index)) bound = bounds[index];
      end
      window[slot] = '0;
      window[slot].user = visit.user;
      position = (chunk > (CHUNK_INDEX_WIDTH + 1)'(LAST_CHUNK)) ? '0 : CHUNK_INDEX_WIDTH'(chunk + 1'b1);
      window[slot].data = positions[position];
      window[slot].last = bound.last;
      window[slot].last_bytes = bound.last_bytes;
      window[slot].first = (chunk == {1'b0, visit.lo}) ? visit.run_start : bound.after_end;
      window[slot].packet_words = (visit.run_start && chunk == {1'b0, visit.lo}) ?
          packet_words(visit.first_len) : bound.words;
    end
  end

  // Queue: drop the chunks of the word sent, append the chunks taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      pos_q         <= '0;
      fresh_q       <= 1'b1;
    end else begin
      if (emit || take != '0) queue_count_q <= kept + QUEUE_COUNT_WIDTH'(take);
      if (take != '0) begin
        pos_q   <= take_last + 1'b1;
        fresh_q <= slot_done;
      end
    end
  end

  // The window is placed behind the queue as it stands, and the whole moves
  // down by the chunks sent. Placing by the registered count and shifting by
  // the word sent keeps the word choice off the placement, and the update is
  // enabled whenever the oldest slot has data, because the entries it would
  // write past the count are never read. The sources are chosen by compare,
  // so no index passes an array.
  always_comb begin
    for (int index = 0; index < QUEUE_CHUNKS + TAKE_CHUNKS; index++) begin
      placed[index] = '0;
      if (index < int'(queue_count_q)) begin
        for (int source = 0; source < QUEUE_CHUNKS; source++) begin
          if (source == index) placed[index] = queue_q[source];
        end
      end else begin
        for (int slot = 0; slot < TAKE_CHUNKS; slot++) begin
          if (slot == index - int'(queue_count_q)) placed[index] = window[slot];
        end
      end
    end
  end

  assign sent_chunks = emit ? emit_chunks : '0;

  always_ff @(posedge clk) begin
    if (emit || header_ready) begin
      for (int index = 0; index < QUEUE_CHUNKS; index++) begin
        for (int shift = 0; shift <= HOST_CHUNKS; shift++) begin
          if (3'(shift) == sent_chunks) queue_q[index] <= placed[index+shift];
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Words, and a packet sent once enough of it is held that the reads keep
  // ahead of the port to its end
  // -------------------------------------------------------------------------
  ats_fifo_ram #(
      .WIDTH($bits(egress_word_t)),
      .DEPTH(WORD_FIFO_DEPTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (word_in_ready),
      .in_data  (word),
      .out_valid(word_valid),
      .out_ready(tvalid && tready),
      .out_data (word_out),
      .count    (word_count)
  );

  // A word reaches the FIFO output up to five cycles after its push, and from
  // then on the FIFO delivers one word a cycle. So only words pushed five or
  // more cycles ago count as held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_history_q <= '0;
    end else begin
      if (push_history_q != '0 || emit) begin
        push_history_q <= {push_history_q[PUSH_AGE-2:0], emit};
      end
    end
  end

  always_comb begin
    aged_count = word_count;
    for (int index = 0; index < PUSH_AGE; index++) begin
      aged_count = aged_count - WORD_COUNT_BITS'(push_history_q[index]);
    end
  end

  assign start_words = ((word_out.packet_words >> 4) + WORD_COUNT_WIDTH'(START_MARGIN_WORDS) <
                        word_out.packet_words) ?
      (word_out.packet_words >> 4) + WORD_COUNT_WIDTH'(START_MARGIN_WORDS) : word_out.packet_words;
  assign start = !sending_q && word_valid && word_out.first &&
      ({{(WORD_COUNT_WIDTH + 1 - WORD_COUNT_BITS) {1'b0}}, aged_count} >= {1'b0, start_words});
  assign tvalid = (sending_q || start) && word_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_q <= 1'b0;
    end else begin
      if (start || (tvalid && tready && word_out.last)) begin
        sending_q <= !(tvalid && tready && word_out.last);
      end
    end
  end

  // Keep bytes up to the last valid one of the last word
  always_comb begin
    logic [6:0] bytes;
    bytes = {word_out.chunks_minus_one, 4'b0000} + {3'b000, word_out.last_bytes} + 1'b1;
    tkeep = '1;
    if (word_out.last) begin
      for (int index = 0; index < HOST_KEEP_WIDTH; index++) tkeep[index] = 7'(index) < bytes;
    end
  end

  assign tdata = word_out.data;
  assign tlast = word_out.last;
  assign tuser = word_out.user;

  assign packet_sent = tvalid && tready && tlast;
  assign gap_error = sending_q && !word_valid;

endmodule
