// Indexed counter bank

module ats_csr_count_bank #(
    parameter  int unsigned DEPTH         = 520,
    parameter  int unsigned AMOUNT_WIDTH  = 7,
    parameter  int unsigned COUNTER_WIDTH = 64,
    localparam int unsigned INDEX_WIDTH   = $clog2(DEPTH),
    localparam int unsigned UPPER_WIDTH   = COUNTER_WIDTH - AMOUNT_WIDTH
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     event_valid,
    input  logic [  INDEX_WIDTH-1:0] event_index,
    input  logic [ AMOUNT_WIDTH-1:0] event_amount,
    input  logic                     read_valid,
    input  logic [  INDEX_WIDTH-1:0] read_index,
    output logic [COUNTER_WIDTH-1:0] read_value,
    output logic                     init_done
);

  logic                     sweep_active_q;
  logic [  INDEX_WIDTH-1:0] sweep_index_q;
  logic                     update_valid;
  logic                     valid_b_q;
  logic [  INDEX_WIDTH-1:0] index_b_q;
  logic [ AMOUNT_WIDTH-1:0] amount_b_q;
  logic                     valid_c_q;
  logic [  INDEX_WIDTH-1:0] index_c_q;
  logic [ AMOUNT_WIDTH-1:0] amount_c_q;
  logic [COUNTER_WIDTH-1:0] data_c_q;
  logic                     from_d_c_q;
  logic                     from_e_c_q;
  logic                     from_f_c_q;
  logic [COUNTER_WIDTH-1:0] base_c;
  logic [  UPPER_WIDTH-1:0] base_ones_c;
  logic [ AMOUNT_WIDTH:0]   low_c;
  logic                     valid_d_q;
  logic [  INDEX_WIDTH-1:0] index_d_q;
  logic [COUNTER_WIDTH-1:0] sum_d_q;
  logic                     valid_e_q;
  logic [  INDEX_WIDTH-1:0] index_e_q;
  logic [COUNTER_WIDTH-1:0] sum_e_q;
  logic [COUNTER_WIDTH-1:0] sum_f_q;
  logic [COUNTER_WIDTH-1:0] update_rd_data;
  logic                     ram_wr_en;
  logic [  INDEX_WIDTH-1:0] ram_wr_addr;
  logic [COUNTER_WIDTH-1:0] ram_wr_data;

  // Clear sweep after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (32'(sweep_index_q) == DEPTH - 1) sweep_active_q <= 1'b0;
    end
  end

  assign init_done    = !sweep_active_q;
  assign update_valid = event_valid && !sweep_active_q;

  // Stage B: RAM read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b_q  <= 1'b0;
      index_b_q  <= '0;
      amount_b_q <= '0;
    end else begin
      valid_b_q <= update_valid;
      if (update_valid) begin
        index_b_q  <= event_index;
        amount_b_q <= event_amount;
      end
    end
  end

  // Stage C: register the RAM word and decide the forwarding. Up to three
  // older updates of the same counter are not in the RAM word yet: the one
  // now in stage C, the one writing now, and the one written last cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c_q  <= 1'b0;
      index_c_q  <= '0;
      amount_c_q <= '0;
      data_c_q   <= '0;
      from_d_c_q <= 1'b0;
      from_e_c_q <= 1'b0;
      from_f_c_q <= 1'b0;
    end else begin
      valid_c_q <= valid_b_q;
      if (valid_b_q) begin
        index_c_q  <= index_b_q;
        amount_c_q <= amount_b_q;
        data_c_q   <= update_rd_data;
        from_d_c_q <= valid_c_q && (index_c_q == index_b_q);
        from_e_c_q <= valid_d_q && (index_d_q == index_b_q);
        from_f_c_q <= valid_e_q && (index_e_q == index_b_q);
      end
    end
  end

  // Flags that every upper bit below each one is set, in a prefix network,
  // so that a carry out of the low bits flips the upper bits in one step
  function automatic logic [UPPER_WIDTH-1:0] ones_below(input logic [UPPER_WIDTH-2:0] bits);
    logic [UPPER_WIDTH-1:0] flags;
    flags = {bits, 1'b1};
    for (int step = 1; step < UPPER_WIDTH; step *= 2) begin
      for (int index = UPPER_WIDTH - 1; index >= step; index--) begin
        flags[index] = flags[index] & flags[index-step];
      end
    end
    return flags;
  endfunction

  // Take the newest value of the counter, with its flags found beside each
  // source, so the add carries across the amount's bits only
  always_comb begin
    if (from_d_c_q) begin
      base_c      = sum_d_q;
      base_ones_c = ones_below(sum_d_q[COUNTER_WIDTH-2:AMOUNT_WIDTH]);
    end else if (from_e_c_q) begin
      base_c      = sum_e_q;
      base_ones_c = ones_below(sum_e_q[COUNTER_WIDTH-2:AMOUNT_WIDTH]);
    end else if (from_f_c_q) begin
      base_c      = sum_f_q;
      base_ones_c = ones_below(sum_f_q[COUNTER_WIDTH-2:AMOUNT_WIDTH]);
    end else begin
      base_c      = data_c_q;
      base_ones_c = ones_below(data_c_q[COUNTER_WIDTH-2:AMOUNT_WIDTH]);
    end
  end

  assign low_c = {1'b0, base_c[AMOUNT_WIDTH-1:0]} + (AMOUNT_WIDTH + 1)'(amount_c_q);

  // Stage D: add and write; stages E and F keep the last two writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d_q <= 1'b0;
      index_d_q <= '0;
      sum_d_q   <= '0;
      valid_e_q <= 1'b0;
      index_e_q <= '0;
      sum_e_q   <= '0;
      sum_f_q   <= '0;
    end else begin
      valid_d_q <= valid_c_q;
      valid_e_q <= valid_d_q;
      if (valid_c_q) begin
        index_d_q <= index_c_q;
        sum_d_q   <= {
          base_c[COUNTER_WIDTH-1:AMOUNT_WIDTH] ^ ({UPPER_WIDTH{low_c[AMOUNT_WIDTH]}} & base_ones_c),
          low_c[AMOUNT_WIDTH-1:0]
        };
      end
      if (valid_d_q) begin
        index_e_q <= index_d_q;
        sum_e_q   <= sum_d_q;
      end
      if (valid_e_q) sum_f_q <= sum_e_q;
    end
  end

  assign ram_wr_en   = sweep_active_q || valid_d_q;
  assign ram_wr_addr = sweep_active_q ? sweep_index_q : index_d_q;
  assign ram_wr_data = sweep_active_q ? '0 : sum_d_q;

  // Update copy, read by the read-modify-write. A read of the counter being
  // written is skipped, because stage C forwards that write anyway.
  logic update_read;

  assign update_read = update_valid && !(ram_wr_en && (ram_wr_addr == event_index));

  ats_ram_1r1w #(
      .DATA_WIDTH(COUNTER_WIDTH),
      .DEPTH     (DEPTH)
  ) u_update_ram (
      .clk    (clk),
      .rd_en  (update_read),
      .rd_addr(event_index),
      .rd_data(update_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // Read copy, written with the same words, so that a register read never
  // takes a cycle from the updates
  logic [COUNTER_WIDTH-1:0] read_rd_data;
  logic                     read_collide;
  logic                     read_r1_q;
  logic                     bypass_r1_q;
  logic [COUNTER_WIDTH-1:0] bypass_word_r1_q;
  logic [COUNTER_WIDTH-1:0] read_value_q;

  // A read of the counter being written takes the written word
  assign read_collide = read_valid && ram_wr_en && (ram_wr_addr == read_index);

  ats_ram_1r1w #(
      .DATA_WIDTH(COUNTER_WIDTH),
      .DEPTH     (DEPTH)
  ) u_read_ram (
      .clk    (clk),
      .rd_en  (read_valid && !read_collide),
      .rd_addr(read_index),
      .rd_data(read_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_r1_q        <= 1'b0;
      bypass_r1_q      <= 1'b0;
      bypass_word_r1_q <= '0;
      read_value_q     <= '0;
    end else begin
      read_r1_q <= read_valid;
      if (read_valid) begin
        bypass_r1_q      <= read_collide;
        bypass_word_r1_q <= ram_wr_data;
      end
      if (read_r1_q) read_value_q <= bypass_r1_q ? bypass_word_r1_q : read_rd_data;
    end
  end

  assign read_value = read_value_q;

endmodule
