// Plane link

module ats_link
  import ats_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  frame_t         frame,
    input  link_cfg_t      cfg,
    output pcs_beat_t      link_pcs_tx,
    input  pcs_beat_t      pcs_link_rx,
    input  logic           pcs_link_lock,
    output logic           tx_cell_ready,
    input  logic           tx_beat_valid,
    input  cell_beat_t     tx_beat,
    input  logic           tx_entry_valid,
    input  ctrl_entry_t    tx_entry,
    output logic           tx_entry_ready,
    input  link_local_t    tx_local,
    output logic           rx_beat_valid,
    output cell_beat_t     rx_beat,
    output logic           rx_cell_good,
    output logic           rx_entry_valid,
    output ctrl_entry_t    rx_entry,
    output link_local_t    rx_local,
    output peer_identity_t peer,
    output link_state_e    state,
    output link_events_t   events
);

  localparam int unsigned ERROR_PENDING_WIDTH = 4;

  link_state_e state_q;
  logic rx_accept;
  logic rx_lock_r1;
  logic rx_beat_seen_r1;
  logic [1:0] rx_error_count;
  logic control_valid_r3;
  logic [CONTROL_CRC_LSB-1:0] control_body_r3;
  logic rx_hello_valid;
  hello_body_t rx_hello;
  logic peer_up;
  logic went_up;
  logic went_down;
  logic crc_limit;
  logic cell_sent;
  logic control_sent;
  logic cell_received;
  logic control_received;
  logic entry_dropped;

  assign peer_up = (rx_hello.state == LINK_UP);

  ats_link_tx u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame         (frame),
      .cfg           (cfg),
      .state         (state_q),
      .peer_up       (peer_up),
      .rx_lock_r1    (rx_lock_r1),
      .link_pcs_tx   (link_pcs_tx),
      .tx_cell_ready (tx_cell_ready),
      .tx_beat_valid (tx_beat_valid),
      .tx_beat       (tx_beat),
      .tx_entry_valid(tx_entry_valid),
      .tx_entry      (tx_entry),
      .tx_entry_ready(tx_entry_ready),
      .tx_local      (tx_local),
      .cell_sent     (cell_sent),
      .control_sent  (control_sent)
  );

  ats_link_rx u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .pcs_link_rx     (pcs_link_rx),
      .pcs_link_lock   (pcs_link_lock),
      .rx_accept       (rx_accept),
      .rx_lock_r1      (rx_lock_r1),
      .rx_beat_seen_r1 (rx_beat_seen_r1),
      .rx_error_count  (rx_error_count),
      .control_valid_r3(control_valid_r3),
      .control_body_r3 (control_body_r3),
      .rx_beat_valid   (rx_beat_valid),
      .rx_beat         (rx_beat),
      .rx_cell_good    (rx_cell_good),
      .cell_received   (cell_received),
      .control_received(control_received)
  );

  ats_link_rx_control u_rx_control (
      .clk             (clk),
      .rst_n           (rst_n),
      .control_valid_r3(control_valid_r3),
      .control_body_r3 (control_body_r3),
      .rx_accept       (rx_accept),
      .state           (state_q),
      .rx_hello_valid  (rx_hello_valid),
      .rx_hello        (rx_hello),
      .rx_entry_valid  (rx_entry_valid),
      .rx_entry        (rx_entry),
      .rx_local        (rx_local),
      .peer            (peer),
      .entry_dropped   (entry_dropped)
  );

  ats_link_state u_state (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .rx_lock_r1     (rx_lock_r1),
      .rx_beat_seen_r1(rx_beat_seen_r1),
      .rx_error_count (rx_error_count),
      .rx_hello_valid (rx_hello_valid),
      .rx_hello       (rx_hello),
      .state          (state_q),
      .rx_accept      (rx_accept),
      .went_up        (went_up),
      .went_down      (went_down),
      .crc_limit      (crc_limit)
  );

  assign state = state_q;

  // Spread up to two errors a cycle into one pulse per error
  logic [ERROR_PENDING_WIDTH-1:0] error_pending_q;
  logic [  ERROR_PENDING_WIDTH:0] error_sum;

  assign error_sum = (ERROR_PENDING_WIDTH + 1)'(error_pending_q) +
      (ERROR_PENDING_WIDTH + 1)'(rx_error_count) - (ERROR_PENDING_WIDTH + 1)'(error_pending_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_pending_q <= '0;
    end else begin
      if (rx_error_count != '0 || error_pending_q != '0) begin
        error_pending_q <= error_sum[ERROR_PENDING_WIDTH] ? '1 : error_sum[ERROR_PENDING_WIDTH-1:0];
      end
    end
  end

  assign events = '{
          cell_sent: cell_sent,
          control_sent: control_sent,
          cell_received: cell_received,
          control_received: control_received,
          crc_error: (error_pending_q != '0),
          went_down: went_down,
          went_up: went_up,
          entry_dropped: entry_dropped,
          crc_limit: crc_limit
      };

endmodule
