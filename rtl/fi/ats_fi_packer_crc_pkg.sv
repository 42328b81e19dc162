// Packer cell CRC helpers

package ats_fi_packer_crc_pkg;

  import ats_crc32_pkg::*;

  // Column j of a matrix is its response to input bit j
  typedef logic [CRC32_WIDTH-1:0][CRC32_WIDTH-1:0] crc_matrix_t;
  typedef crc_matrix_t [ats_pkg::CELL_COLUMNS-1:0] crc_shift_set_t;

  function automatic logic [CRC32_WIDTH-1:0] crc_apply(crc_matrix_t matrix,
                                                       logic [CRC32_WIDTH-1:0] value);
    logic [CRC32_WIDTH-1:0] result;
    result = '0;
    for (int j = 0; j < CRC32_WIDTH; j++) begin
      if (value[j]) result ^= matrix[j];
    end
    return result;
  endfunction

  // Shift by n columns toward the cell start, each built from the one before
  function automatic crc_shift_set_t crc_shift_set();
    crc_shift_set_t set;
    for (int j = 0; j < CRC32_WIDTH; j++) begin
      set[0][j] = CRC32_WIDTH'(1) << j;
      set[1][j] = crc32_term_shift(CRC32_WIDTH'(1) << j, 1);
    end
    for (int n = 2; n < ats_pkg::CELL_COLUMNS; n++) begin
      for (int j = 0; j < CRC32_WIDTH; j++) set[n][j] = crc_apply(set[1], set[n-1][j]);
    end
    return set;
  endfunction

  localparam crc_shift_set_t CRC_SHIFT = crc_shift_set();

endpackage
