// VOQ next-cell link checker

module ats_fi_voq_bm_links_chk #(
    parameter int VOQ_CELLS = 1024,
    parameter int PTR_WIDTH = $clog2(VOQ_CELLS),
    parameter int INDEX_WIDTH = PTR_WIDTH - 2
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                                                            read_valid,
    input logic [                PTR_WIDTH-1:0]                            read_cell,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0]                              lane_write,
    input logic [              INDEX_WIDTH-1:0]                            lane_index[ats_pkg::NUM_HOST_PORTS],
    input logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::NUM_HOST_PORTS-1:0] slot_valid,
    input logic [              INDEX_WIDTH-1:0]                            slot_index[ats_pkg::NUM_HOST_PORTS][ats_pkg::NUM_HOST_PORTS]
);

  import ats_pkg::*;

  localparam int LANE_BITS = $clog2(NUM_HOST_PORTS);

  logic [LANE_BITS-1:0] read_lane;
  logic [INDEX_WIDTH-1:0] read_index;

  assign read_lane  = read_cell[LANE_BITS-1:0];
  assign read_index = read_cell[PTR_WIDTH-1:LANE_BITS];

  // A read, asked for in the cycle before the table reads, finds its link
  // in the table: not asked to be written in the same cycle, and no longer
  // waiting in a port's slot
  for (genvar lane = 0; lane < NUM_HOST_PORTS; lane++) begin : gen_lane
    a_no_relink :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid && lane_write[lane] && read_lane == LANE_BITS'(lane)
        |-> lane_index[lane] != read_index)
    else $error("voq_bm links: lane %0d writes the link of cell %0d as it is read", lane, read_cell);

    for (genvar port = 0; port < NUM_HOST_PORTS; port++) begin : gen_port
      a_link_landed :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_valid && slot_valid[port][lane] && read_lane == LANE_BITS'(lane)
          |-> slot_index[port][lane] != read_index)
      else $error("voq_bm links: port %0d still holds the link of cell %0d as it is read", port,
                  read_cell);
    end
  end

  // Measure how soon a link is read after the table takes it, and count the
  // reads one cycle after, the closest the pipeline allows. A link asked for
  // in cycle t lands in cycle t + 1, and a read asked for in cycle t reads
  // in cycle t + 1.
  longint cycle;
  longint landed[VOQ_CELLS];
  longint closest_gap;
  longint read_gap;
  int close_reads;
  logic close_read;

  assign read_gap = cycle - landed[read_cell];
  assign close_read = read_valid && read_gap == 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      closest_gap <= 1000000;
      close_reads <= 0;
    end else begin
      cycle <= cycle + 1;
      for (int lane = 0; lane < NUM_HOST_PORTS; lane++) begin
        if (lane_write[lane]) landed[{lane_index[lane], LANE_BITS'(lane)}] <= cycle + 1;
      end
      if (read_valid && read_gap < closest_gap) closest_gap <= read_gap;
      if (close_read) close_reads <= close_reads + 1;
    end
  end

  c_close_read :
  cover property (@(posedge clk) disable iff (!rst_n) close_read);

endmodule
