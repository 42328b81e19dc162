// Counter array with pre-counts

module ats_csr_counters #(
    parameter  int unsigned ENTRIES         = 8,
    parameter  int unsigned FIELDS          = 4,
    parameter  int unsigned AMOUNT_WIDTH    = 1,
    parameter  int unsigned COUNTER_WIDTH   = 64,
    parameter  int unsigned MAX_BANK_FIELDS = 8,
    localparam int unsigned INDEX_WIDTH     = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned FIELD_WIDTH     = (FIELDS > 1) ? $clog2(FIELDS) : 1
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic [      ENTRIES-1:0][FIELDS-1:0][AMOUNT_WIDTH-1:0] event_amount,
    input  logic                                                   read_request,
    input  logic [  INDEX_WIDTH-1:0]                               read_request_index,
    input  logic [  FIELD_WIDTH-1:0]                               read_request_field,
    output logic [COUNTER_WIDTH-1:0]                               read_value,
    output logic                                                   init_done
);

  // A counter read takes the RAM port at most once in four cycles, so an
  // entry waits at most this long between two flushes.
  localparam int unsigned FLUSH_INTERVAL = ENTRIES + ENTRIES / 3 + 4;
  localparam int unsigned PRE_WIDTH = AMOUNT_WIDTH + $clog2(FLUSH_INTERVAL + 1);
  localparam int unsigned BANKS = (FIELDS + MAX_BANK_FIELDS - 1) / MAX_BANK_FIELDS;
  localparam int unsigned BANK_FIELDS = (FIELDS + BANKS - 1) / BANKS;
  localparam logic [INDEX_WIDTH-1:0] LAST_ENTRY = INDEX_WIDTH'(ENTRIES - 1);
  localparam int unsigned HALF_WIDTH = COUNTER_WIDTH / 2;
  localparam int unsigned SPLIT_WIDTH = PRE_WIDTH + 1;
  localparam int unsigned MID_WIDTH = HALF_WIDTH - SPLIT_WIDTH;

  if (COUNTER_WIDTH % 2 != 0 || PRE_WIDTH + 2 > HALF_WIDTH) begin : gen_width_check
    $error("ats_csr_counters needs an even COUNTER_WIDTH and pre-counts below half of it");
  end

  if (ENTRIES < 4) begin : gen_entries_check
    $error("ats_csr_counters needs ENTRIES >= 4 so that flushes of one entry never overlap");
  end

  typedef logic [FIELDS-1:0][PRE_WIDTH-1:0] pre_word_t;
  typedef logic [FIELDS-1:0][COUNTER_WIDTH-1:0] counter_word_t;
  typedef logic [FIELDS-1:0][HALF_WIDTH-1:0] half_word_t;
  typedef logic [FIELDS-1:0][MID_WIDTH-1:0] mid_word_t;

  logic                            sweep_active_q;
  logic          [INDEX_WIDTH-1:0] sweep_index_q;
  pre_word_t     [    ENTRIES-1:0] pre_count_q;
  logic          [INDEX_WIDTH-1:0] flush_index_q;
  logic          [INDEX_WIDTH-1:0] flush_index_next;
  logic                            flush_read;
  pre_word_t                       flush_amount;
  logic                            flush_valid_f1_q;
  logic          [INDEX_WIDTH-1:0] flush_index_f1_q;
  pre_word_t                       flush_amount_f1_q;
  logic                            flush_valid_f2_q;
  logic          [INDEX_WIDTH-1:0] flush_index_f2_q;
  pre_word_t                       flush_amount_f2_q;
  counter_word_t                   flush_data_f2_q;
  mid_word_t                       flush_mid_carry_f2_q;
  logic          [     FIELDS-1:0] flush_mid_ones_f2_q;
  half_word_t                      flush_high_carry_f2_q;
  logic                            write_valid_q;
  logic                            write_clear_q;
  logic          [INDEX_WIDTH-1:0] write_index_q;
  counter_word_t                   write_word_q;
  counter_word_t                   ram_rd_data;
  logic                            read_valid_q;
  logic          [INDEX_WIDTH-1:0] read_index_q;
  logic          [FIELD_WIDTH-1:0] read_field_q;

  // Clear sweep after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == LAST_ENTRY) sweep_active_q <= 1'b0;
    end
  end

  // The last clearing write leaves the write register one cycle after the sweep
  assign init_done = !sweep_active_q && !write_clear_q;

  // Register the counter read a cycle ahead, as decoded in the APB setup phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_index_q <= '0;
      read_field_q <= '0;
    end else begin
      read_valid_q <= read_request;
      if (read_request) begin
        read_index_q <= read_request_index;
        read_field_q <= read_request_field;
      end
    end
  end

  // A counter read wins the RAM port and the flush waits
  assign flush_read = !sweep_active_q && !read_valid_q;
  assign flush_index_next = !flush_read ? flush_index_q
                          : (flush_index_q == LAST_ENTRY) ? '0 : flush_index_q + 1'b1;

  always_comb begin
    flush_amount = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (flush_index_q == INDEX_WIDTH'(entry)) flush_amount = pre_count_q[entry];
    end
  end

  // Add events, hand a pre-count to the flush when it is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) pre_count_q[entry] <= '0;
    end else if (!sweep_active_q) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int field = 0; field < FIELDS; field++) begin
          if (flush_read && (flush_index_q == INDEX_WIDTH'(entry))) begin
            pre_count_q[entry][field] <= PRE_WIDTH'(event_amount[entry][field]);
          end else begin
            pre_count_q[entry][field] <= pre_count_q[entry][field]
                                         + PRE_WIDTH'(event_amount[entry][field]);
          end
        end
      end
    end
  end

  // Flush stage 1: RAM read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_index_q     <= '0;
      flush_valid_f1_q  <= 1'b0;
      flush_index_f1_q  <= '0;
      flush_amount_f1_q <= '0;
    end else begin
      flush_valid_f1_q <= flush_read;
      flush_index_q    <= flush_index_next;
      if (flush_read) begin
        flush_index_f1_q  <= flush_index_q;
        flush_amount_f1_q <= flush_amount;
      end
    end
  end

  // Flush stage 2: register the RAM word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_f2_q <= 1'b0;
      flush_index_f2_q <= '0;
      flush_amount_f2_q <= '0;
      flush_data_f2_q <= '0;
      flush_mid_carry_f2_q <= '0;
      flush_mid_ones_f2_q <= '0;
      flush_high_carry_f2_q <= '0;
    end else begin
      flush_valid_f2_q <= flush_valid_f1_q;
      if (flush_valid_f1_q) begin
        flush_index_f2_q  <= flush_index_f1_q;
        flush_amount_f2_q <= flush_amount_f1_q;
        flush_data_f2_q   <= ram_rd_data;
        for (int field = 0; field < FIELDS; field++) begin
          flush_mid_carry_f2_q[field] <=
              ram_rd_data[field][HALF_WIDTH-1:SPLIT_WIDTH] + 1'b1;
          flush_mid_ones_f2_q[field] <= &ram_rd_data[field][HALF_WIDTH-1:SPLIT_WIDTH];
          flush_high_carry_f2_q[field] <= ram_rd_data[field][COUNTER_WIDTH-1:HALF_WIDTH] + 1'b1;
        end
      end
    end
  end

  // Flush stage 3: add into the write register, which also takes the
  // clearing writes, so the RAM write port is driven from flops alone. The
  // amount is added to the low bits only, and the carry out of them selects
  // the registered increments of the middle and upper parts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_clear_q <= 1'b1;
      write_index_q <= '0;
      write_word_q  <= '0;
    end else begin
      write_valid_q <= sweep_active_q || flush_valid_f2_q;
      write_clear_q <= sweep_active_q;
      if (sweep_active_q) begin
        write_index_q <= sweep_index_q;
        write_word_q  <= '0;
      end else if (flush_valid_f2_q) begin
        write_index_q <= flush_index_f2_q;
        for (int field = 0; field < FIELDS; field++) begin
          logic [SPLIT_WIDTH:0] low;
          logic high_carry;
          low = {1'b0, flush_data_f2_q[field][SPLIT_WIDTH-1:0]}
              + (SPLIT_WIDTH + 1)'(flush_amount_f2_q[field]);
          high_carry = low[SPLIT_WIDTH] && flush_mid_ones_f2_q[field];
          write_word_q[field] <= {
            high_carry ? flush_high_carry_f2_q[field]
                       : flush_data_f2_q[field][COUNTER_WIDTH-1:HALF_WIDTH],
            low[SPLIT_WIDTH] ? flush_mid_carry_f2_q[field]
                             : flush_data_f2_q[field][HALF_WIDTH-1:SPLIT_WIDTH],
            low[SPLIT_WIDTH-1:0]
          };
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter RAM banks
  // ---------------------------------------------------------------------------
  // The flush reads the RAM in every cycle that a counter read does not, so
  // the read enable is tied high. A read that meets the write of its entry
  // returns no defined word and takes the written word instead. Each bank
  // has its own read address register, so that no decode and no single flop
  // drives the address pins of every macro.
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    localparam int unsigned FIRST = bank * BANK_FIELDS;
    localparam int unsigned COUNT = (FIRST + BANK_FIELDS > FIELDS) ? FIELDS - FIRST : BANK_FIELDS;
    localparam int unsigned WIDTH = COUNT * COUNTER_WIDTH;

    logic [INDEX_WIDTH-1:0] read_address_q;
    logic [      WIDTH-1:0] bank_word;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_address_q <= '0;
      end else begin
        read_address_q <= read_request ? read_request_index : flush_index_next;
      end
    end

    ats_ram_1r1w #(
        .DATA_WIDTH(WIDTH),
        .DEPTH     (ENTRIES)
    ) u_counter_ram (
        .clk    (clk),
        .rd_en  (1'b1),
        .rd_addr(read_address_q),
        .rd_data(bank_word),
        .wr_en  (write_valid_q),
        .wr_addr(write_index_q),
        .wr_data(write_word_q[FIRST+:COUNT])
    );

    assign ram_rd_data[FIRST+:COUNT] = bank_word;
  end

  // ---------------------------------------------------------------------------
  // Counter read
  // ---------------------------------------------------------------------------
  logic                     read_collide;
  logic [    PRE_WIDTH-1:0] in_flight;
  logic                     read_r1_q;
  logic                     bypass_r1_q;
  logic [COUNTER_WIDTH-1:0] bypass_word_r1_q;
  logic [  INDEX_WIDTH-1:0] read_index_r1_q;
  logic [  FIELD_WIDTH-1:0] read_field_r1_q;
  logic [    PRE_WIDTH-1:0] in_flight_r1_q;
  logic [COUNTER_WIDTH-1:0] read_ram;
  logic [    PRE_WIDTH-1:0] read_pre;
  logic                     read_r2_q;
  logic [COUNTER_WIDTH-1:0] read_ram_r2_q;
  logic [COUNTER_WIDTH-1:0] read_word;
  logic [    MID_WIDTH-1:0] read_mid_carry_r2_q;
  logic                     read_mid_ones_r2_q;
  logic [   HALF_WIDTH-1:0] read_high_carry_r2_q;
  logic [    SPLIT_WIDTH:0] read_low;
  logic                     read_high_carry;
  logic [    PRE_WIDTH-1:0] read_pre_r2_q;
  logic [    PRE_WIDTH-1:0] in_flight_r2_q;
  logic [COUNTER_WIDTH-1:0] read_value_q;
  logic [COUNTER_WIDTH-1:0] written_field;

  assign read_collide = write_valid_q && (write_index_q == read_index_q);

  // Take the amount of a flush of this entry that has not reached the RAM.
  // Flushes of one entry are at least four cycles apart, so at most one of
  // the two stages matches, and a flush in the write register is the
  // bypassed write.
  always_comb begin
    in_flight = '0;
    written_field = '0;
    for (int field = 0; field < FIELDS; field++) begin
      if (read_field_q == FIELD_WIDTH'(field)) begin
        written_field = write_word_q[field];
        if (flush_valid_f1_q && (flush_index_f1_q == read_index_q)) begin
          in_flight = flush_amount_f1_q[field];
        end
        if (flush_valid_f2_q && (flush_index_f2_q == read_index_q)) begin
          in_flight = flush_amount_f2_q[field];
        end
      end
    end
  end

  // Select the field of the RAM word and the pre-count of the read entry
  always_comb begin
    read_ram = '0;
    read_pre = '0;
    for (int field = 0; field < FIELDS; field++) begin
      if (read_field_r1_q == FIELD_WIDTH'(field)) begin
        read_ram = ram_rd_data[field];
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (read_index_r1_q == INDEX_WIDTH'(entry)) read_pre = pre_count_q[entry][field];
        end
      end
    end
  end

  // Split the sums above the pre-count bits and at the half word, with each
  // upper part and its increment registered, so that the add carries only
  // across the low bits. The three parts of a read carry at most one out of
  // them.
  assign read_word = bypass_r1_q ? bypass_word_r1_q : read_ram;
  assign read_low = (SPLIT_WIDTH + 1)'(read_ram_r2_q[SPLIT_WIDTH-1:0])
                  + (SPLIT_WIDTH + 1)'(read_pre_r2_q) + (SPLIT_WIDTH + 1)'(in_flight_r2_q);
  assign read_high_carry = read_low[SPLIT_WIDTH] && read_mid_ones_r2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_r1_q            <= 1'b0;
      bypass_r1_q          <= 1'b0;
      bypass_word_r1_q     <= '0;
      read_index_r1_q      <= '0;
      read_field_r1_q      <= '0;
      in_flight_r1_q       <= '0;
      read_r2_q            <= 1'b0;
      read_ram_r2_q        <= '0;
      read_mid_carry_r2_q  <= '0;
      read_mid_ones_r2_q   <= 1'b0;
      read_high_carry_r2_q <= '0;
      read_pre_r2_q        <= '0;
      in_flight_r2_q       <= '0;
      read_value_q         <= '0;
    end else begin
      read_r1_q <= read_valid_q;
      read_r2_q <= read_r1_q;

      // Capture the address and the flush in flight
      if (read_valid_q) begin
        bypass_r1_q      <= read_collide;
        bypass_word_r1_q <= written_field;
        read_index_r1_q  <= read_index_q;
        read_field_r1_q  <= read_field_q;
        in_flight_r1_q   <= in_flight;
      end

      // Capture the RAM word and the pre-count together
      if (read_r1_q) begin
        read_ram_r2_q <= read_word;
        read_mid_carry_r2_q <= read_word[HALF_WIDTH-1:SPLIT_WIDTH] + 1'b1;
        read_mid_ones_r2_q <= &read_word[HALF_WIDTH-1:SPLIT_WIDTH];
        read_high_carry_r2_q <= read_word[COUNTER_WIDTH-1:HALF_WIDTH] + 1'b1;
        read_pre_r2_q <= read_pre;
        in_flight_r2_q <= in_flight_r1_q;
      end

      // Sum the three parts
      if (read_r2_q) begin
        read_value_q <= {
          read_high_carry ? read_high_carry_r2_q : read_ram_r2_q[COUNTER_WIDTH-1:HALF_WIDTH],
          read_low[SPLIT_WIDTH] ? read_mid_carry_r2_q : read_ram_r2_q[HALF_WIDTH-1:SPLIT_WIDTH],
          read_low[SPLIT_WIDTH-1:0]
        };
      end
    end
  end

  assign read_value = read_value_q;

endmodule
