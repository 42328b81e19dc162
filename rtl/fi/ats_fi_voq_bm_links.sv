// VOQ next-cell links

module ats_fi_voq_bm_links #(
    parameter int VOQ_CELLS  = 1024,
    parameter int BANK_CELLS = 2048,
    parameter int PTR_WIDTH  = $clog2(VOQ_CELLS)
) (
    input logic clk,
    input logic rst_n,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] link_valid,
    input ats_pkg::packer_bm_link_t [ats_pkg::NUM_HOST_PORTS-1:0] link,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::NUM_HOST_PORTS-1:0] link_ready,
    input logic read_valid,
    input logic [PTR_WIDTH-1:0] read_cell,
    output logic [PTR_WIDTH-1:0] read_next
);

  import ats_pkg::*;

  localparam int LANES = NUM_HOST_PORTS;
  localparam int LANE_BITS = $clog2(LANES);
  localparam int LANE_CELLS = VOQ_CELLS / LANES;
  localparam int INDEX_WIDTH = PTR_WIDTH - LANE_BITS;

  // Hold each port's links in one slot per lane, and write lane L from port
  // L - turn, so every lane takes one link per cycle and any port may link a
  // cell of any lane. A link waits at most four cycles and is written a
  // cycle later. The first read of it is asked for at least five cycles
  // after the port gave it, because its segment is spliced only after the
  // link has left the port, and the splice takes four cycles to reach the
  // dequeue and one more to ask.
  logic [LANE_BITS-1:0] link_turn_q;
  logic [LANES-1:0][LANES-1:0] slot_valid;
  logic [INDEX_WIDTH-1:0] slot_index[LANES][LANES];
  logic [PTR_WIDTH-1:0] slot_next[LANES][LANES];
  logic [LANES-1:0] lane_write;
  logic [INDEX_WIDTH-1:0] lane_write_index[LANES];
  logic [PTR_WIDTH-1:0] lane_write_next[LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_turn_q <= '0;
    end else begin
      link_turn_q <= link_turn_q + 1'b1;
    end
  end

  for (genvar port = 0; port < LANES; port++) begin : gen_link_slot
    logic [LANE_BITS-1:0] own_lane;
    logic [LANE_BITS-1:0] link_lane;

    assign own_lane  = LANE_BITS'(port) + link_turn_q;
    assign link_lane = link[port].cell_ptr[LANE_BITS-1:0];

    for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
      logic fill;
      logic valid_q;
      logic [INDEX_WIDTH-1:0] index_q;
      logic [PTR_WIDTH-1:0] next_q;

      assign fill = link_valid[port] && link_lane == LANE_BITS'(lane);
      assign link_ready[port][lane] = !valid_q || own_lane == LANE_BITS'(lane);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else if (fill) begin
          valid_q <= 1'b1;
        end else if (own_lane == LANE_BITS'(lane)) begin
          valid_q <= 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (fill) begin
          index_q <= link[port].cell_ptr[PTR_WIDTH-1:LANE_BITS];
          next_q  <= link[port].next_ptr[PTR_WIDTH-1:0];
        end
      end

      assign slot_valid[port][lane] = valid_q;
      assign slot_index[port][lane] = index_q;
      assign slot_next[port][lane]  = next_q;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [LANE_BITS-1:0] writer;
      writer = LANE_BITS'(lane) - link_turn_q;
      lane_write[lane] = slot_valid[writer][lane];
      lane_write_index[lane] = slot_index[writer][lane];
      lane_write_next[lane] = slot_next[writer][lane];
    end
  end

  // Read the lane of the cell. The table registers the request, so the
  // next cell leaves two cycles after it.
  logic [LANE_BITS-1:0] read_lane;
  logic [INDEX_WIDTH-1:0] read_index;
  logic read_pending_q;
  logic [LANE_BITS-1:0] read_lane_q;
  logic [LANE_BITS-1:0] data_lane_q;
  logic [PTR_WIDTH-1:0] next_rdata[LANES];

  assign read_lane  = read_cell[LANE_BITS-1:0];
  assign read_index = read_cell[PTR_WIDTH-1:LANE_BITS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) read_lane_q <= read_lane;
    if (read_pending_q) data_lane_q <= read_lane_q;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_next
    ats_fi_voq_bm_table #(
        .DATA_WIDTH(PTR_WIDTH),
        .DEPTH     (LANE_CELLS),
        .BANK_DEPTH(BANK_CELLS)
    ) u_next_table (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (lane_write[lane]),
        .wr_addr(lane_write_index[lane]),
        .wr_data(lane_write_next[lane]),
        .rd_en  (read_valid && read_lane == LANE_BITS'(lane)),
        .rd_addr(read_index),
        .rd_data(next_rdata[lane])
    );
  end

  assign read_next = next_rdata[data_lane_q];

endmodule
