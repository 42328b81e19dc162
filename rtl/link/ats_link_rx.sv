// Plane link receiver

module ats_link_rx
  import ats_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  pcs_beat_t                        pcs_link_rx,
    input  logic                             pcs_link_lock,
    input  logic                             rx_accept,
    output logic                             rx_lock_r1,
    output logic                             rx_beat_seen_r1,
    output logic       [                1:0] rx_error_count,
    output logic                             control_valid_r3,
    output logic       [CONTROL_CRC_LSB-1:0] control_body_r3,
    output logic                             rx_beat_valid,
    output cell_beat_t                       rx_beat,
    output logic                             rx_cell_good,
    output logic                             cell_received,
    output logic                             control_received
);

  import ats_crc32_pkg::crc32_update256;

  localparam logic [BEAT_INDEX_WIDTH-1:0] LAST_BEAT = BEAT_INDEX_WIDTH'(BEATS_PER_CELL - 1);

  // ---------------------------------------------------------------------------
  // Capture the PCS beat
  // ---------------------------------------------------------------------------
  logic valid_r1;
  logic control_r1;
  logic sop_r1;
  logic [BEAT_WIDTH-1:0] data_r1;
  logic lock_r1;
  logic beat_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_r1 <= 1'b0;
      valid_r1 <= 1'b0;
      control_r1 <= 1'b0;
      sop_r1 <= 1'b0;
    end else begin
      lock_r1 <= pcs_link_lock;
      valid_r1 <= pcs_link_rx.valid;
      control_r1 <= pcs_link_rx.control;
      sop_r1 <= pcs_link_rx.sop;
    end
  end

  always_ff @(posedge clk) begin
    if (pcs_link_rx.valid) data_r1 <= pcs_link_rx.data;
  end

  assign beat_r1 = valid_r1 && lock_r1;
  assign rx_lock_r1 = lock_r1;
  assign rx_beat_seen_r1 = beat_r1;

  // ---------------------------------------------------------------------------
  // Framing from valid, control and sop only
  // ---------------------------------------------------------------------------
  logic in_cell_q;
  logic [BEAT_INDEX_WIDTH-1:0] next_beat_q;
  logic control_in_cell_q;
  logic discard_q;

  logic take_cell;
  logic take_control;
  logic [BEAT_INDEX_WIDTH-1:0] take_beat;
  logic framing_error;
  logic cut;
  logic in_cell_next;
  logic [BEAT_INDEX_WIDTH-1:0] next_beat_next;
  logic control_in_cell_next;
  logic discard_next;

  // A cell may be interrupted by one control beat (the control slot); an
  // idle cycle, a second control beat, a sop or loss of lock cuts it. The
  // rest of a cut cell is dropped quietly until the next sop or idle cycle.
  always_comb begin
    take_cell = 1'b0;
    take_control = 1'b0;
    take_beat = '0;
    framing_error = 1'b0;
    cut = 1'b0;
    in_cell_next = in_cell_q;
    next_beat_next = next_beat_q;
    control_in_cell_next = control_in_cell_q;
    discard_next = discard_q;
    if (!beat_r1) begin
      discard_next = in_cell_q;
      if (in_cell_q) begin
        framing_error = 1'b1;
        cut = 1'b1;
        in_cell_next = 1'b0;
      end
    end else if (control_r1) begin
      take_control = 1'b1;
      if (in_cell_q && control_in_cell_q) begin
        framing_error = 1'b1;
        cut = 1'b1;
        in_cell_next = 1'b0;
        discard_next = 1'b1;
      end else if (in_cell_q) begin
        control_in_cell_next = 1'b1;
      end
    end else if (sop_r1) begin
      framing_error = in_cell_q;
      cut = in_cell_q;
      take_cell = 1'b1;
      take_beat = '0;
      in_cell_next = 1'b1;
      next_beat_next = 3'd1;
      control_in_cell_next = 1'b0;
      discard_next = 1'b0;
    end else if (in_cell_q) begin
      take_cell = 1'b1;
      take_beat = next_beat_q;
      next_beat_next = next_beat_q + 1'b1;
      in_cell_next = (next_beat_q != LAST_BEAT);
    end else if (!discard_q) begin
      framing_error = 1'b1;
      discard_next  = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cell_q <= 1'b0;
      next_beat_q <= '0;
      control_in_cell_q <= 1'b0;
      discard_q <= 1'b0;
    end else begin
      in_cell_q <= in_cell_next;
      next_beat_q <= next_beat_next;
      control_in_cell_q <= control_in_cell_next;
      discard_q <= discard_next;
    end
  end

  logic cell_r2;
  logic control_r2;
  logic [BEAT_INDEX_WIDTH-1:0] beat_r2;
  logic [BEAT_WIDTH-1:0] data_r2;
  logic framing_error_r2;
  logic cut_r2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_r2 <= 1'b0;
      control_r2 <= 1'b0;
      beat_r2 <= '0;
      framing_error_r2 <= 1'b0;
      cut_r2 <= 1'b0;
    end else begin
      cell_r2 <= take_cell;
      control_r2 <= take_control;
      framing_error_r2 <= framing_error;
      cut_r2 <= cut;
      if (take_cell) beat_r2 <= take_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (take_cell || take_control) data_r2 <= data_r1;
  end

  // ---------------------------------------------------------------------------
  // CRC check over the beats as they pass
  // ---------------------------------------------------------------------------
  logic [BEAT_WIDTH-1:0] crc_data;
  logic [31:0] crc_seed;
  logic [31:0] crc_value;
  logic [31:0] run_crc_q;
  logic [31:0] header_crc_q;
  logic [31:0] header_crc;
  logic cell_end;
  logic cell_good;
  logic control_good;

  // One XOR tree serves cell beats and control beats
  always_comb begin
    crc_data = data_r2;
    if (control_r2) begin
      crc_data[CONTROL_CRC_LSB+:32] = '0;
    end else if (beat_r2 == '0) begin
      crc_data[HEADER_CRC_LSB+:32] = '0;
    end
  end

  assign crc_seed = (control_r2 || beat_r2 == '0) ? 32'h0 : run_crc_q;
  assign crc_value = crc32_update256(crc_seed, crc_data);
  assign header_crc = (beat_r2 == '0) ? data_r2[HEADER_CRC_LSB+:32] : header_crc_q;
  assign cell_end = cell_r2 && (beat_r2 == LAST_BEAT);
  assign cell_good = cell_end && (crc_value == header_crc);
  assign control_good = control_r2 && (crc_value == data_r2[CONTROL_CRC_LSB+:32]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_crc_q <= '0;
      header_crc_q <= '0;
    end else begin
      if (cell_r2) run_crc_q <= crc_value;
      if (cell_r2 && beat_r2 == '0) header_crc_q <= data_r2[HEADER_CRC_LSB+:32];
    end
  end

  // ---------------------------------------------------------------------------
  // Delivery: beats pass on as they arrive, and a cut cell is filled up
  // ---------------------------------------------------------------------------
  logic out_open_q;
  logic [BEAT_INDEX_WIDTH-1:0] out_beat_q;
  logic fill_q;
  logic deliver_q;
  logic lost_q;
  logic fill_now;
  logic cell_start;
  logic start_deliver;
  logic start_lost;
  logic pass_now;

  // A cut of the open cell starts the fill in the same cycle. A cell that
  // starts while the fill runs has no room on the output and is lost.
  assign fill_now = fill_q || (cut_r2 && out_open_q);
  assign cell_start = cell_r2 && (beat_r2 == '0);
  assign start_lost = cell_start && fill_now;
  assign start_deliver = cell_start && !fill_now && rx_accept;
  assign pass_now = start_deliver || (!fill_now && cell_r2 && beat_r2 != '0 && deliver_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q <= 1'b0;
      out_beat_q <= '0;
      fill_q <= 1'b0;
      deliver_q <= 1'b0;
      lost_q <= 1'b0;
    end else begin
      if (fill_now) begin
        out_open_q <= (out_beat_q != LAST_BEAT);
        out_beat_q <= out_beat_q + 1'b1;
        fill_q <= (out_beat_q != LAST_BEAT);
      end else if (pass_now) begin
        out_open_q <= (beat_r2 != LAST_BEAT);
        out_beat_q <= beat_r2 + 1'b1;
      end
      if (cell_start) begin
        deliver_q <= start_deliver;
        lost_q <= start_lost;
      end else if (cut_r2 || cell_end) begin
        deliver_q <= 1'b0;
        lost_q <= 1'b0;
      end
    end
  end

  // Errors: a bad or lost cell at its end, a bad control beat
  logic crc_error_r3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_error_r3 <= 1'b0;
      control_valid_r3 <= 1'b0;
      control_received <= 1'b0;
    end else begin
      crc_error_r3 <= (cell_end && (!cell_good || lost_q)) || (control_r2 && !control_good);
      control_valid_r3 <= control_good;
      control_received <= control_good;
    end
  end

  // Take the body of every control beat and let control_valid_r3 say whether
  // it was good, so that the CRC compare does not drive the body's enables
  always_ff @(posedge clk) begin
    if (control_r2) control_body_r3 <= data_r2[CONTROL_CRC_LSB-1:0];
  end

  assign rx_error_count = 2'(framing_error_r2) + 2'(crc_error_r3);

  // Output register
  logic rx_beat_valid_q;
  logic rx_beat_sop_q;
  logic rx_beat_eop_q;
  logic rx_cell_good_q;
  logic [BEAT_WIDTH-1:0] rx_beat_data_q;
  logic cell_received_q;
  logic out_eop;
  logic out_good;

  assign out_eop  = fill_now ? (out_beat_q == LAST_BEAT) : cell_end;
  assign out_good = !fill_now && cell_good && rx_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_beat_valid_q <= 1'b0;
      rx_beat_sop_q   <= 1'b0;
      rx_beat_eop_q   <= 1'b0;
      rx_cell_good_q  <= 1'b0;
      cell_received_q <= 1'b0;
    end else begin
      rx_beat_valid_q <= fill_now || pass_now;
      cell_received_q <= pass_now && out_good;
      if (fill_now || pass_now) begin
        rx_beat_sop_q  <= !fill_now && cell_start;
        rx_beat_eop_q  <= out_eop;
        rx_cell_good_q <= out_good;
      end
    end
  end

  // Filler beats carry whatever the receive register holds
  always_ff @(posedge clk) begin
    if (fill_now || pass_now) rx_beat_data_q <= data_r2;
  end

  assign rx_beat_valid = rx_beat_valid_q;
  assign rx_beat = '{sop: rx_beat_sop_q, eop: rx_beat_eop_q, data: rx_beat_data_q};
  assign rx_cell_good = rx_cell_good_q;
  assign cell_received = cell_received_q;

endmodule
