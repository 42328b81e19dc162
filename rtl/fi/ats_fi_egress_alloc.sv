// Egress buffer allocation

module ats_fi_egress_alloc
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int EGRESS_CELLS = 1024
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Cell write in this cycle
    input  logic                     alloc_valid,
    output logic                     alloc_ok,
    output logic [CELL_ID_WIDTH-1:0] alloc_cell,

    // Reads chosen last cycle, final in this one unless the write needs the bank
    input  logic          [READ_STREAMS-1:0] tent_valid_q,
    input  egress_visit_t [READ_STREAMS-1:0] tent_visit_q,
    output logic          [READ_STREAMS-1:0] grant_valid,

    // Cells freed by reassembly
    input  logic         direct_free_valid,
    output logic         direct_free_ready,
    input  egress_free_t direct_free,

    // Every free, for the counters
    output logic         [READ_STREAMS:0] free_valid,
    output egress_free_t [READ_STREAMS:0] free_cell
);

  localparam int NUM_BANKS = EGRESS_CELLS / BANK_CELLS;
  localparam int COUNT_WIDTH = $clog2(BANK_CELLS + 1);
  localparam int BANK_INDEX_WIDTH = $clog2(NUM_BANKS);

  if (EGRESS_CELLS % BANK_CELLS != 0 || NUM_BANKS < 3 || NUM_BANKS > MAX_BANKS) begin : gen_size_check
    $error("ats_fi_egress_alloc: EGRESS_CELLS must be 3 to 8 banks of 256 cells");
  end

  logic                                        init_q;
  logic [BANK_ROW_WIDTH:0]                     init_row_q;
  logic [   NUM_BANKS-1:0]                     push;
  logic [   NUM_BANKS-1:0][BANK_ROW_WIDTH-1:0] push_row;
  logic [   NUM_BANKS-1:0]                     pop;
  logic [   NUM_BANKS-1:0]                     has_free;
  logic [   NUM_BANKS-1:0][BANK_ROW_WIDTH-1:0] head_row;
  // Free counts and input ready are watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   NUM_BANKS-1:0][   COUNT_WIDTH-1:0] free_count;
  logic [   NUM_BANKS-1:0]                     push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   NUM_BANKS-1:0]                     read_bank;
  logic [   NUM_BANKS-1:0]                     allowed;
  logic [  BANK_WIDTH-1:0]                     pointer_q;
  logic                                        choose_valid;
  logic [  BANK_WIDTH-1:0]                     choose_bank;
  logic [READ_STREAMS-1:0]                     cancel;
  logic [   NUM_BANKS-1:0]                     grant_free_bank;

  // Helpers take whole cell and bank numbers, which are sized for eight banks
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_WIDTH-1:0] bank_of(input logic [CELL_ID_WIDTH-1:0] cell_id);
    return cell_id[CELL_ID_WIDTH-1-:BANK_WIDTH];
  endfunction

  function automatic logic [BANK_INDEX_WIDTH-1:0] index_of(input logic [BANK_WIDTH-1:0] bank);
    return BANK_INDEX_WIDTH'(bank);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Fill every free list after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q     <= 1'b1;
      init_row_q <= '0;
    end else begin
      if (init_q) begin
        init_row_q <= init_row_q + 1'b1;
        if (init_row_q == (BANK_ROW_WIDTH + 1)'(BANK_CELLS - 1)) init_q <= 1'b0;
      end
    end
  end

  assign init_done = !init_q;

  // Banks that the reads starting with this write use
  always_comb begin
    read_bank = '0;
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      if (tent_valid_q[stream] && tent_visit_q[stream].data) begin
        read_bank[index_of(bank_of(tent_visit_q[stream].cell_id))] = 1'b1;
      end
    end
  end

  assign allowed = has_free & ~read_bank;

  // Bank for the write: the next allowed bank from a rotating pointer. If only
  // a read bank has room, the later read gives way, then the earlier one.
  always_comb begin
    logic [BANK_WIDTH-1:0] bank;
    choose_valid = 1'b0;
    choose_bank  = '0;
    cancel       = '0;
    bank         = '0;
    for (int step = NUM_BANKS - 1; step >= 0; step--) begin
      bank = BANK_WIDTH'((32'(pointer_q) + step) % NUM_BANKS);
      if (allowed[index_of(bank)]) begin
        choose_valid = 1'b1;
        choose_bank  = bank;
      end
    end
    if (!choose_valid && alloc_valid) begin
      for (int stream = READ_STREAMS - 1; stream >= 0; stream--) begin
        bank = bank_of(tent_visit_q[stream].cell_id);
        if (!choose_valid && tent_valid_q[stream] && tent_visit_q[stream].data && has_free[index_of(
                bank
            )]) begin
          choose_valid = 1'b1;
          choose_bank  = bank;
        end
      end
      for (int stream = READ_STREAMS - 1; stream >= 0; stream--) begin
        if (choose_valid && tent_valid_q[stream] && tent_visit_q[stream].data && bank_of(
                tent_visit_q[stream].cell_id
            ) == choose_bank) begin
          cancel[stream] = 1'b1;
        end
      end
    end
  end

  assign alloc_ok = choose_valid && !init_q;
  assign alloc_cell = {choose_bank, head_row[index_of(choose_bank)]};
  assign grant_valid = tent_valid_q & ~(alloc_valid ? cancel : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else begin
      if (alloc_valid && alloc_ok) begin
        pointer_q <= (32'(choose_bank) == NUM_BANKS - 1) ? '0 : choose_bank + 1'b1;
      end
    end
  end

  // Frees of granted visits, then a reassembly free in a bank left over
  always_comb begin
    grant_free_bank = '0;
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      if (grant_valid[stream] && tent_visit_q[stream].free) begin
        grant_free_bank[index_of(bank_of(tent_visit_q[stream].cell_id))] = 1'b1;
      end
    end
  end

  assign direct_free_ready = !init_q && !grant_free_bank[index_of(bank_of(direct_free.cell_id))];

  always_comb begin
    push     = '0;
    push_row = '0;
    pop      = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (init_q) begin
        push[bank]     = 1'b1;
        push_row[bank] = init_row_q[BANK_ROW_WIDTH-1:0];
      end
    end
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      if (grant_valid[stream] && tent_visit_q[stream].free) begin
        push[index_of(bank_of(tent_visit_q[stream].cell_id))] = 1'b1;
        push_row[index_of(bank_of(tent_visit_q[stream].cell_id))] =
            tent_visit_q[stream].cell_id[BANK_ROW_WIDTH-1:0];
      end
    end
    if (direct_free_valid && direct_free_ready) begin
      push[index_of(bank_of(direct_free.cell_id))]     = 1'b1;
      push_row[index_of(bank_of(direct_free.cell_id))] = direct_free.cell_id[BANK_ROW_WIDTH-1:0];
    end
    if (alloc_valid && alloc_ok) pop[index_of(choose_bank)] = 1'b1;
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    ats_fifo_flop #(
        .WIDTH(BANK_ROW_WIDTH),
        .DEPTH(BANK_CELLS)
    ) u_free (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push[bank]),
        .in_ready (push_ready[bank]),
        .in_data  (push_row[bank]),
        .out_valid(has_free[bank]),
        .out_ready(pop[bank]),
        .out_data (head_row[bank]),
        .count    (free_count[bank])
    );
  end

  // Free events
  always_comb begin
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      free_valid[stream] = grant_valid[stream] && tent_visit_q[stream].free;
      free_cell[stream] = '{
          cell_id: tent_visit_q[stream].cell_id,
          mcast: tent_visit_q[stream].user.mcast,
          traffic_class: tent_visit_q[stream].user.traffic_class
      };
    end
    free_valid[READ_STREAMS] = direct_free_valid && direct_free_ready;
    free_cell[READ_STREAMS]  = direct_free;
  end

endmodule
