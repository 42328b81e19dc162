// Packer CRC terms of one beat

module ats_fi_packer_crc_terms (
    input  logic [ats_pkg::HOST_DATA_WIDTH-1:0]                                 data,
    input  logic [                         2:0]                                 chunks,
    output logic [      ats_pkg::HOST_CHUNKS:1][ats_crc32_pkg::CRC32_WIDTH-1:0] x_term,
    output logic [    ats_pkg::HOST_CHUNKS-1:0][ats_crc32_pkg::CRC32_WIDTH-1:0] y_term
);

  import ats_pkg::*;
  import ats_crc32_pkg::*;
  import ats_fi_packer_crc_pkg::*;

  // The running CRC of an open cell is kept as if its last chunk sat in the
  // last column. Chunk i of a run of k chunks then lands in column 16 - k + i,
  // which is its term in the last column moved back by k - 1 - i columns.
  logic [HOST_CHUNKS-1:0][CRC32_WIDTH-1:0] last_term;
  logic [HOST_CHUNKS:1][HOST_CHUNKS-1:0][CRC32_WIDTH-1:0] term;

  always_comb begin
    for (int i = 0; i < HOST_CHUNKS; i++) begin
      last_term[i] = crc32_chunk_term(data[i*CHUNK_WIDTH+:CHUNK_WIDTH], CELL_COLUMNS - 1);
    end
  end

  always_comb begin
    term = '0;
    for (int k = 1; k <= HOST_CHUNKS; k++) begin
      for (int i = 0; i < k; i++) term[k][i] = crc_apply(CRC_SHIFT[k-1-i], last_term[i]);
    end
  end

  // Cell X takes the first k chunks
  always_comb begin
    for (int k = 1; k <= HOST_CHUNKS; k++) begin
      x_term[k] = '0;
      for (int i = 0; i < k; i++) x_term[k] ^= term[k][i];
    end
  end

  // Cell Y takes the chunks from a on, as a run of the whole beat
  always_comb begin
    y_term = '0;
    for (int k = 1; k <= HOST_CHUNKS; k++) begin
      if (chunks == 3'(k)) begin
        for (int a = 0; a < HOST_CHUNKS; a++) begin
          for (int i = a; i < k; i++) y_term[a] ^= term[k][i];
        end
      end
    end
  end

endmodule
