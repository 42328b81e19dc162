// Packer cell CRC at close

module ats_fi_packer_crc_close (
    input  ats_pkg::cell_header_t header_in,
    output ats_pkg::cell_header_t header_out
);

  import ats_pkg::*;
  import ats_crc32_pkg::*;
  import ats_fi_packer_crc_pkg::*;

  // The record carries the running CRC in the CRC field. Move it from the
  // last column to the cell's last chunk, and add the header and the zeros.
  cell_header_t bare;
  logic [CRC32_WIDTH-1:0] chunks_term;

  always_comb begin
    bare = header_in;
    bare.crc = '0;
  end

  always_comb begin
    chunks_term = '0;
    for (int fill = 1; fill < CELL_COLUMNS; fill++) begin
      if (header_in.num_chunks == CHUNK_INDEX_WIDTH'(fill)) begin
        chunks_term = crc_apply(CRC_SHIFT[PAYLOAD_CHUNKS-fill], header_in.crc);
      end
    end
  end

  always_comb begin
    header_out = header_in;
    header_out.crc = CRC32_ZERO_CELL ^ crc32_chunk_term(bare, 0) ^ chunks_term;
  end

endmodule
