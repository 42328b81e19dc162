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
    output logic [   ats_pkg::CHUNK_WIDTH-1:0]                           read_data,
    input  logic                                                         void_valid,
    input  logic [              PTR_WIDTH-1:0]                           void_cell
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

  if ((1 << BANK_BITS) != BANKS || BANKS < 2) begin : gen_bank_check
    $error("ats_fi_voq_bm_column needs BANKS a power of two");
  end

  // Queue each port's blocked writes
  logic [PTR_WIDTH-1:0] queue_cell_q[LANES][WRITE_QUEUE_DEPTH];
  logic [CHUNK_WIDTH-1:0] queue_data_q[LANES][WRITE_QUEUE_DEPTH];
  logic [WRITE_QUEUE_DEPTH-1:0] queue_live_q[LANES];
  logic [SLOT_WIDTH-1:0] queue_head_q[LANES];
  logic [SLOT_WIDTH-1:0] queue_tail_q[LANES];
  logic [COUNT_WIDTH-1:0] queue_count_q[LANES];

  logic [BANK_BITS-1:0] read_bank;
  logic [ROW_WIDTH-1:0] read_row;

  assign read_bank = read_cell[BANK_BITS-1:0];
  assign read_row  = read_cell[PTR_WIDTH-1:BANK_BITS];

  // Rotate the port priority every cycle
  logic [LANE_BITS-1:0] turn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else begin
      turn_q <= turn_q + 1'b1;
    end
  end

  // Each port offers its queue head, or the new write when nothing waits. A
  // head voided by a free leaves without a bank.
  logic [LANES-1:0] queued;
  logic [LANES-1:0] head_live;
  logic [PTR_WIDTH-1:0] head_cell[LANES];
  logic [BANK_BITS-1:0] head_bank[LANES];
  logic [BANK_BITS-1:0] write_bank[LANES];
  logic [LANES-1:0] head_free;
  logic [LANES-1:0] write_free;
  logic [PTR_WIDTH-1:0] candidate_cell[LANES];
  logic [CHUNK_WIDTH-1:0] candidate_data[LANES];
  logic [BANK_BITS-1:0] candidate_bank[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_candidate
    assign queued[lane] = (queue_count_q[lane] != '0);
    assign head_live[lane] = queue_live_q[lane][queue_head_q[lane]];
    assign head_cell[lane] = queue_cell_q[lane][queue_head_q[lane]];
    assign head_bank[lane] = head_cell[lane][BANK_BITS-1:0];
    assign write_bank[lane] = write_cell[lane][BANK_BITS-1:0];
    assign head_free[lane] = queued[lane] && head_live[lane] &&
        !(read_valid && head_bank[lane] == read_bank);
    assign write_free[lane] = !queued[lane] && write_valid[lane] &&
        !(read_valid && write_bank[lane] == read_bank);
    assign candidate_cell[lane] = queued[lane] ? head_cell[lane] : write_cell[lane];
    assign candidate_data[lane] = queued[lane] ? queue_data_q[lane][queue_head_q[lane]] :
        write_data[lane];
    assign candidate_bank[lane] = candidate_cell[lane][BANK_BITS-1:0];
  end

  // Give each bank to one port: the read first, then queued heads before new
  // writes, then the rotating order. The heads are arbitrated from registered
  // state and the read alone, so a port's ready has no path from another
  // port's write.
  function automatic logic ahead(logic [LANE_BITS-1:0] first, logic [LANE_BITS-1:0] second,
                                 logic [LANE_BITS-1:0] turn);
    logic [LANE_BITS-1:0] rank_first;
    logic [LANE_BITS-1:0] rank_second;
    rank_first  = first - turn;
    rank_second = second - turn;
    return rank_first < rank_second;
  endfunction

  logic [LANES-1:0] head_issue;
  logic [LANES-1:0] write_issue;
  logic [LANES-1:0] issue;
  logic [LANES-1:0] pop;
  logic [LANES-1:0] push;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      head_issue[lane] = head_free[lane];
      for (int other = 0; other < LANES; other++) begin
        if (other != lane && head_free[other] && head_bank[other] == head_bank[lane] &&
            ahead(LANE_BITS'(other), LANE_BITS'(lane), turn_q)) begin
          head_issue[lane] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      write_issue[lane] = write_free[lane];
      for (int other = 0; other < LANES; other++) begin
        if (other != lane) begin
          if (head_free[other] && head_bank[other] == write_bank[lane]) write_issue[lane] = 1'b0;
          if (write_free[other] && write_bank[other] == write_bank[lane] &&
              ahead(LANE_BITS'(other), LANE_BITS'(lane), turn_q)) begin
            write_issue[lane] = 1'b0;
          end
        end
      end
    end
  end

  assign issue = head_issue | write_issue;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    assign pop[lane] = queued[lane] && (issue[lane] || !head_live[lane]);
    assign push[lane] = write_valid[lane] && (queued[lane] || !issue[lane]);

    // Room for one more, counting a head that leaves this cycle
    assign write_ready[lane] = (queue_count_q[lane] != FULL) || head_issue[lane] ||
        !head_live[lane];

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

    // Void every queued write to a freed cell. Its data is dead, and a write
    // that landed after the cell's next owner wrote it would corrupt the
    // new cell.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_live_q[lane] <= '0;
      end else begin
        for (int slot = 0; slot < WRITE_QUEUE_DEPTH; slot++) begin
          if (push[lane] && queue_tail_q[lane] == SLOT_WIDTH'(slot)) begin
            queue_live_q[lane][slot] <= 1'b1;
          end else if (void_valid && queue_cell_q[lane][slot] == void_cell) begin
            queue_live_q[lane][slot] <= 1'b0;
          end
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

  // Bank RAMs
  logic [CHUNK_WIDTH-1:0] bank_rdata[BANKS];
  logic [BANKS-1:0] bank_read;
  logic [BANKS-1:0] bank_write;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic [ROW_WIDTH-1:0] bank_addr;
    logic [ROW_WIDTH-1:0] write_row;
    logic [CHUNK_WIDTH-1:0] bank_wdata;

    assign bank_read[bank] = read_valid && (read_bank == BANK_BITS'(bank));

    // Select the one port that won the bank
    always_comb begin
      bank_write[bank] = 1'b0;
      write_row = '0;
      bank_wdata = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (issue[lane] && candidate_bank[lane] == BANK_BITS'(bank)) begin
          bank_write[bank] = 1'b1;
          write_row = write_row | candidate_cell[lane][PTR_WIDTH-1:BANK_BITS];
          bank_wdata = bank_wdata | candidate_data[lane];
        end
      end
    end

    assign bank_addr = bank_read[bank] ? read_row : write_row;

    ats_ram_1rw #(
        .DATA_WIDTH(CHUNK_WIDTH),
        .DEPTH     (ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (bank_read[bank] || bank_write[bank]),
        .we   (bank_write[bank]),
        .addr (bank_addr),
        .wdata(bank_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  // Forward a write still queued for the cell being read. Only the port that
  // holds the cell can have one, and within it the newest wins.
  logic forward_hit;
  logic [CHUNK_WIDTH-1:0] forward_data;

  always_comb begin
    forward_hit  = 1'b0;
    forward_data = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [SLOT_WIDTH-1:0] slot;
      slot = queue_head_q[lane];
      for (int age = 0; age < WRITE_QUEUE_DEPTH; age++) begin
        if (COUNT_WIDTH'(age) < queue_count_q[lane] && queue_live_q[lane][slot] &&
            queue_cell_q[lane][slot] == read_cell) begin
          forward_hit  = 1'b1;
          forward_data = queue_data_q[lane][slot];
        end
        slot = (slot == LAST_SLOT) ? '0 : slot + 1'b1;
      end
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
