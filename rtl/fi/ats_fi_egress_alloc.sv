// Egress buffer allocation

module ats_fi_egress_alloc
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int EGRESS_CELLS = 4096
) (
    input logic clk,
    input logic rst_n,

    // A cell may start in this cycle, and one is written, into the plane's
    // spare cell if it has one
    input  logic                     alloc_start,
    input  logic                     alloc_valid,
    input  logic                     alloc_spare_valid,
    input  logic [CELL_ID_WIDTH-1:0] alloc_spare_cell,
    output logic                     alloc_ok,
    output logic [CELL_ID_WIDTH-1:0] alloc_cell,

    // Reads chosen last cycle, final in this one unless the write needs the bank
    input  logic          [READ_STREAMS-1:0] tent_valid_q,
    input  egress_visit_t [READ_STREAMS-1:0] tent_visit_q,
    output logic          [READ_STREAMS-1:0] grant_valid,

    // Cells freed by reassembly
    input  logic         direct_free_valid,
    input  egress_free_t direct_free,

    // Every free, for the counters
    output logic         [READ_STREAMS:0] free_valid,
    output egress_free_t [READ_STREAMS:0] free_cell
);

  localparam int NUM_BANKS = EGRESS_CELLS / BANK_CELLS;
  localparam int BANK_INDEX_WIDTH = $clog2(NUM_BANKS);
  localparam int GROUP_CELLS = 16;
  localparam int GROUPS_PER_BANK = BANK_CELLS / GROUP_CELLS;

  if (EGRESS_CELLS % BANK_CELLS != 0 || NUM_BANKS < 3 || NUM_BANKS > MAX_BANKS) begin : gen_size_check
    $error("ats_fi_egress_alloc: EGRESS_CELLS must be 3 to 8 banks of 256 cells");
  end

  logic [NUM_BANKS-1:0][BANK_CELLS-1:0]     free_q;
  logic [NUM_BANKS-1:0][BANK_CELLS-1:0]     freed;
  logic [NUM_BANKS-1:0]                     pop;
  logic [NUM_BANKS-1:0][BANK_CELLS-1:0]     taken_q;
  logic [NUM_BANKS-1:0]                     has_free_q;
  logic [NUM_BANKS-1:0][BANK_ROW_WIDTH-1:0] head_row_q;
  logic [NUM_BANKS-1:0][BANK_CELLS-1:0]     offered_q;
  logic [READ_STREAMS:0]                    free_req_q;
  logic [READ_STREAMS:0][CELL_ID_WIDTH-1:0] free_req_cell_q;
  logic [NUM_BANKS-1:0]                     read_bank;
  logic [NUM_BANKS-1:0]                     allowed;
  logic [NUM_BANKS-1:0]                     from_pointer;
  logic [NUM_BANKS-1:0]                     pointer_mask_q;
  logic                                     choose_valid;
  logic [ BANK_WIDTH-1:0]                   choose_bank;
  logic [READ_STREAMS-1:0]                  cancel;

  // Helpers take whole cell and bank numbers, which are sized for eight banks
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_WIDTH-1:0] bank_of(input logic [CELL_ID_WIDTH-1:0] cell_id);
    return cell_id[CELL_ID_WIDTH-1-:BANK_WIDTH];
  endfunction

  function automatic logic [BANK_INDEX_WIDTH-1:0] index_of(input logic [BANK_WIDTH-1:0] bank);
    return BANK_INDEX_WIDTH'(bank);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest set bit of sixteen
  function automatic logic [3:0] first_of(input logic [GROUP_CELLS-1:0] bits);
    logic [3:0] index;
    index = '0;
    for (int bit_index = GROUP_CELLS - 1; bit_index >= 0; bit_index--) begin
      if (bits[bit_index]) index = 4'(bit_index);
    end
    return index;
  endfunction

  // Lowest set bank, and its number
  function automatic logic [BANK_WIDTH-1:0] first_bank(input logic [NUM_BANKS-1:0] banks);
    logic [BANK_WIDTH-1:0] index;
    index = '0;
    for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
      if (banks[bank]) index = BANK_WIDTH'(bank);
    end
    return index;
  endfunction

  // The free cells of a bank are a bitmap, all set at reset. Each bank offers
  // a row found a cycle ahead, held in a register with its has-free flag and
  // decoded in another, so the write decision starts from flops. The search
  // skips the offered row and the row taken last cycle, which leaves the
  // bitmap a cycle after its write. A pop takes the offered row and loads the
  // next one, and a bank with nothing to offer searches every cycle. Frees
  // are registered before they reach the bitmap, so a freed row is visible to
  // the search two cycles after its free.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    logic [GROUPS_PER_BANK-1:0] group_free;
    logic [3:0]                 group;
    logic [GROUP_CELLS-1:0]     group_bits;
    logic [BANK_CELLS-1:0]      visible;
    logic                       search_valid;
    logic [BANK_ROW_WIDTH-1:0]  search_row;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_q[bank] <= '0;
      end else begin
        if (pop[bank] || taken_q[bank] != '0) begin
          taken_q[bank] <= pop[bank] ? offered_q[bank] : '0;
        end
      end
    end

    assign visible = free_q[bank] & ~taken_q[bank] & ~offered_q[bank];

    always_comb begin
      for (int index = 0; index < GROUPS_PER_BANK; index++) begin
        group_free[index] = |visible[index*GROUP_CELLS+:GROUP_CELLS];
      end
    end

    assign group = first_of(group_free);
    assign group_bits = visible[group*GROUP_CELLS+:GROUP_CELLS];
    assign search_row = {group, first_of(group_bits)};
    assign search_valid = |group_free;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        has_free_q[bank] <= 1'b0;
        head_row_q[bank] <= '0;
        offered_q[bank]  <= '0;
      end else begin
        if (pop[bank] || !has_free_q[bank]) begin
          has_free_q[bank] <= search_valid;
          head_row_q[bank] <= search_row;
          offered_q[bank]  <= search_valid ? BANK_CELLS'(1) << search_row : '0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_q[bank] <= '1;
      end else begin
        if (taken_q[bank] != '0 || freed[bank] != '0) begin
          free_q[bank] <= (free_q[bank] & ~taken_q[bank]) | freed[bank];
        end
      end
    end
  end

  // Banks that the reads starting with this write use
  always_comb begin
    read_bank = '0;
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      if (tent_valid_q[stream] && tent_visit_q[stream].data) begin
        read_bank[index_of(bank_of(tent_visit_q[stream].cell_id))] = 1'b1;
      end
    end
  end

  assign allowed = has_free_q & ~read_bank;
  assign from_pointer = allowed & pointer_mask_q;

  // Bank for the write: the spare's bank, else the first allowed bank at or
  // after the rotating pointer, else the first allowed bank. If only a read
  // bank has room, the later read gives way, then the earlier one. A read in
  // the spare's bank always gives way.
  always_comb begin
    logic [BANK_WIDTH-1:0] bank;
    choose_valid = 1'b0;
    choose_bank  = '0;
    cancel       = '0;
    bank         = '0;
    if (alloc_spare_valid) begin
      choose_valid = 1'b1;
      choose_bank  = bank_of(alloc_spare_cell);
      for (int stream = 0; stream < READ_STREAMS; stream++) begin
        if (tent_valid_q[stream] && tent_visit_q[stream].data &&
            bank_of(tent_visit_q[stream].cell_id) == choose_bank) begin
          cancel[stream] = 1'b1;
        end
      end
    end else begin
      choose_valid = allowed != '0;
      choose_bank  = (from_pointer != '0) ? first_bank(from_pointer) : first_bank(allowed);
    end
    if (!choose_valid && alloc_start) begin
      for (int stream = READ_STREAMS - 1; stream >= 0; stream--) begin
        bank = bank_of(tent_visit_q[stream].cell_id);
        if (!choose_valid && tent_valid_q[stream] && tent_visit_q[stream].data &&
            has_free_q[index_of(bank)]) begin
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

  assign alloc_ok = choose_valid;
  assign alloc_cell = alloc_spare_valid ? alloc_spare_cell :
      {choose_bank, head_row_q[index_of(choose_bank)]};
  // A read gives way to a cell that may start, even one that is then dropped,
  // and is tried again
  assign grant_valid = tent_valid_q & ~(alloc_start ? cancel : '0);

  // The pointer is kept as a mask of the banks at or after it, moved to the
  // bank after each new write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_mask_q <= '1;
    end else begin
      if (alloc_valid && alloc_ok && !alloc_spare_valid) begin
        pointer_mask_q <= (32'(choose_bank) == NUM_BANKS - 1) ? '1 :
            ~((NUM_BANKS'(2) << choose_bank) - 1'b1);
      end
    end
  end

  // Frees of granted visits and of reassembly, never of one cell twice,
  // registered on their way to the bitmaps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_req_q      <= '0;
      free_req_cell_q <= '0;
    end else begin
      if (free_valid != '0 || free_req_q != '0) free_req_q <= free_valid;
      for (int index = 0; index <= READ_STREAMS; index++) begin
        if (free_valid[index]) free_req_cell_q[index] <= free_cell[index].cell_id;
      end
    end
  end

  always_comb begin
    freed = '0;
    pop   = '0;
    for (int index = 0; index <= READ_STREAMS; index++) begin
      if (free_req_q[index]) begin
        freed[index_of(bank_of(free_req_cell_q[index]))][free_req_cell_q[index][BANK_ROW_WIDTH-1:0]] =
            1'b1;
      end
    end
    if (alloc_valid && alloc_ok && !alloc_spare_valid) pop[index_of(choose_bank)] = 1'b1;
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
    free_valid[READ_STREAMS] = direct_free_valid;
    free_cell[READ_STREAMS]  = direct_free;
  end

endmodule
