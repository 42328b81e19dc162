// FI entry hub transmit checker

module ats_fi_entry_tx_chk
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     sched_hub_entry_valid,
    input ctrl_entry_t                              sched_hub_entry,
    input logic                                     hub_sched_entry_ready,
    input logic                                     credit_hub_entry_valid,
    input ctrl_entry_t                              credit_hub_entry,
    input logic                                     hub_credit_entry_ready,
    input link_state_e [NUM_PLANES-1:0]             link_state,
    input logic        [NUM_PLANES-1:0][MAX_FI-1:0] link_reachable,
    input logic        [NUM_PLANES-1:0]             tx_entry_ready,
    input logic        [NUM_PLANES-1:0]             tx_entry_valid,
    input ctrl_entry_t [NUM_PLANES-1:0]             tx_entry
);

  localparam int unsigned DST_FI_LSB = ENTRY_BODY_WIDTH - FI_ID_WIDTH;

  ats_common_handshake_chk #(
      .WIDTH($bits(ctrl_entry_t))
  ) u_sched_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sched_hub_entry_valid),
      .ready(hub_sched_entry_ready),
      .data (sched_hub_entry)
  );

  ats_common_handshake_chk #(
      .WIDTH($bits(ctrl_entry_t))
  ) u_credit_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(credit_hub_entry_valid),
      .ready(hub_credit_entry_ready),
      .data (credit_hub_entry)
  );

  a_one_plane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tx_entry_valid))
  else $error("fi_entry_tx: entry sent to planes %b", tx_entry_valid);

  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_plane
    a_plane_fit :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_entry_valid[p] |-> tx_entry_ready[p] && link_state[p] == LINK_UP &&
        link_reachable[p][tx_entry[p].body[DST_FI_LSB+:FI_ID_WIDTH]] &&
        32'(tx_entry[p].body[DST_FI_LSB+:FI_ID_WIDTH]) < NUM_FI)
    else $error("fi_entry_tx: entry sent to plane %0d that cannot take it", p);
  end

endmodule
