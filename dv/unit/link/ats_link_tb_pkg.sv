// Link testbench helpers

package ats_link_tb_pkg;

  import ats_pkg::*;

  typedef logic [BEAT_WIDTH*BEATS_PER_CELL-1:0] cell_bits_t;

  // Table-driven CRC-32 over bytes, independent of the RTL function
  int unsigned crc_table[256];
  bit crc_table_ready = 1'b0;

  function automatic void crc_table_init();
    for (int n = 0; n < 256; n++) begin
      int unsigned c;
      c = n;
      for (int k = 0; k < 8; k++) c = c[0] ? (32'hEDB88320 ^ (c >> 1)) : (c >> 1);
      crc_table[n] = c;
    end
    crc_table_ready = 1'b1;
  endfunction

  function automatic int unsigned crc_add_bytes(int unsigned crc, logic [BEAT_WIDTH-1:0] beat);
    for (int i = 0; i < BEAT_WIDTH / 8; i++) begin
      crc = crc_table[(crc^beat[8*i+:8])&8'hFF] ^ (crc >> 8);
    end
    return crc;
  endfunction

  // CRC of a whole cell_value with the header CRC field taken as zero
  function automatic logic [31:0] cell_crc(cell_bits_t cell_value);
    int unsigned crc;
    if (!crc_table_ready) crc_table_init();
    cell_value[HEADER_CRC_LSB+:32] = '0;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < BEATS_PER_CELL; b++)
    crc = crc_add_bytes(crc, cell_value[BEAT_WIDTH*b+:BEAT_WIDTH]);
    return ~crc;
  endfunction

  // CRC of a control beat with its CRC field taken as zero
  function automatic logic [31:0] control_crc(logic [BEAT_WIDTH-1:0] beat);
    int unsigned crc;
    if (!crc_table_ready) crc_table_init();
    beat[CONTROL_CRC_LSB+:32] = '0;
    crc = crc_add_bytes(32'hFFFF_FFFF, beat);
    return ~crc;
  endfunction

  function automatic pcs_beat_t make_control(ctrl_entry_t e0, ctrl_entry_t e1, ctrl_entry_t e2,
                                             ctrl_entry_t e3);
    pcs_beat_t beat;
    beat = '0;
    beat.valid = 1'b1;
    beat.control = 1'b1;
    beat.sop = 1'b1;
    beat.data[0+:ENTRY_WIDTH] = e0;
    beat.data[ENTRY_WIDTH+:ENTRY_WIDTH] = e1;
    beat.data[2*ENTRY_WIDTH+:ENTRY_WIDTH] = e2;
    beat.data[3*ENTRY_WIDTH+:ENTRY_WIDTH] = e3;
    beat.data[CONTROL_CRC_LSB+:32] = control_crc(beat.data);
    return beat;
  endfunction

  function automatic ctrl_entry_t make_hello(link_state_e state, logic is_pe, int node, int plane,
                                             int link);
    hello_body_t body;
    body = '0;
    body.state = state;
    body.is_pe = is_pe;
    body.node_id = FI_ID_WIDTH'(node);
    body.plane_id = PLANE_ID_WIDTH'(plane);
    body.link_id = LINK_ID_WIDTH'(link);
    return '{entry_type: ENTRY_HELLO, body: ENTRY_BODY_WIDTH'(body)};
  endfunction

  function automatic ctrl_entry_t make_addressed(entry_type_e kind, int dst, int serial);
    addr_entry_t body;
    body = '0;
    body.dst_fi = FI_ID_WIDTH'(dst);
    body.src_fi = FI_ID_WIDTH'(serial >> 8);
    body.payload = ENTRY_PAYLOAD_WIDTH'(serial);
    return '{entry_type: kind, body: body};
  endfunction

endpackage
