// Checker binds for the plane link

bind ats_link ats_link_chk u_link_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .frame         (frame),
    .cfg           (cfg),
    .link_pcs_tx   (link_pcs_tx),
    .pcs_link_lock (pcs_link_lock),
    .tx_cell_ready (tx_cell_ready),
    .tx_beat_valid (tx_beat_valid),
    .tx_beat       (tx_beat),
    .tx_entry_valid(tx_entry_valid),
    .tx_entry      (tx_entry),
    .tx_entry_ready(tx_entry_ready),
    .rx_beat_valid (rx_beat_valid),
    .rx_beat       (rx_beat),
    .rx_entry_valid(rx_entry_valid),
    .state         (state),
    .events        (events)
);

bind ats_link_tx ats_link_tx_chk u_link_tx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (state),
    .in_valid_i1  (in_valid_i1),
    .in_slot_i1   (in_slot_i1),
    .in_beat_i1   (in_beat_i1),
    .full_q       (full_q),
    .send_active_q(send_active_q),
    .send_start   (send_start),
    .send_slot_q  (send_slot_q),
    .queue_count_q(queue_count_q),
    .queue_take   (queue_take)
);

bind ats_link_rx ats_link_rx_chk u_link_rx_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cell_good       (cell_good),
    .rx_accept       (rx_accept),
    .deliver_active_q(deliver_active_q),
    .deliver_beat_q  (deliver_beat_q),
    .deliver_slot_q  (deliver_slot_q),
    .store_slot_q    (store_slot_q),
    .cell_r2         (cell_r2)
);

bind ats_link_rx_control ats_link_rx_control_chk u_link_rx_control_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .count_q(count_q),
    .kept   (kept),
    .offered(offered),
    .dropped(dropped),
    .pop    (pop)
);
