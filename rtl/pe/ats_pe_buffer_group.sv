// PE buffer row group

module ats_pe_buffer_group
  import ats_pkg::*;
#(
    parameter int LANES = 1,
    parameter int PORT_WIDTH = 2,
    parameter int GROUP_INDEX_WIDTH = 2,
    parameter int ROWS = 64,
    parameter int ROW_WIDTH = $clog2(ROWS),
    parameter int PTR_WIDTH = GROUP_INDEX_WIDTH + ROW_WIDTH,
    parameter int REFCOUNT_WIDTH = PE_COPIES_WIDTH
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    // access start, slice 0 runs next cycle
    input  logic                                                         start_valid,
    input  logic                                                         start_write,
    // a start may come this cycle, raised before the write choice
    input  logic                                                         start_load,
    input  logic [        ROW_WIDTH-1:0]                                 start_row,
    input  logic [       PORT_WIDTH-1:0]                                 start_port,
    // copies a read belongs to, and whether its row holds a multicast cell
    input  logic [   REFCOUNT_WIDTH-1:0]                                 start_copies,
    input  logic                                                         start_mcast,
    // write beats per slice and lane
    input  logic [   BEATS_PER_CELL-1:0][     LANES-1:0][BEAT_WIDTH-1:0] lane_group_beat,
    // row of a cell that failed its CRC, released after its write
    input  logic                                                         release_valid,
    input  logic [        ROW_WIDTH-1:0]                                 release_row,
    // link writes from the queues that land in this group, the flags twice:
    // once for the row writes and once for the forwards
    input  logic [            LANES-1:0]                                 queue_link_write,
    input  logic [            LANES-1:0]                                 queue_link_forward,
    input  logic [            LANES-1:0][ ROW_WIDTH-1:0]                 queue_link_row,
    input  logic [            LANES-1:0][ PTR_WIDTH-1:0]                 queue_link_next,
    // slice read data, one cycle after each slice access
    output logic [   BEATS_PER_CELL-1:0][BEAT_WIDTH-1:0]                 group_slice_rdata,
    // slice 0 results of a read
    output logic                                                         group_read_valid,
    output logic [        PTR_WIDTH-1:0]                                 group_read_next,
    output logic                                                         group_free_valid,
    output logic                                                         group_free_mcast,
    output logic [        ROW_WIDTH-1:0]                                 group_free_row,
    // next pointer of any row, for freeing a segment that no output takes
    input  logic [        ROW_WIDTH-1:0]                                 walk_row,
    output logic [        PTR_WIDTH-1:0]                                 walk_next
);

  // Access pipeline, stage b drives slice b
  logic [BEATS_PER_CELL-1:0] stage_valid_q;
  logic [BEATS_PER_CELL-1:0] stage_write_q;
  logic [ROW_WIDTH-1:0] stage_row_q[BEATS_PER_CELL];
  logic [PORT_WIDTH-1:0] stage_port_q[BEATS_PER_CELL];
  logic [REFCOUNT_WIDTH-1:0] stage_last_q;
  logic last_read;
  logic free_valid_q;
  logic free_mcast_q;
  logic [ROW_WIDTH-1:0] free_row_q;
  logic stage_mcast_q;

  // Per-row reference counts and next pointers
  logic [REFCOUNT_WIDTH-1:0] refcount_q[ROWS];
  logic [PTR_WIDTH-1:0] link_q[ROWS];

  logic [REFCOUNT_WIDTH-1:0] refcount_now;
  logic read_start;
  logic write_start;

  // Shift the access pipeline. A write start comes late from the lane
  // choice, so the flags shift and the read's copies load every cycle,
  // leaving the start off their enables. Only a read start looks at them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_write_q <= '0;
      for (int beat = 0; beat < BEATS_PER_CELL; beat++) begin
        stage_row_q[beat]  <= '0;
        stage_port_q[beat] <= '0;
      end
      stage_last_q  <= '0;
      stage_mcast_q <= 1'b0;
    end else begin
      stage_valid_q <= {stage_valid_q[BEATS_PER_CELL-2:0], start_valid};
      stage_write_q <= {stage_write_q[BEATS_PER_CELL-2:0], start_write};
      if (start_load) begin
        stage_row_q[0]  <= start_row;
        stage_port_q[0] <= start_port;
      end
      stage_last_q  <= start_copies - 1'b1;
      stage_mcast_q <= start_mcast;
      for (int beat = 1; beat < BEATS_PER_CELL; beat++) begin
        if (stage_valid_q[beat-1]) begin
          stage_row_q[beat]  <= stage_row_q[beat-1];
          stage_port_q[beat] <= stage_port_q[beat-1];
        end
      end
    end
  end

  // Slice RAMs
  for (genvar beat = 0; beat < BEATS_PER_CELL; beat++) begin : gen_slice
    logic [BEAT_WIDTH-1:0] wdata;

    // A write slice only ever sees the lanes, so the port index is a lane
    always_comb begin
      wdata = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (int'(stage_port_q[beat]) == lane) wdata = lane_group_beat[beat][lane];
      end
    end

    ats_ram_1rw #(
        .DATA_WIDTH(BEAT_WIDTH),
        .DEPTH     (ROWS)
    ) u_slice (
        .clk  (clk),
        .en   (stage_valid_q[beat]),
        .we   (stage_write_q[beat]),
        .addr (stage_row_q[beat]),
        .wdata(wdata),
        .rdata(group_slice_rdata[beat])
    );
  end

  // Slice 0 of a read takes the next pointer and one reference. A row
  // counts the copies that have read it, because a multicast row is
  // written before its number of copies is known. The read of the last
  // copy frees the row, so the references left are the copies less the
  // count.
  assign read_start = stage_valid_q[0] && !stage_write_q[0];
  assign write_start = stage_valid_q[0] && stage_write_q[0];
  assign refcount_now = refcount_q[stage_row_q[0]];

  assign group_read_valid = read_start;
  assign last_read = (refcount_now == stage_last_q);

  // Hand the freed row to the free ring a cycle later, because the count
  // read and the ring write would not fit in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_mcast_q <= 1'b0;
      free_row_q   <= '0;
    end else begin
      if ((read_start && last_read) || free_valid_q) free_valid_q <= read_start && last_read;
      if (read_start && last_read) begin
        free_mcast_q <= stage_mcast_q;
        free_row_q   <= stage_row_q[0];
      end
    end
  end

  assign group_free_valid = free_valid_q;
  assign group_free_mcast = free_mcast_q;
  assign group_free_row   = free_row_q;

  // Reads done per row, cleared by the write that takes the row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int row = 0; row < ROWS; row++) refcount_q[row] <= '0;
    end else begin
      if (write_start) refcount_q[stage_row_q[0]] <= '0;
      if (read_start) refcount_q[stage_row_q[0]] <= last_read ? '0 : refcount_now + 1'b1;
      if (release_valid) refcount_q[release_row] <= '0;
    end
  end

  // Next pointers, one write port per lane; lanes never name the same row
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (queue_link_write[lane]) link_q[queue_link_row[lane]] <= queue_link_next[lane];
    end
  end

  // Forward the writes that land this cycle to the reads of a row
  always_comb begin
    group_read_next = link_q[stage_row_q[0]];
    walk_next = link_q[walk_row];
    for (int lane = 0; lane < LANES; lane++) begin
      if (queue_link_forward[lane]) begin
        if (queue_link_row[lane] == stage_row_q[0]) group_read_next = queue_link_next[lane];
        if (queue_link_row[lane] == walk_row) walk_next = queue_link_next[lane];
      end
    end
  end

endmodule
