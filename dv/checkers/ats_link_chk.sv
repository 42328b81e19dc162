// Plane link port checker

module ats_link_chk
  import ats_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input frame_t       frame,
    input link_cfg_t    cfg,
    input pcs_beat_t    link_pcs_tx,
    input logic         pcs_link_lock,
    input logic         tx_cell_ready,
    input logic         tx_beat_valid,
    input cell_beat_t   tx_beat,
    input logic         tx_entry_valid,
    input ctrl_entry_t  tx_entry,
    input logic         tx_entry_ready,
    input logic         rx_beat_valid,
    input cell_beat_t   rx_beat,
    input logic         rx_cell_good,
    input logic         rx_entry_valid,
    input link_state_e  state,
    input link_events_t events
);

  logic [2:0] tx_count_q;
  logic [2:0] rx_count_q;
  logic [2:0] history_q;
  logic rx_gap_q;
  logic tx_rule_broken;

  // The producer rule is an assertion, except in the testbench run that
  // breaks it on purpose and counts what this checker finds
  bit producer_test;
  int unsigned producer_faults;

  initial begin
    producer_test   = $test$plusargs("link_producer_test");
    producer_faults = 0;
  end

  // Beat positions of the producer and of the delivered cells
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_count_q <= '0;
      rx_count_q <= '0;
      history_q  <= '0;
      rx_gap_q   <= 1'b0;
    end else begin
      if (tx_beat_valid) begin
        tx_count_q <= tx_beat.eop ? 3'd0 : tx_count_q + 3'd1;
      end else if (tx_count_q != '0 && !frame.control_slot) begin
        tx_count_q <= '0;
      end
      if (rx_beat_valid) rx_count_q <= rx_count_q + 3'd1;
      if (rx_beat_valid && rx_beat.eop) begin
        rx_gap_q <= 1'b0;
      end else if (!rx_beat_valid && rx_count_q != '0) begin
        rx_gap_q <= 1'b1;
      end
      history_q <= (history_q == 3'd7) ? history_q : history_q + 3'd1;
    end
  end

  // Producer: a cell starts while ready, and its beats follow on
  // consecutive cycles, the control slot excepted, with sop and eop in place
  always_comb begin
    tx_rule_broken = 1'b0;
    if (state == LINK_UP) begin
      if (tx_beat_valid && tx_count_q == '0 && !tx_cell_ready) tx_rule_broken = 1'b1;
      if (!tx_beat_valid && tx_count_q != '0 && !frame.control_slot) tx_rule_broken = 1'b1;
      if (tx_beat_valid && tx_beat.sop != (tx_count_q == 3'd0)) tx_rule_broken = 1'b1;
      if (tx_beat_valid && tx_beat.eop != (tx_count_q == 3'd7)) tx_rule_broken = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && producer_test && tx_rule_broken) begin
      producer_faults <= producer_faults + 1;
      $display("link: producer rule broken at beat %0d (counted)", tx_count_q);
    end
  end

  a_tx_producer_rule :
  assert property (@(posedge clk) disable iff (!rst_n || producer_test) !tx_rule_broken)
  else $error("link: producer rule broken at beat %0d (ready %0b, valid %0b, sop %0b, eop %0b)",
              $sampled(tx_count_q), $sampled(tx_cell_ready), $sampled(tx_beat_valid),
              $sampled(tx_beat.sop), $sampled(tx_beat.eop));

  a_ready_only_up :
  assert property (@(posedge clk) disable iff (!rst_n) state != LINK_UP |-> !tx_cell_ready)
  else $error("link: tx_cell_ready while not UP");

  // Check the entry handshake only while UP. The link takes and discards
  // entries while it is not UP, so a producer may withdraw one when the link
  // leaves UP.
  ats_common_handshake_chk #(
      .WIDTH($bits(ctrl_entry_t))
  ) u_tx_entry_chk (
      .clk  (clk),
      .rst_n(rst_n && state == LINK_UP),
      .valid(tx_entry_valid),
      .ready(tx_entry_ready),
      .data (tx_entry)
  );

  // Wire
  a_wire_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      link_pcs_tx.valid
  ) && (!link_pcs_tx.valid || !$isunknown(
      {link_pcs_tx.control, link_pcs_tx.sop}
  )))
  else $error("link: unknown beat flags on the wire");

  a_control_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_pcs_tx.valid && link_pcs_tx.control |-> link_pcs_tx.sop)
  else $error("link: control beat without sop");

  a_control_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame.control_slot && history_q == 3'd7 && $past(
      pcs_link_lock, 3
  ) && $past(
      cfg.enable, 2
  ) |-> link_pcs_tx.valid && link_pcs_tx.control)
  else $error("link: no control beat in the control slot");

  a_silent_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) history_q == 3'd7 && (!$past(
      pcs_link_lock, 3
  ) || !$past(
      cfg.enable, 2
  )) |-> !link_pcs_tx.valid)
  else $error("link: beat sent while disabled or unlocked");

  a_cell_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_pcs_tx.valid && !link_pcs_tx.control && link_pcs_tx.sop |->
      frame.data_slot && frame.data_slot_index[2:0] == cfg.link_id[2:0])
  else $error("link: cell started outside the phase slot");

  a_cell_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_pcs_tx.valid && !link_pcs_tx.control |-> $past(
      state, 2
  ) == LINK_UP)
  else $error("link: cell beat sent while not UP");

  a_extra_control_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_pcs_tx.valid && link_pcs_tx.control && !frame.control_slot |-> $past(
      state, 2
  ) == LINK_UP)
  else $error("link: extra control beat while not UP");

  // Delivered cells
  a_rx_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_beat_valid |-> rx_beat.sop == (rx_count_q == 3'd0))
  else $error("link: delivered sop on beat %0d", rx_count_q);

  a_rx_eop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_beat_valid |-> rx_beat.eop == (rx_count_q == 3'd7))
  else $error("link: delivered eop on beat %0d", rx_count_q);

  a_rx_one_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_gap_q && rx_count_q != '0 |-> rx_beat_valid)
  else $error("link: more than one gap inside a delivered cell");

  a_rx_good_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_beat_valid && rx_beat.eop |-> !$isunknown(rx_cell_good))
  else $error("link: unknown rx_cell_good at the last beat");

  a_cell_received :
  assert property (@(posedge clk) disable iff (!rst_n)
      events.cell_received == (rx_beat_valid && rx_beat.eop && rx_cell_good))
  else $error("link: cell_received disagrees with the delivered cells");

  a_rx_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rx_beat_valid, rx_entry_valid}))
  else $error("link: unknown receive valid");

  // State
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {LINK_DOWN, LINK_TRAINING, LINK_UP})
  else $error("link: illegal state");

  a_up_after_training :
  assert property (@(posedge clk) disable iff (!rst_n) state == LINK_UP && $past(
      state
  ) != LINK_UP |-> $past(
      state
  ) == LINK_TRAINING)
  else $error("link: UP without TRAINING");

  a_down_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) state == LINK_DOWN && $past(
      state
  ) != LINK_DOWN |-> (state == LINK_DOWN) [* FRAME_CYCLES])
  else $error("link: left DOWN within a frame");

  a_up_needs_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != LINK_DOWN && history_q == 3'd7 |-> $past(
      pcs_link_lock, 2
  ) && $past(
      cfg.enable
  ))
  else $error("link: not DOWN two cycles after loss of lock or one after disable");

  a_went_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_q != '0 |-> events.went_up == (state == LINK_UP && $past(
      state
  ) != LINK_UP))
  else $error("link: went_up disagrees with the state");

  a_went_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_q != '0 |-> events.went_down == (state == LINK_DOWN && $past(
      state
  ) == LINK_UP))
  else $error("link: went_down disagrees with the state");

endmodule
