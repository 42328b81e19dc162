// CRC-32 functions

package ats_crc32_pkg;

  localparam int CRC32_WIDTH = 32;
  localparam int BEAT_WIDTH = 256;
  localparam int MATRIX_INPUTS = CRC32_WIDTH + BEAT_WIDTH;

  // Reflected form of the IEEE 802.3 polynomial 0x04C11DB7
  localparam logic [CRC32_WIDTH-1:0] CRC32_POLY_REFLECTED = 32'hEDB88320;

  typedef logic [CRC32_WIDTH-1:0][MATRIX_INPUTS-1:0] crc32_matrix_t;

  // The CRC values passed in and returned are finished values, as zlib's
  // crc32() takes them, so 0 starts a new CRC and the result needs no
  // complement. Byte i of a word is data[8*i +: 8], sent least significant
  // bit first.
  function automatic logic [31:0] crc32_update8(logic [31:0] crc, logic [7:0] data);
    logic [31:0] state;
    state = ~crc;
    for (int i = 0; i < 8; i++) begin
      state = (state >> 1) ^ ((state[0] ^ data[i]) ? CRC32_POLY_REFLECTED : 32'h0);
    end
    return ~state;
  endfunction

  // Bit-serial form of one beat, used to build the matrix and as a reference
  function automatic logic [31:0] crc32_serial256(logic [31:0] crc, logic [255:0] data);
    logic [31:0] state;
    state = ~crc;
    for (int i = 0; i < BEAT_WIDTH; i++) begin
      state = (state >> 1) ^ ((state[0] ^ data[i]) ? CRC32_POLY_REFLECTED : 32'h0);
    end
    return ~state;
  endfunction

  // Row j of the matrix selects the inputs {data, state} whose XOR gives bit
  // j of the next state. Each column is the response to one input bit.
  function automatic crc32_matrix_t crc32_matrix256();
    crc32_matrix_t matrix;
    logic [31:0] response;
    for (int k = 0; k < MATRIX_INPUTS; k++) begin
      logic [MATRIX_INPUTS-1:0] unit;
      unit = '0;
      unit[k] = 1'b1;
      response = ~crc32_serial256(~unit[CRC32_WIDTH-1:0], unit[MATRIX_INPUTS-1:CRC32_WIDTH]);
      for (int j = 0; j < CRC32_WIDTH; j++) matrix[j][k] = response[j];
    end
    return matrix;
  endfunction

  localparam crc32_matrix_t CRC32_MATRIX256 = crc32_matrix256();

  // One beat as a flat XOR per output bit, so synthesis builds balanced trees
  function automatic logic [31:0] crc32_update256(logic [31:0] crc, logic [255:0] data);
    logic [MATRIX_INPUTS-1:0] inputs;
    logic [31:0] state;
    inputs = {data, ~crc};
    for (int j = 0; j < CRC32_WIDTH; j++) state[j] = ^(inputs & CRC32_MATRIX256[j]);
    return ~state;
  endfunction

  // ---------------------------------------------------------------------------
  // Cell CRC by position
  // ---------------------------------------------------------------------------
  // The cell CRC runs over the 256 bytes of a cell in beat order, with the
  // header CRC field zero. It is affine in the cell bits, so a cell's CRC is
  // CRC32_ZERO_CELL XORed with the response of every bit that is set, and each
  // 128-bit chunk adds a term that depends only on its bits and its column.
  localparam int CELL_BITS = 2048;
  localparam int CHUNK_BITS = 128;

  typedef logic [CELL_BITS-1:0][CRC32_WIDTH-1:0] crc32_cell_table_t;

  // Advance a linear state over one zero bit
  function automatic logic [31:0] crc32_zero_step(logic [31:0] state);
    return (state >> 1) ^ (state[0] ? CRC32_POLY_REFLECTED : 32'h0);
  endfunction

  // Entry m is the change to the finished CRC when cell bit m is set. The last
  // bit feeds the polynomial straight in, and every bit before it sees one more
  // zero step.
  function automatic crc32_cell_table_t crc32_cell_table();
    crc32_cell_table_t table_value;
    logic [31:0] response;
    response = CRC32_POLY_REFLECTED;
    for (int m = CELL_BITS - 1; m >= 0; m--) begin
      table_value[m] = response;
      response = crc32_zero_step(response);
    end
    return table_value;
  endfunction

  localparam crc32_cell_table_t CRC32_CELL_TABLE = crc32_cell_table();

  // CRC of a cell of 256 zero bytes
  function automatic logic [31:0] crc32_zero_cell();
    logic [31:0] state;
    state = 32'hFFFF_FFFF;
    for (int m = 0; m < CELL_BITS; m++) state = crc32_zero_step(state);
    return ~state;
  endfunction

  localparam logic [31:0] CRC32_ZERO_CELL = crc32_zero_cell();

  // Term of one chunk in a given column (column 0 is the header)
  function automatic logic [31:0] crc32_chunk_term(logic [CHUNK_BITS-1:0] chunk, int column);
    logic [31:0] term;
    term = '0;
    for (int k = 0; k < CHUNK_BITS; k++) begin
      if (chunk[k]) term ^= CRC32_CELL_TABLE[CHUNK_BITS*column+k];
    end
    return term;
  endfunction

  // Move a chunk's term n columns toward the cell start, for a running CRC
  // that does not yet know the column a chunk will end in
  function automatic logic [31:0] crc32_term_shift(logic [31:0] term, int columns);
    logic [31:0] state;
    state = term;
    for (int m = 0; m < CHUNK_BITS * columns; m++) state = crc32_zero_step(state);
    return state;
  endfunction

endpackage
