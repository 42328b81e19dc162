// VOQ cell buffer read checker

module ats_fi_voq_bm_cellbuf_chk #(
    parameter int NUM_PLANES = 8
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               data_slot,
    input logic [NUM_PLANES-1:0]                              active,
    input logic [ats_pkg::BEAT_INDEX_WIDTH-1:0]               beat        [NUM_PLANES],
    input logic [NUM_PLANES-1:0][ats_pkg::BEATS_PER_CELL-1:0] pair_select,
    input logic [NUM_PLANES-1:0]                              read_valid
);

  import ats_pkg::*;

  // Planes reading each column pair in this slot
  logic [BEATS_PER_CELL-1:0] pair_taken;
  logic pair_clash;

  always_comb begin
    pair_taken = '0;
    pair_clash = 1'b0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (active[plane]) begin
        if (pair_taken[beat[plane]]) pair_clash = 1'b1;
        pair_taken[beat[plane]] = 1'b1;
      end
    end
  end

  a_pair_single :
  assert property (@(posedge clk) disable iff (!rst_n) data_slot |-> !pair_clash)
  else $error("voq_bm cellbuf: two planes read one column pair");

  // A plane starts a cell only when its last one is at its final beat
  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : gen_plane
    a_read_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_slot && read_valid[plane] && active[plane] |->
        beat[plane] == BEAT_INDEX_WIDTH'(BEATS_PER_CELL - 1))
    else $error("voq_bm cellbuf: plane %0d starts a read inside another", plane);

    // Check that the one-hot pair select follows the beat
    a_pair_select :
    assert property (@(posedge clk) disable iff (!rst_n)
        pair_select[plane] == (active[plane] ? BEATS_PER_CELL'(1) << beat[plane] : '0))
    else $error("voq_bm cellbuf: plane %0d pair select %b at beat %0d", plane, pair_select[plane],
                beat[plane]);
  end

endmodule
