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
    .rx_cell_good  (rx_cell_good),
    .rx_entry_valid(rx_entry_valid),
    .state         (state),
    .events        (events)
);

bind ats_link_tx ats_link_tx_chk u_link_tx_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .state            (state),
    .transmit_on      (transmit_on),
    .tx_cell_ready    (tx_cell_ready),
    .intake_take      (intake_take),
    .elastic_full     (elastic_full),
    .elastic_count_q  (elastic_count_q),
    .head_valid       (head_valid),
    .head_sop         (head_sop),
    .send_start       (send_start),
    .send_abort       (send_abort),
    .head_drop        (head_drop),
    .send_active_q    (send_active_q),
    .plan_phase_slot  (plan_phase_slot),
    .plan_control_slot(plan_control_slot),
    .queue_count_q    (queue_count_q),
    .queue_take       (queue_take)
);

bind ats_link_rx ats_link_rx_chk u_link_rx_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .cell_r2   (cell_r2),
    .beat_r2   (beat_r2),
    .cut_r2    (cut_r2),
    .fill_now  (fill_now),
    .pass_now  (pass_now),
    .out_open_q(out_open_q),
    .out_beat_q(out_beat_q),
    .deliver_q (deliver_q)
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
