// Plane link state

module ats_link_state
  import ats_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    // Only the enable, peer check and error limit fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_cfg_t         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              rx_lock_r1,
    input  logic              rx_beat_seen_r1,
    input  logic        [1:0] rx_error_count,
    input  logic              rx_hello_valid,
    // The identity check reads the state, node and plane fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input  hello_body_t       rx_hello,
    /* verilator lint_on UNUSEDSIGNAL */
    output link_state_e       state,
    output logic              rx_accept,
    output logic              went_up,
    output logic              went_down,
    output logic              crc_limit
);

  localparam int unsigned SILENCE_WIDTH = 6;
  localparam int unsigned HOLD_WIDTH = 6;
  localparam logic [SILENCE_WIDTH-1:0] SILENCE_LAST = SILENCE_WIDTH'(LINK_SILENCE_LIMIT - 1);
  localparam logic [HOLD_WIDTH-1:0] HOLD_LAST = HOLD_WIDTH'(FRAME_CYCLES - 1);
  localparam int unsigned WINDOW_BUCKETS = 8;
  localparam int unsigned BUCKET_LENGTH_WIDTH = 14;
  localparam int unsigned ERROR_SUM_WIDTH = 9;

  link_state_e state_q;
  link_state_e state_next;
  logic [HOLD_WIDTH-1:0] hold_q;
  logic hold_done_q;
  logic [SILENCE_WIDTH-1:0] silence_q;
  logic silence_trip;
  logic crc_trip;
  logic [1:0] hello_count_q;
  logic hello_good;
  logic down_cause;
  logic live;
  logic went_up_q;
  logic went_down_q;

  // Silence: 48 cycles without a beat
  assign silence_trip = (silence_q == SILENCE_LAST) && !rx_beat_seen_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      silence_q <= '0;
    end else begin
      if (!live || rx_beat_seen_r1) begin
        silence_q <= '0;
      end else if (silence_q != SILENCE_LAST) begin
        silence_q <= silence_q + 1'b1;
      end
    end
  end

  // CRC error window, slid in eight buckets. The sum covers the open bucket
  // and the eight before it, so any run of crc_error_window cycles is inside
  // it and no error older than nine buckets is counted.
  logic [BUCKET_LENGTH_WIDTH-1:0] bucket_length_q;
  logic [BUCKET_LENGTH_WIDTH-1:0] bucket_age_q;
  logic [ERROR_SUM_WIDTH-1:0] bucket_q[WINDOW_BUCKETS+1];
  logic [ERROR_SUM_WIDTH-1:0] window_sum_q;
  logic [ERROR_SUM_WIDTH-1:0] error_sum;
  logic bucket_last;

  // Bucket length, crc_error_window / 8 rounded up, with 0 read as 65,536
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_length_q <= BUCKET_LENGTH_WIDTH'(1);
    end else begin
      if (cfg.crc_error_window == '0) begin
        bucket_length_q <= BUCKET_LENGTH_WIDTH'(17'h1_0000 >> 3);
      end else begin
        bucket_length_q <= BUCKET_LENGTH_WIDTH'((17'(cfg.crc_error_window) + 17'd7) >> 3);
      end
    end
  end

  assign bucket_last = (bucket_age_q >= bucket_length_q - 1'b1);
  assign error_sum = window_sum_q + ERROR_SUM_WIDTH'(rx_error_count);
  assign crc_trip = (cfg.crc_error_limit != '0) && (rx_error_count != '0) &&
      (error_sum >= ERROR_SUM_WIDTH'(cfg.crc_error_limit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_age_q <= '0;
      window_sum_q <= '0;
      for (int b = 0; b <= WINDOW_BUCKETS; b++) bucket_q[b] <= '0;
    end else begin
      if (!live || cfg.crc_error_limit == '0) begin
        bucket_age_q <= '0;
        window_sum_q <= '0;
        for (int b = 0; b <= WINDOW_BUCKETS; b++) bucket_q[b] <= '0;
      end else if (bucket_last) begin
        bucket_age_q <= '0;
        window_sum_q <= error_sum - bucket_q[WINDOW_BUCKETS];
        bucket_q[0] <= ERROR_SUM_WIDTH'(rx_error_count);
        for (int b = 1; b <= WINDOW_BUCKETS; b++) bucket_q[b] <= bucket_q[b-1];
      end else begin
        bucket_age_q <= bucket_age_q + 1'b1;
        if (rx_error_count != '0) begin
          window_sum_q <= error_sum;
          bucket_q[0]  <= bucket_q[0] + ERROR_SUM_WIDTH'(rx_error_count);
        end
      end
    end
  end

  // Hello check
  assign hello_good = rx_hello_valid &&
      (rx_hello.state == LINK_TRAINING || rx_hello.state == LINK_UP) &&
      (!cfg.check_peer ||
       (rx_hello.node_id == cfg.expect_node_id && rx_hello.plane_id == cfg.expect_plane_id));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hello_count_q <= '0;
    end else begin
      if (state_q != LINK_TRAINING) begin
        hello_count_q <= '0;
      end else if (rx_hello_valid) begin
        hello_count_q <= hello_good ? hello_count_q + 1'b1 : '0;
      end
    end
  end

  // Minimum time DOWN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      hold_done_q <= 1'b1;
    end else begin
      if (state_next == LINK_DOWN && state_q != LINK_DOWN) begin
        hold_q <= '0;
        hold_done_q <= 1'b0;
      end else if (!hold_done_q) begin
        hold_q <= hold_q + 1'b1;
        hold_done_q <= (hold_q == HOLD_LAST - 1'b1);
      end
    end
  end

  // Transitions
  assign live = (state_q != LINK_DOWN);
  assign down_cause = !cfg.enable || !rx_lock_r1 || silence_trip || crc_trip;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      LINK_DOWN: begin
        if (hold_done_q && cfg.enable && rx_lock_r1) state_next = LINK_TRAINING;
      end
      LINK_TRAINING: begin
        if (down_cause) begin
          state_next = LINK_DOWN;
        end else if (hello_good && hello_count_q == 2'd1) begin
          state_next = LINK_UP;
        end
      end
      LINK_UP: begin
        if (down_cause) state_next = LINK_DOWN;
      end
      default: state_next = LINK_DOWN;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LINK_DOWN;
    end else begin
      if (state_next != state_q) state_q <= state_next;
    end
  end

  // Flag the first cycle of UP, of DOWN after UP, and of DOWN on the CRC
  // error limit from UP or TRAINING
  logic crc_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      went_up_q   <= 1'b0;
      went_down_q <= 1'b0;
      crc_limit_q <= 1'b0;
    end else begin
      went_up_q   <= (state_next == LINK_UP) && (state_q != LINK_UP);
      went_down_q <= (state_next == LINK_DOWN) && (state_q == LINK_UP);
      crc_limit_q <= (state_next == LINK_DOWN) && (state_q != LINK_DOWN) && crc_trip;
    end
  end

  assign state = state_q;
  assign went_up = went_up_q;
  assign went_down = went_down_q;
  assign crc_limit = crc_limit_q;
  assign rx_accept = (state_q == LINK_UP) || (state_q == LINK_TRAINING && hello_count_q != '0);

endmodule
