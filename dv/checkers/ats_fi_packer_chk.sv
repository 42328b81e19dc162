// Packer port checker

module ats_fi_packer_chk #(
    parameter int RING_DEPTH = 64,
    parameter int RING_PTR_WIDTH = 7,
    parameter int CLOSE_DEPTH = 4,
    parameter int CLOSE_COUNT_WIDTH = 3
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  run,
    input logic                                  host_tready,
    input logic [     ats_pkg::CELL_COLUMNS-1:0] write_valid,
    input logic [     ats_pkg::CELL_COLUMNS-1:0] write_ready,
    input logic                                  pool_valid,
    input logic                                  pool_pop,
    input logic                                  splice_valid,
    input logic                                  splice_ready,
    input logic [    ats_pkg::SEG_LEN_WIDTH-1:0] splice_cells,
    input logic                                  w_clear,
    input logic                                  c_done,
    input logic                                  alloc,
    input logic                                  spare_valid,
    input logic                                  table_write,
    input logic                                  entry_active,
    input logic [ats_pkg::CHUNK_INDEX_WIDTH-1:0] entry_fill,
    input logic [                           2:0] entry_ends,
    input logic [                           1:0] close_push,
    input logic [         CLOSE_COUNT_WIDTH-1:0] close_count,
    input logic [            RING_PTR_WIDTH-1:0] ring_spare_head,
    input logic [            RING_PTR_WIDTH-1:0] ring_packet_head,
    input logic [            RING_PTR_WIDTH-1:0] ring_tail
);

  import ats_pkg::*;

  localparam int MAX_SEGMENT = PACKER_SEG_LEN_MAX + MAX_PACKET_CELLS - 1;

  // Host side
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !host_tready)
  else $error("packer: tready high before initialization is done");

  // Buffer manager side
  a_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (write_valid & ~write_ready) == '0)
  else $error("packer: write to a column that is not ready");

  a_pool_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pool_pop |-> pool_valid)
  else $error("packer: pop of an empty pool");

  a_alloc_source :
  assert property (@(posedge clk) disable iff (!rst_n) c_done && alloc |-> spare_valid || pool_valid)
  else $error("packer: cell taken with none free");

  a_splice_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) splice_valid |-> w_clear)
  else $error("packer: splice ahead of its chunk writes");

  a_splice_with_header :
  assert property (@(posedge clk) disable iff (!rst_n) splice_valid && splice_ready |-> write_valid[0])
  else $error("packer: splice without its last header");

  a_splice_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      splice_valid |-> splice_cells != '0 && int'(splice_cells) <= MAX_SEGMENT)
  else $error("packer: segment of %0d cells", splice_cells);

  // Table entries at rest hold an open cell with room
  a_entry_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_done && table_write && entry_active |->
      entry_fill != '0 && entry_fill < CHUNK_INDEX_WIDTH'(PAYLOAD_CHUNKS))
  else $error("packer: open cell stored with fill %0d", entry_fill);

  a_entry_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_done && table_write && entry_active |->
      entry_ends != '0 && entry_ends <= 3'(MAX_PACKET_ENDS))
  else $error("packer: open cell stored with %0d ends", entry_ends);

  // Close queue and spare ring bounds
  a_close_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_done |-> int'(close_count) + int'(close_push[0]) + int'(close_push[1]) <= CLOSE_DEPTH)
  else $error("packer: close queue overflow");

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      RING_PTR_WIDTH'(ring_tail - ring_spare_head) <= RING_PTR_WIDTH'(RING_DEPTH))
  else $error("packer: spare ring overflow");

  a_packet_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(RING_PTR_WIDTH'(ring_tail - ring_packet_head)) <= MAX_PACKET_CELLS)
  else $error("packer: a packet took more than %0d cells", MAX_PACKET_CELLS);

endmodule
