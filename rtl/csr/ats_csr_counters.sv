// Counter array with pre-counts

module ats_csr_counters #(
    parameter  int unsigned ENTRIES       = 8,
    parameter  int unsigned FIELDS        = 4,
    parameter  int unsigned AMOUNT_WIDTH  = 1,
    parameter  int unsigned COUNTER_WIDTH = 64,
    localparam int unsigned INDEX_WIDTH   = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned FIELD_WIDTH   = (FIELDS > 1) ? $clog2(FIELDS) : 1
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic [ENTRIES-1:0][ FIELDS-1:0][AMOUNT_WIDTH-1:0] event_amount,
    input  logic                                             read_valid,
    input  logic [INDEX_WIDTH-1:0]                           read_index,
    input  logic [FIELD_WIDTH-1:0]                           read_field,
    output logic [COUNTER_WIDTH-1:0]                         read_value,
    output logic                                             init_done
);

  // A counter read takes the RAM port at most once in four cycles, so an
  // entry waits at most this long between two flushes.
  localparam int unsigned FLUSH_INTERVAL = ENTRIES + ENTRIES / 3 + 4;
  localparam int unsigned PRE_WIDTH = AMOUNT_WIDTH + $clog2(FLUSH_INTERVAL + 1);
  localparam int unsigned WORD_WIDTH = FIELDS * COUNTER_WIDTH;

  if (ENTRIES < 4) begin : gen_entries_check
    $error("ats_csr_counters needs ENTRIES >= 4 so that flushes of one entry never overlap");
  end

  typedef logic [FIELDS-1:0][PRE_WIDTH-1:0] pre_word_t;
  typedef logic [FIELDS-1:0][COUNTER_WIDTH-1:0] counter_word_t;

  logic                                 sweep_active_q;
  logic          [   INDEX_WIDTH-1:0]   sweep_index_q;
  pre_word_t     [       ENTRIES-1:0]   pre_count_q;
  logic          [   INDEX_WIDTH-1:0]   flush_index_q;
  logic                                 flush_read;
  logic                                 flush_valid_f1_q;
  logic          [   INDEX_WIDTH-1:0]   flush_index_f1_q;
  pre_word_t                            flush_amount_f1_q;
  logic                                 flush_valid_f2_q;
  logic          [   INDEX_WIDTH-1:0]   flush_index_f2_q;
  pre_word_t                            flush_amount_f2_q;
  counter_word_t                        flush_data_f2_q;
  logic                                 flush_valid_f3_q;
  logic          [   INDEX_WIDTH-1:0]   flush_index_f3_q;
  counter_word_t                        flush_sum_f3_q;
  logic                                 ram_rd_en;
  logic          [   INDEX_WIDTH-1:0]   ram_rd_addr;
  counter_word_t                        ram_rd_data;
  logic                                 ram_wr_en;
  logic          [   INDEX_WIDTH-1:0]   ram_wr_addr;
  counter_word_t                        ram_wr_data;

  // Clear sweep after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (32'(sweep_index_q) == ENTRIES - 1) sweep_active_q <= 1'b0;
    end
  end

  assign init_done = !sweep_active_q;

  // Pick the RAM read: a counter read wins, the flush waits. A counter read
  // of the entry being written takes the written word instead of the RAM.
  logic read_collide;

  assign flush_read   = !sweep_active_q && !read_valid;
  assign read_collide = read_valid && ram_wr_en && (ram_wr_addr == read_index);
  assign ram_rd_en    = (read_valid && !read_collide) || flush_read;
  assign ram_rd_addr  = read_valid ? read_index : flush_index_q;

  // Add events, hand a pre-count to the flush when it is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) pre_count_q[entry] <= '0;
    end else if (!sweep_active_q) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int field = 0; field < FIELDS; field++) begin
          if (flush_read && (32'(flush_index_q) == entry)) begin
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
      if (flush_read) begin
        flush_index_f1_q  <= flush_index_q;
        flush_amount_f1_q <= pre_count_q[flush_index_q];
        flush_index_q     <= (32'(flush_index_q) == ENTRIES - 1) ? '0 : flush_index_q + 1'b1;
      end
    end
  end

  // Flush stage 2: register the RAM word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_f2_q  <= 1'b0;
      flush_index_f2_q  <= '0;
      flush_amount_f2_q <= '0;
      flush_data_f2_q   <= '0;
    end else begin
      flush_valid_f2_q <= flush_valid_f1_q;
      if (flush_valid_f1_q) begin
        flush_index_f2_q  <= flush_index_f1_q;
        flush_amount_f2_q <= flush_amount_f1_q;
        flush_data_f2_q   <= ram_rd_data;
      end
    end
  end

  // Flush stage 3: add, then write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_f3_q  <= 1'b0;
      flush_index_f3_q  <= '0;
      flush_sum_f3_q    <= '0;
    end else begin
      flush_valid_f3_q <= flush_valid_f2_q;
      if (flush_valid_f2_q) begin
        flush_index_f3_q  <= flush_index_f2_q;
        for (int field = 0; field < FIELDS; field++) begin
          flush_sum_f3_q[field] <= flush_data_f2_q[field]
                                   + COUNTER_WIDTH'(flush_amount_f2_q[field]);
        end
      end
    end
  end

  assign ram_wr_en   = sweep_active_q || flush_valid_f3_q;
  assign ram_wr_addr = sweep_active_q ? sweep_index_q : flush_index_f3_q;
  assign ram_wr_data = sweep_active_q ? '0 : flush_sum_f3_q;

  ats_ram_1r1w #(
      .DATA_WIDTH(WORD_WIDTH),
      .DEPTH     (ENTRIES)
  ) u_counter_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Counter read
  // ---------------------------------------------------------------------------
  logic                     read_r1_q;
  logic                     bypass_r1_q;
  logic [COUNTER_WIDTH-1:0] bypass_word_r1_q;
  logic [  INDEX_WIDTH-1:0] read_index_r1_q;
  logic [  FIELD_WIDTH-1:0] read_field_r1_q;
  logic [    PRE_WIDTH-1:0] in_flight;
  logic [    PRE_WIDTH-1:0] in_flight_r1_q;
  logic                     read_r2_q;
  logic [COUNTER_WIDTH-1:0] read_ram_r2_q;
  logic [    PRE_WIDTH-1:0] read_pre_r2_q;
  logic [    PRE_WIDTH-1:0] in_flight_r2_q;
  logic [COUNTER_WIDTH-1:0] read_value_q;

  // Take the amount of a flush of this entry that has not reached the RAM.
  // Flushes of one entry are at least four cycles apart, so at most one of
  // the two stages matches, and a flush in stage 3 is the bypassed write.
  always_comb begin
    in_flight = '0;
    if (flush_valid_f1_q && (flush_index_f1_q == read_index)) begin
      in_flight = flush_amount_f1_q[read_field];
    end
    if (flush_valid_f2_q && (flush_index_f2_q == read_index)) begin
      in_flight = flush_amount_f2_q[read_field];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_r1_q       <= 1'b0;
      bypass_r1_q     <= 1'b0;
      bypass_word_r1_q <= '0;
      read_index_r1_q <= '0;
      read_field_r1_q <= '0;
      in_flight_r1_q  <= '0;
      read_r2_q       <= 1'b0;
      read_ram_r2_q   <= '0;
      read_pre_r2_q   <= '0;
      in_flight_r2_q  <= '0;
      read_value_q    <= '0;
    end else begin
      read_r1_q <= read_valid;
      read_r2_q <= read_r1_q;

      // Capture the address and the flush in flight
      if (read_valid) begin
        bypass_r1_q      <= read_collide;
        bypass_word_r1_q <= ram_wr_data[read_field];
        read_index_r1_q <= read_index;
        read_field_r1_q <= read_field;
        in_flight_r1_q  <= in_flight;
      end

      // Capture the RAM word and the pre-count together
      if (read_r1_q) begin
        read_ram_r2_q  <= bypass_r1_q ? bypass_word_r1_q : ram_rd_data[read_field_r1_q];
        read_pre_r2_q  <= pre_count_q[read_index_r1_q][read_field_r1_q];
        in_flight_r2_q <= in_flight_r1_q;
      end

      // Sum the three parts
      if (read_r2_q) begin
        read_value_q <= read_ram_r2_q + COUNTER_WIDTH'(read_pre_r2_q)
                        + COUNTER_WIDTH'(in_flight_r2_q);
      end
    end
  end

  assign read_value = read_value_q;

endmodule
