// Running CRC-32 over 256-bit beats

module ats_crc32_beat (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         beat_valid,
    input  logic         beat_first,
    input  logic [255:0] beat_data,
    output logic [ 31:0] crc_state
);

  import ats_crc32_pkg::crc32_update256;

  logic [31:0] crc_q;
  logic [31:0] crc_seed;

  // Restart from the empty CRC on a first beat
  assign crc_seed = beat_first ? 32'h0 : crc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= 32'h0;
    end else begin
      if (beat_valid) crc_q <= crc32_update256(crc_seed, beat_data);
    end
  end

  assign crc_state = crc_q;

endmodule
