// Packer header and chunk writes of one host port

module ats_fi_packer_write (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                       [                         1:0] close_push,
    input  ats_pkg::packer_close_t     [                         1:0] close_data,
    input  logic                                                      c_done,
    input  ats_pkg::packer_place_t                                    place,
    input  logic                       [ats_pkg::HOST_DATA_WIDTH-1:0] c_data,
    output logic                                                      close_room,
    output logic                                                      w_clear,
    output ats_pkg::packer_bm_write_t                                 write,
    input  logic                       [   ats_pkg::CELL_COLUMNS-1:0] write_ready,
    output logic                                                      link_valid,
    output ats_pkg::packer_bm_link_t                                  link,
    input  logic                       [ ats_pkg::NUM_HOST_PORTS-1:0] link_ready,
    output logic                                                      splice_valid,
    output ats_pkg::packer_bm_splice_t                                splice,
    input  logic                                                      splice_ready
);

  import ats_pkg::*;

  localparam int LANE_BITS = $clog2(NUM_HOST_PORTS);

  // ---------------------------------------------------------------------------
  // Write headers into column 0, and splice once the chunks are out
  // ---------------------------------------------------------------------------
  logic record_valid;
  packer_close_t record;
  logic record_pop;
  logic w_valid_q;
  logic w_fire;

  ats_fi_packer_close_fifo #(
      .DEPTH(8)
  ) u_close_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (close_push),
      .push_data(close_data),
      .commit   (c_done),
      .room     (close_room),
      .out_valid(record_valid),
      .out_data (record),
      .pop      (record_pop)
  );

  // Finish the CRC of the header at the head of the queue
  cell_header_t record_header;

  ats_fi_packer_crc_close u_crc_close (
      .header_in (record.header),
      .header_out(record_header)
  );

  assign w_clear = !w_valid_q || w_fire;
  assign splice_valid = record_valid && record.splice_valid && write_ready[0] && w_clear;
  assign splice = record.splice;
  assign record_pop = record_valid && write_ready[0] &&
      (!record.splice_valid || (w_clear && splice_ready));

  // ---------------------------------------------------------------------------
  // Stage W: write all chunks of a beat in one cycle
  // ---------------------------------------------------------------------------
  packer_place_t w_place_q;
  logic [HOST_DATA_WIDTH-1:0] w_data_q;
  logic [CELL_COLUMNS-1:0] w_mask;
  logic [CELL_COLUMNS-1:0][CELL_PTR_WIDTH-1:0] w_cell;
  logic [CELL_COLUMNS-1:0][CHUNK_WIDTH-1:0] w_chunk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (c_done || w_fire) begin
      w_valid_q <= c_done;
    end
  end

  always_ff @(posedge clk) begin
    if (c_done) begin
      w_place_q <= place;
      w_data_q  <= c_data;
    end
  end

  always_comb begin
    logic [CHUNK_INDEX_WIDTH-1:0] room;
    logic [CHUNK_INDEX_WIDTH-1:0] chunks_x;
    logic [CHUNK_INDEX_WIDTH-1:0] spill;
    logic [CHUNK_INDEX_WIDTH-1:0] index;
    room = CHUNK_INDEX_WIDTH'(PAYLOAD_CHUNKS) - w_place_q.fill_x;
    chunks_x = (CHUNK_INDEX_WIDTH'(w_place_q.chunks) < room) ?
        CHUNK_INDEX_WIDTH'(w_place_q.chunks) : room;
    spill = CHUNK_INDEX_WIDTH'(w_place_q.chunks) - chunks_x;
    w_mask = '0;
    w_cell = '0;
    w_chunk = '0;
    for (int column = 1; column < CELL_COLUMNS; column++) begin
      index = CHUNK_INDEX_WIDTH'(column - 1);
      if (index >= w_place_q.fill_x && index < w_place_q.fill_x + chunks_x) begin
        w_mask[column]  = 1'b1;
        w_cell[column]  = w_place_q.cell_x;
        w_chunk[column] = w_data_q[(2'(index-w_place_q.fill_x))*CHUNK_WIDTH+:CHUNK_WIDTH];
      end else if (index < spill) begin
        w_mask[column]  = 1'b1;
        w_cell[column]  = w_place_q.cell_y;
        w_chunk[column] = w_data_q[(2'(chunks_x+index))*CHUNK_WIDTH+:CHUNK_WIDTH];
      end
    end
  end

  // A new link needs its lane slot in the buffer manager
  logic w_link_ok;

  assign w_link_ok = !w_place_q.link_valid || link_ready[w_place_q.link.cell_ptr[LANE_BITS-1:0]];
  assign w_fire = w_valid_q && ((w_mask & ~write_ready) == '0) && w_link_ok;

  always_comb begin
    write.valid = w_fire ? w_mask : '0;
    write.cell_ptr = w_cell;
    write.data = w_chunk;
    write.valid[0] = record_pop;
    write.cell_ptr[0] = record.cell_ptr;
    write.data[0] = record_header;
  end

  assign link_valid = w_fire && w_place_q.link_valid;
  assign link = w_place_q.link;

endmodule
