// Known-output check of the plane link netlist

// The valid flag is the top bit of the PCS beat, and the netlist has the beat
// as a plain vector, so the bit is taken by position.
bind ats_link ats_gate_known_chk #(
    .WIDTH(5 + $bits(ats_pkg::link_state_e) + $bits(ats_pkg::link_events_t)),
    .NAME ("ats_link")
) u_gate_known_chk (
    .clk(clk),
    .rst_n(rst_n),
    .controls({
      link_pcs_tx[$bits(ats_pkg::pcs_beat_t)-1],
      tx_cell_ready,
      tx_entry_ready,
      rx_beat_valid,
      rx_entry_valid,
      state,
      events
    })
);
