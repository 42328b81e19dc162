// VOQ cell buffer column

module ats_fi_voq_bm_column #(
    parameter int VOQ_CELLS = 1024,
    parameter int BANKS = 8,
    parameter int WRITE_QUEUE_DEPTH = 2,
    parameter int PTR_WIDTH = $clog2(VOQ_CELLS)
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic [ats_pkg::NUM_HOST_PORTS-1:0]                           write_valid,
    input  logic [ats_pkg::NUM_HOST_PORTS-1:0][           PTR_WIDTH-1:0] write_cell,
    input  logic [ats_pkg::NUM_HOST_PORTS-1:0][ats_pkg::CHUNK_WIDTH-1:0] write_data,
    output logic [ats_pkg::NUM_HOST_PORTS-1:0]                           write_ready,
    input  logic                                                         read_valid,
    input  logic [              PTR_WIDTH-1:0]                           read_cell,
    output logic [   ats_pkg::CHUNK_WIDTH-1:0]                           read_data
);

  import ats_pkg::*;

  localparam int LANES = NUM_HOST_PORTS;
  localparam int LANE_BITS = $clog2(LANES);
  localparam int BANK_BITS = $clog2(BANKS);
  localparam int ROWS = VOQ_CELLS / BANKS;
  localparam int ROW_WIDTH = PTR_WIDTH - BANK_BITS;
  localparam int SLOT_WIDTH = (WRITE_QUEUE_DEPTH > 1) ? $clog2(WRITE_QUEUE_DEPTH) : 1;
  localparam int COUNT_WIDTH = $clog2(WRITE_QUEUE_DEPTH + 1);
  localparam logic [COUNT_WIDTH-1:0] FULL = COUNT_WIDTH'(WRITE_QUEUE_DEPTH);
  localparam logic [SLOT_WIDTH-1:0] LAST_SLOT = SLOT_WIDTH'(WRITE_QUEUE_DEPTH - 1);

  if (BANKS < LANES || (BANKS % LANES) != 0 || (1 << BANK_BITS) != BANKS) begin : gen_bank_check
    $error("ats_fi_voq_bm_column needs BANKS a power of two and a multiple of the host ports");
  end

  // Queue each port's blocked writes
  logic [PTR_WIDTH-1:0] queue_cell_q[LANES][WRITE_QUEUE_DEPTH];
  logic [CHUNK_WIDTH-1:0] queue_data_q[LANES][WRITE_QUEUE_DEPTH];
  logic [SLOT_WIDTH-1:0] queue_head_q[LANES];
  logic [SLOT_WIDTH-1:0] queue_tail_q[LANES];
  logic [COUNT_WIDTH-1:0] queue_count_q[LANES];

  logic [BANK_BITS-1:0] read_bank;
  logic [ROW_WIDTH-1:0] read_row;

  logic [LANES-1:0] candidate_valid;
  logic [PTR_WIDTH-1:0] candidate_cell[LANES];
  logic [CHUNK_WIDTH-1:0] candidate_data[LANES];
  logic [LANES-1:0] issue;
  logic [LANES-1:0] push;
  logic [LANES-1:0] pop;

  assign read_bank = read_cell[BANK_BITS-1:0];
  assign read_row  = read_cell[PTR_WIDTH-1:BANK_BITS];

  // Pick each port's candidate, the queue head first so a port's writes stay in order
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    logic queued;
    logic head_blocked;

    assign queued = (queue_count_q[lane] != '0);
    assign candidate_valid[lane] = queued || write_valid[lane];
    assign candidate_cell[lane] = queued ? queue_cell_q[lane][queue_head_q[lane]] : write_cell[lane];
    assign candidate_data[lane] = queued ? queue_data_q[lane][queue_head_q[lane]] : write_data[lane];

    // The read owns its bank, and banks of different ports never meet
    assign issue[lane] = candidate_valid[lane] &&
        !(read_valid && candidate_cell[lane][BANK_BITS-1:0] == read_bank);
    assign pop[lane] = queued && issue[lane];
    assign push[lane] = write_valid[lane] && (queued || !issue[lane]);

    // Room for one more, counting a head that leaves this cycle
    assign head_blocked = read_valid &&
        queue_cell_q[lane][queue_head_q[lane]][BANK_BITS-1:0] == read_bank;
    assign write_ready[lane] = (queue_count_q[lane] != FULL) || !head_blocked;

    // Move the queue pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_head_q[lane]  <= '0;
        queue_tail_q[lane]  <= '0;
        queue_count_q[lane] <= '0;
      end else begin
        if (pop[lane]) begin
          queue_head_q[lane] <= (queue_head_q[lane] == LAST_SLOT) ? '0 : queue_head_q[lane] + 1'b1;
        end
        if (push[lane]) begin
          queue_tail_q[lane] <= (queue_tail_q[lane] == LAST_SLOT) ? '0 : queue_tail_q[lane] + 1'b1;
        end
        if (push[lane] != pop[lane]) begin
          queue_count_q[lane] <= push[lane] ? queue_count_q[lane] + 1'b1 : queue_count_q[lane] - 1'b1;
        end
      end
    end

    // Store queued writes
    always_ff @(posedge clk) begin
      if (push[lane]) begin
        queue_cell_q[lane][queue_tail_q[lane]] <= write_cell[lane];
        queue_data_q[lane][queue_tail_q[lane]] <= write_data[lane];
      end
    end
  end

  // Bank RAMs, each written only by the port that owns it
  logic [CHUNK_WIDTH-1:0] bank_rdata[BANKS];
  logic [BANKS-1:0] bank_read;
  logic [BANKS-1:0] bank_write;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    localparam int OWNER = bank % LANES;
    logic [ROW_WIDTH-1:0] bank_addr;

    assign bank_read[bank] = read_valid && (read_bank == BANK_BITS'(bank));
    assign bank_write[bank] = issue[OWNER] &&
        (candidate_cell[OWNER][BANK_BITS-1:0] == BANK_BITS'(bank));
    assign bank_addr = bank_read[bank] ? read_row : candidate_cell[OWNER][PTR_WIDTH-1:BANK_BITS];

    ats_ram_1rw #(
        .DATA_WIDTH(CHUNK_WIDTH),
        .DEPTH     (ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (bank_read[bank] || bank_write[bank]),
        .we   (bank_write[bank]),
        .addr (bank_addr),
        .wdata(candidate_data[OWNER]),
        .rdata(bank_rdata[bank])
    );
  end

  // Forward a write still queued for the cell being read, newest first
  logic forward_hit;
  logic [CHUNK_WIDTH-1:0] forward_data;
  logic [LANE_BITS-1:0] read_lane;

  assign read_lane = read_cell[LANE_BITS-1:0];

  always_comb begin
    logic [SLOT_WIDTH-1:0] slot;
    forward_hit = 1'b0;
    forward_data = '0;
    slot = queue_head_q[read_lane];
    for (int age = 0; age < WRITE_QUEUE_DEPTH; age++) begin
      if (COUNT_WIDTH'(age) < queue_count_q[read_lane] &&
          queue_cell_q[read_lane][slot] == read_cell) begin
        forward_hit  = 1'b1;
        forward_data = queue_data_q[read_lane][slot];
      end
      slot = (slot == LAST_SLOT) ? '0 : slot + 1'b1;
    end
  end

  // Capture the read, held until the next read of this column
  logic forward_hit_q;
  logic [CHUNK_WIDTH-1:0] forward_data_q;
  logic [BANK_BITS-1:0] read_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_hit_q <= 1'b0;
      read_bank_q   <= '0;
    end else if (read_valid) begin
      forward_hit_q <= forward_hit;
      read_bank_q   <= read_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) forward_data_q <= forward_data;
  end

  assign read_data = forward_hit_q ? forward_data_q : bank_rdata[read_bank_q];

endmodule
