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
    input  logic                                                         next_read_valid,
    input  logic [              PTR_WIDTH-1:0]                           next_read_cell,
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

  // Take the read a cycle ahead
  logic read_valid_q;
  logic [PTR_WIDTH-1:0] read_cell_q;
  logic [BANKS-1:0] bank_read_next;
  logic [BANK_BITS-1:0] read_bank;
  logic [ROW_WIDTH-1:0] read_row;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_read_bank
    assign bank_read_next[bank] = next_read_valid &&
        (next_read_cell[BANK_BITS-1:0] == BANK_BITS'(bank));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= next_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (next_read_valid) read_cell_q <= next_read_cell;
  end

  assign read_bank = read_cell_q[BANK_BITS-1:0];
  assign read_row  = read_cell_q[PTR_WIDTH-1:BANK_BITS];

  // A parked write leaves its bank's stage unless the bank is read, so a
  // bank is open to a new write whenever its parked one is gone or leaving
  logic [BANKS-1:0] stage_valid_q;
  logic [BANKS-1:0] stage_valid_next;
  logic [BANKS-1:0] bank_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open_q <= '1;
    end else begin
      bank_open_q <= ~(stage_valid_next & bank_read_next);
    end
  end

  // Rotate the port priority every cycle
  logic [LANE_BITS-1:0] turn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else begin
      turn_q <= turn_q + 1'b1;
    end
  end

  // Every write enters its port's queue, and each port offers its queue head,
  // so the bank arbitration starts from flops. A head voided by a free leaves
  // without a bank.
  logic [LANES-1:0] queued;
  logic [LANES-1:0] head_live;
  logic [PTR_WIDTH-1:0] head_cell[LANES];
  logic [CHUNK_WIDTH-1:0] head_data[LANES];
  logic [BANK_BITS-1:0] head_bank[LANES];
  logic [LANES-1:0] head_free;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_head
    assign queued[lane] = (queue_count_q[lane] != '0);
    assign head_live[lane] = queue_live_q[lane][queue_head_q[lane]];
    assign head_cell[lane] = queue_cell_q[lane][queue_head_q[lane]];
    assign head_data[lane] = queue_data_q[lane][queue_head_q[lane]];
    assign head_bank[lane] = head_cell[lane][BANK_BITS-1:0];
    assign head_free[lane] = queued[lane] && head_live[lane] && bank_open_q[head_bank[lane]];
  end

  // Give each open bank to one head, in an order that rotates every cycle
  function automatic logic ahead(logic [LANE_BITS-1:0] first, logic [LANE_BITS-1:0] second,
                                 logic [LANE_BITS-1:0] turn);
    logic [LANE_BITS-1:0] rank_first;
    logic [LANE_BITS-1:0] rank_second;
    rank_first  = first - turn;
    rank_second = second - turn;
    return rank_first < rank_second;
  endfunction

  logic [LANES-1:0] issue;
  logic [LANES-1:0] pop;
  logic [LANES-1:0] push;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      issue[lane] = head_free[lane];
      for (int other = 0; other < LANES; other++) begin
        if (other != lane && head_free[other] && head_bank[other] == head_bank[lane] &&
            ahead(LANE_BITS'(other), LANE_BITS'(lane), turn_q)) begin
          issue[lane] = 1'b0;
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    assign pop[lane] = queued[lane] && (issue[lane] || !head_live[lane]);
    assign push[lane] = write_valid[lane];

    // Room for one more, counting a head that leaves this cycle
    assign write_ready[lane] = (queue_count_q[lane] != FULL) || issue[lane] || !head_live[lane];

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

  // Park each winning write in its bank's stage, and void a parked write to a
  // freed cell as the queues do
  logic [ROW_WIDTH-1:0] stage_row_q[BANKS];
  logic [CHUNK_WIDTH-1:0] stage_data_q[BANKS];
  logic [BANKS-1:0] stage_load;
  logic [BANKS-1:0] ram_en_q;
  logic [BANKS-1:0] ram_we_q;
  logic [BANKS-1:0] bank_write;
  logic [CHUNK_WIDTH-1:0] bank_rdata[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic [ROW_WIDTH-1:0] load_row;
    logic [CHUNK_WIDTH-1:0] load_data;
    logic [ROW_WIDTH-1:0] stage_row_next;
    logic [ROW_WIDTH-1:0] ram_addr_q;

    // Select the one port that won the bank
    always_comb begin
      stage_load[bank] = 1'b0;
      load_row = '0;
      load_data = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (issue[lane] && head_bank[lane] == BANK_BITS'(bank)) begin
          stage_load[bank] = 1'b1;
          load_row = load_row | head_cell[lane][PTR_WIDTH-1:BANK_BITS];
          load_data = load_data | head_data[lane];
        end
      end
    end

    assign bank_write[bank] = ram_en_q[bank] && ram_we_q[bank];

    always_comb begin
      stage_valid_next[bank] = stage_valid_q[bank];
      if (stage_load[bank]) begin
        stage_valid_next[bank] = 1'b1;
      end else if (bank_write[bank] || (void_valid &&
                                        void_cell[BANK_BITS-1:0] == BANK_BITS'(bank) &&
                                        void_cell[PTR_WIDTH-1:BANK_BITS] == stage_row_q[bank])) begin
        stage_valid_next[bank] = 1'b0;
      end
    end

    assign stage_row_next = stage_load[bank] ? load_row : stage_row_q[bank];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid_q[bank] <= 1'b0;
      end else begin
        stage_valid_q[bank] <= stage_valid_next[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_load[bank]) begin
        stage_row_q[bank]  <= load_row;
        stage_data_q[bank] <= load_data;
      end
    end

    // Register the bank's enable, write enable and row for the next cycle, so
    // that each pin net of the sixteen macros starts at a flop. The write
    // enable is set only for a parked write, which keeps the flops of the two
    // columns of a pair apart: as copies of the read they would be joined,
    // and one flop would drive both columns' macros.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_en_q[bank] <= 1'b0;
        ram_we_q[bank] <= 1'b0;
      end else begin
        ram_en_q[bank] <= bank_read_next[bank] || stage_valid_next[bank];
        ram_we_q[bank] <= !bank_read_next[bank] && stage_valid_next[bank];
      end
    end

    always_ff @(posedge clk) begin
      ram_addr_q <= bank_read_next[bank] ? next_read_cell[PTR_WIDTH-1:BANK_BITS] : stage_row_next;
    end

    ats_ram_1rw #(
        .DATA_WIDTH(CHUNK_WIDTH),
        .DEPTH     (ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en_q[bank]),
        .we   (ram_we_q[bank]),
        .addr (ram_addr_q),
        .wdata(stage_data_q[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // Forward a write still parked or queued for the cell being read. Only the
  // port that holds the cell can have queued one, and the newest wins: a
  // queued write is younger than the parked one of its bank.
  logic forward_hit;
  logic [CHUNK_WIDTH-1:0] forward_data;

  always_comb begin
    forward_hit  = 1'b0;
    forward_data = '0;
    if (stage_valid_q[read_bank] && stage_row_q[read_bank] == read_row) begin
      forward_hit  = 1'b1;
      forward_data = stage_data_q[read_bank];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      logic [SLOT_WIDTH-1:0] slot;
      slot = queue_head_q[lane];
      for (int age = 0; age < WRITE_QUEUE_DEPTH; age++) begin
        if (COUNT_WIDTH'(age) < queue_count_q[lane] && queue_live_q[lane][slot] &&
            queue_cell_q[lane][slot] == read_cell_q) begin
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
    end else if (read_valid_q) begin
      forward_hit_q <= forward_hit;
      read_bank_q   <= read_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) forward_data_q <= forward_data;
  end

  assign read_data = forward_hit_q ? forward_data_q : bank_rdata[read_bank_q];

endmodule
