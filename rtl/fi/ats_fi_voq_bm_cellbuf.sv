// VOQ cell buffer with plane reads

module ats_fi_voq_bm_cellbuf #(
    parameter int VOQ_CELLS = 1024,
    parameter int NUM_PLANES = 8,
    parameter int BANKS = 8,
    parameter int WRITE_QUEUE_DEPTH = 2,
    parameter int PTR_WIDTH = $clog2(VOQ_CELLS)
) (
    input logic clk,
    input logic rst_n,
    input logic data_slot,
    input logic data_slot_next,
    input ats_pkg::packer_bm_write_t [ats_pkg::NUM_HOST_PORTS-1:0] write,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::CELL_COLUMNS-1:0] write_ready,
    input logic [NUM_PLANES-1:0] read_valid,
    input ats_pkg::cell_read_t [NUM_PLANES-1:0] read,
    output logic [NUM_PLANES-1:0] beat_valid,
    output ats_pkg::cell_beat_t [NUM_PLANES-1:0] beat,
    input logic free_valid,
    input logic [PTR_WIDTH-1:0] free_cell
);

  import ats_pkg::*;

  localparam int LANES = NUM_HOST_PORTS;
  localparam int PAIRS = CELL_COLUMNS / 2;

  if (NUM_PLANES > BEATS_PER_CELL) begin : gen_plane_check
    $error("ats_fi_voq_bm_cellbuf supports at most eight planes");
  end

  // Step each plane's read by one beat per data slot
  logic [NUM_PLANES-1:0] active_q;
  logic [PTR_WIDTH-1:0] cell_q[NUM_PLANES];
  logic [BEAT_INDEX_WIDTH-1:0] beat_q[NUM_PLANES];
  logic [NUM_PLANES-1:0][PAIRS-1:0] pair_select_q;

  logic [NUM_PLANES-1:0][PAIRS-1:0] pair_select_ahead;
  logic [NUM_PLANES-1:0][PAIRS-1:0] pair_select_next;
  logic [PTR_WIDTH-1:0] cell_next[NUM_PLANES];

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : gen_plane_state
    logic start;
    logic advance;
    logic active_next;
    logic [BEAT_INDEX_WIDTH-1:0] beat_next;

    assign start   = data_slot && read_valid[plane];
    assign advance = data_slot && active_q[plane];

    // Keep the pair being read as a one-hot copy of the beat, because a
    // decoded beat put the column forward compare past the clock
    assign pair_select_ahead[plane] = advance ? pair_select_q[plane] << 1 : pair_select_q[plane];
    assign pair_select_next[plane] = start ? PAIRS'(1) : pair_select_ahead[plane];
    assign cell_next[plane] = start ? read[plane].cell_ptr[PTR_WIDTH-1:0] : cell_q[plane];

    always_comb begin
      active_next = active_q[plane];
      beat_next = beat_q[plane];
      if (start) begin
        active_next = 1'b1;
        beat_next = '0;
      end else if (advance) begin
        active_next = (beat_q[plane] != BEAT_INDEX_WIDTH'(BEATS_PER_CELL - 1));
        beat_next = beat_q[plane] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[plane]      <= 1'b0;
        beat_q[plane]        <= '0;
        pair_select_q[plane] <= '0;
      end else begin
        active_q[plane]      <= active_next;
        beat_q[plane]        <= beat_next;
        pair_select_q[plane] <= pair_select_next[plane];
      end
    end

    always_ff @(posedge clk) begin
      if (start) cell_q[plane] <= read[plane].cell_ptr[PTR_WIDTH-1:0];
    end
  end

  // Hand each column pair the read of the next cycle, taken from the next
  // plane state. Column pair j is read by the plane at beat j, at most one by
  // the phase rule, and only in data slots. The phase rule also keeps a start
  // off a plane that is inside a cell, so the reads of pairs 1 to 7 are
  // formed without the starts, which come late from the spray.
  logic [PAIRS-1:0] pair_read;
  logic [PTR_WIDTH-1:0] pair_cell[PAIRS];

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_read[pair] = 1'b0;
      pair_cell[pair] = '0;
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (pair == 0 && pair_select_next[plane][0]) begin
          pair_read[pair] = data_slot_next;
          pair_cell[pair] = pair_cell[pair] | cell_next[plane];
        end
        if (pair != 0 && pair_select_ahead[plane][pair]) begin
          pair_read[pair] = data_slot_next;
          pair_cell[pair] = pair_cell[pair] | cell_q[plane];
        end
      end
    end
  end

  // Take each freed cell to the columns a cycle later, which is before any
  // port can have taken it again
  logic void_valid_q;
  logic [PTR_WIDTH-1:0] void_cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      void_valid_q <= 1'b0;
    end else begin
      void_valid_q <= free_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (free_valid) void_cell_q <= free_cell;
  end

  // Build the columns
  logic [CHUNK_WIDTH-1:0] column_data[CELL_COLUMNS];

  for (genvar column = 0; column < CELL_COLUMNS; column++) begin : gen_column
    logic [LANES-1:0] lane_valid;
    logic [LANES-1:0][PTR_WIDTH-1:0] lane_cell;
    logic [LANES-1:0][CHUNK_WIDTH-1:0] lane_data;
    logic [LANES-1:0] lane_ready;

    for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
      assign lane_valid[lane] = write[lane].valid[column];
      assign lane_cell[lane] = write[lane].cell_ptr[column][PTR_WIDTH-1:0];
      assign lane_data[lane] = write[lane].data[column];
      assign write_ready[lane][column] = lane_ready[lane];
    end

    ats_fi_voq_bm_column #(
        .VOQ_CELLS        (VOQ_CELLS),
        .BANKS            (BANKS),
        .WRITE_QUEUE_DEPTH(WRITE_QUEUE_DEPTH)
    ) u_column (
        .clk             (clk),
        .rst_n           (rst_n),
        .write_valid     (lane_valid),
        .write_cell      (lane_cell),
        .write_data      (lane_data),
        .write_ready     (lane_ready),
        .next_read_valid (pair_read[column/2]),
        .next_read_cell  (pair_cell[column/2]),
        .read_data       (column_data[column]),
        .void_valid      (void_valid_q),
        .void_cell       (void_cell_q)
    );
  end

  // Take the beat read in the last data slot from the columns
  logic [NUM_PLANES-1:0] read_done_q;
  logic [BEAT_INDEX_WIDTH-1:0] read_beat_q[NUM_PLANES];
  logic [NUM_PLANES-1:0] out_valid_q;
  logic [BEAT_INDEX_WIDTH-1:0] out_beat_q[NUM_PLANES];
  logic [BEAT_WIDTH-1:0] out_data_q[NUM_PLANES];

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : gen_plane_out
    logic [CHUNK_INDEX_WIDTH-1:0] chunks_q;
    logic [CHUNK_INDEX_WIDTH-1:0] header_chunks;
    logic [BEAT_WIDTH-1:0] pair_data;

    // Take num_chunks straight from the header column, the one field used here
    always_comb begin
      /* verilator lint_off UNUSEDSIGNAL */
      cell_header_t header;
      /* verilator lint_on UNUSEDSIGNAL */
      header = column_data[0];
      header_chunks = header.num_chunks;
    end

    // Keep the chunk count from beat 0, and clear the columns past it, which
    // may hold anything the cell's row held before
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chunks_q <= '0;
      end else if (data_slot && read_done_q[plane] && read_beat_q[plane] == '0) begin
        chunks_q <= header_chunks;
      end
    end

    always_comb begin
      pair_data = '0;
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (read_beat_q[plane] == BEAT_INDEX_WIDTH'(pair)) begin
          if (pair == 0 || CHUNK_INDEX_WIDTH'(2 * pair) <= chunks_q) begin
            pair_data[CHUNK_WIDTH-1:0] = column_data[2*pair];
          end
          if (pair == 0 || CHUNK_INDEX_WIDTH'(2 * pair + 1) <= chunks_q) begin
            pair_data[BEAT_WIDTH-1:CHUNK_WIDTH] = column_data[2*pair+1];
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_done_q[plane] <= 1'b0;
        read_beat_q[plane] <= '0;
        out_valid_q[plane] <= 1'b0;
        out_beat_q[plane]  <= '0;
      end else if (data_slot) begin
        read_done_q[plane] <= active_q[plane];
        read_beat_q[plane] <= beat_q[plane];
        out_valid_q[plane] <= read_done_q[plane];
        out_beat_q[plane]  <= read_beat_q[plane];
      end
    end

    always_ff @(posedge clk) begin
      if (data_slot && read_done_q[plane]) out_data_q[plane] <= pair_data;
    end

    assign beat_valid[plane] = out_valid_q[plane] && data_slot;
    assign beat[plane].sop   = (out_beat_q[plane] == '0);
    assign beat[plane].eop   = (out_beat_q[plane] == BEAT_INDEX_WIDTH'(BEATS_PER_CELL - 1));
    assign beat[plane].data  = out_data_q[plane];
  end

endmodule
