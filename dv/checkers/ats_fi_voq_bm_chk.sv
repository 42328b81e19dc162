// VOQ buffer manager checker

module ats_fi_voq_bm_chk #(
    parameter int VOQ_CELLS  = 1024,
    parameter int PTR_WIDTH  = $clog2(VOQ_CELLS),
    parameter int NUM_PLANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic data_slot,
    input logic data_slot_local,
    input logic data_slot_next,
    input logic [2:0] slot_phase,
    input logic init_done,
    // The chunk data is checked by the testbench, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input ats_pkg::packer_bm_write_t [ats_pkg::NUM_HOST_PORTS-1:0] write,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::CELL_COLUMNS-1:0] write_ready,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] splice_valid,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] splice_ready,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::SEG_LEN_WIDTH-1:0] splice_cells,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] pool_valid,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::CELL_PTR_WIDTH-1:0] pool_cell,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] pool_pop,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::CELL_COUNT_WIDTH-1:0] lane_count,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::CELL_COUNT_WIDTH-1:0] held_count,
    input logic s0_valid,
    input logic [ats_pkg::SEG_LEN_WIDTH-1:0] s0_cells,
    input logic s1_valid,
    input logic [ats_pkg::SEG_LEN_WIDTH-1:0] s1_cells,
    input logic [ats_pkg::CELL_COUNT_WIDTH-1:0] queued_count,
    input logic [ats_pkg::CELL_COUNT_WIDTH-1:0] in_read_count,
    input logic deq_valid,
    input logic d1_valid,
    input logic d1_queue_empty,
    input logic rsp_valid,
    input logic [PTR_WIDTH-1:0] rsp_cell,
    input logic seg_valid,
    input logic [ats_pkg::SEG_LEN_WIDTH-1:0] seg_cells,
    input logic [NUM_PLANES-1:0] read_valid,
    input logic [NUM_PLANES-1:0] beat_valid,
    input logic free_valid,
    input logic [PTR_WIDTH-1:0] free_cell
);

  import ats_pkg::*;

  localparam int LANES = NUM_HOST_PORTS;

  // Writes only where a column can take them
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    a_write_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        (write[lane].valid & ~write_ready[lane]) == '0)
    else $error("voq_bm: port %0d writes a column that is not ready", lane);

    a_pool_pop :
    assert property (@(posedge clk) disable iff (!rst_n) pool_pop[lane] |-> pool_valid[lane] && init_done)
    else $error("voq_bm: port %0d pops an empty pool", lane);

    a_splice_grant :
    assert property (@(posedge clk) disable iff (!rst_n) splice_ready[lane] |-> splice_valid[lane])
    else $error("voq_bm: splice grant without request on port %0d", lane);

    a_splice_cells :
    assert property (@(posedge clk) disable iff (!rst_n)
        splice_valid[lane] |-> splice_cells[lane] != '0)
    else $error("voq_bm: empty segment from port %0d", lane);
  end

  a_one_splice :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(splice_ready))
  else $error("voq_bm: two splices in one cycle");

  // Scheduler keeps to its side
  a_deq_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid |-> !d1_queue_empty)
  else $error("voq_bm: dequeue from an empty queue");

  a_deq_latency :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> ##BM_DEQ_LATENCY rsp_valid)
  else $error("voq_bm: dequeue response late");

  a_seg_cells :
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid |-> seg_cells != '0)
  else $error("voq_bm: segment notice of no cells");

  // Record the read phase offset of the first plane read. The spray reads one
  // slot after each plane's phase slot and the unit benches at it, and the
  // columns stay free of conflicts for any offset that every plane shares.
  logic       offset_known_q;
  logic [2:0] offset_q;
  logic       first_read;
  logic [2:0] first_offset;

  always_comb begin
    first_read   = 1'b0;
    first_offset = '0;
    for (int plane = NUM_PLANES - 1; plane >= 0; plane--) begin
      if (read_valid[plane]) begin
        first_read   = 1'b1;
        first_offset = slot_phase - 3'(plane);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_known_q <= 1'b0;
      offset_q       <= '0;
    end else if (first_read && !offset_known_q) begin
      offset_known_q <= 1'b1;
      offset_q       <= first_offset;
    end
  end

  // Plane reads at their phase, beats in data slots only
  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : gen_plane
    a_read_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[plane] |-> data_slot && (!offset_known_q || slot_phase - 3'(plane) == offset_q)
                              && (slot_phase - 3'(plane) == first_offset))
    else $error("voq_bm: plane %0d read outside its phase", plane);

    a_beat_slot :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[plane] |-> data_slot)
    else $error("voq_bm: plane %0d beat in the control slot", plane);
  end

  // Every cell is in exactly one place
  logic [CELL_COUNT_WIDTH+2:0] total;

  always_comb begin
    total = (CELL_COUNT_WIDTH + 3)'(queued_count) + (CELL_COUNT_WIDTH + 3)'(in_read_count) +
        (CELL_COUNT_WIDTH + 3)'(rsp_valid) +
        (s0_valid ? (CELL_COUNT_WIDTH + 3)'(s0_cells) : '0) +
        (s1_valid ? (CELL_COUNT_WIDTH + 3)'(s1_cells) : '0);
    for (int lane = 0; lane < LANES; lane++) begin
      total = total + (CELL_COUNT_WIDTH + 3)'(lane_count[lane]) +
          (CELL_COUNT_WIDTH + 3)'(held_count[lane]);
    end
  end

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> total == (CELL_COUNT_WIDTH + 3)'(VOQ_CELLS))
  else $error("voq_bm: %0d cells accounted for, %0d built", total, VOQ_CELLS);

  // Cell states: free, held by a port or queued, or in read
  typedef enum logic [1:0] {
    CELL_FREE,
    CELL_HELD,
    CELL_IN_READ
  } cell_state_e;

  cell_state_e state_q[VOQ_CELLS];
  logic [LANES-1:0] pop_bad_q;
  logic rsp_bad_q;
  logic free_bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < VOQ_CELLS; index++) state_q[index] <= CELL_FREE;
      pop_bad_q  <= '0;
      rsp_bad_q  <= 1'b0;
      free_bad_q <= 1'b0;
    end else begin
      pop_bad_q  <= '0;
      rsp_bad_q  <= 1'b0;
      free_bad_q <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (pool_pop[lane] && pool_valid[lane]) begin
          if (state_q[pool_cell[lane][PTR_WIDTH-1:0]] != CELL_FREE) pop_bad_q[lane] <= 1'b1;
          state_q[pool_cell[lane][PTR_WIDTH-1:0]] <= CELL_HELD;
        end
      end
      if (rsp_valid) begin
        if (state_q[rsp_cell] != CELL_HELD) rsp_bad_q <= 1'b1;
        state_q[rsp_cell] <= CELL_IN_READ;
      end
      if (free_valid) begin
        if (state_q[free_cell] != CELL_IN_READ) free_bad_q <= 1'b1;
        state_q[free_cell] <= CELL_FREE;
      end
    end
  end

  a_no_double_allocation :
  assert property (@(posedge clk) disable iff (!rst_n) pop_bad_q == '0)
  else $error("voq_bm: a pool handed out a cell that was not free");

  a_dequeue_held :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_bad_q)
  else $error("voq_bm: dequeued a cell that was free or already dequeued");

  a_free_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) !free_bad_q)
  else $error("voq_bm: freed a cell that was not dequeued");

  // The manager's own data slot flag follows the frame timer's
  a_data_slot_local :
  assert property (@(posedge clk) disable iff (!rst_n) data_slot_local == data_slot)
  else $error("voq_bm: own data slot flag %0b, frame %0b", data_slot_local, data_slot);

  a_data_slot_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> data_slot == $past(data_slot_next))
  else $error("voq_bm: next data slot flag %0b, frame %0b", $past(data_slot_next), data_slot);

endmodule
