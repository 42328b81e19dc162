// FI entry hub, receive side

module ats_fi_entry_rx
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int FIFO_DEPTH = 4
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic        [FI_ID_WIDTH-1:0]                  node_id,
    input  logic        [ NUM_PLANES-1:0]                  rx_entry_valid,
    input  ctrl_entry_t [ NUM_PLANES-1:0]                  rx_entry,
    output logic                                           hub_sched_entry_valid,
    output ctrl_entry_t                                    hub_sched_entry,
    output logic                                           hub_credit_entry_valid,
    output ctrl_entry_t                                    hub_credit_entry,
    output logic                                           hub_egress_cut_valid,
    output mcast_cut_t                                     hub_egress_cut,
    // sessions
    input  logic        [     NUM_FI-1:0]                  session_open,
    output logic                                           hub_session_entry_valid,
    output logic        [FI_ID_WIDTH-1:0]                  hub_session_entry_source,
    output logic                                           hub_session_entry_ack,
    output logic                                           hub_session_entry_up,
    output logic        [            1:0]                  hub_session_other_valid,
    output logic        [            1:0][FI_ID_WIDTH-1:0] hub_session_other_source,
    output logic        [            1:0]                  event_session_drop,
    output logic        [ NUM_PLANES-1:0]                  event_foreign,
    output logic        [ NUM_PLANES-1:0]                  event_overflow
);

  localparam int unsigned INDEX_WIDTH = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;
  localparam int unsigned DST_FI_LSB = ENTRY_BODY_WIDTH - FI_ID_WIDTH;
  localparam int unsigned SRC_FI_LSB = DST_FI_LSB - FI_ID_WIDTH;
  localparam int unsigned CUT_FIFO_DEPTH = 2;

  logic [NUM_PLANES-1:0] to_sched;
  logic [NUM_PLANES-1:0] to_credit;
  logic [NUM_PLANES-1:0] to_cut;
  logic [NUM_PLANES-1:0] sched_in_ready;
  logic [NUM_PLANES-1:0] credit_in_ready;
  logic [NUM_PLANES-1:0] sched_fifo_valid;
  logic [NUM_PLANES-1:0] credit_fifo_valid;
  ctrl_entry_t [NUM_PLANES-1:0] sched_fifo_entry;
  ctrl_entry_t [NUM_PLANES-1:0] credit_fifo_entry;
  logic [NUM_PLANES-1:0] sched_out_valid;
  logic [NUM_PLANES-1:0] credit_out_valid;
  ctrl_entry_t [NUM_PLANES-1:0] sched_out_entry;
  ctrl_entry_t [NUM_PLANES-1:0] credit_out_entry;
  logic [NUM_PLANES-1:0] sched_gnt;
  logic [NUM_PLANES-1:0] credit_gnt;
  // The one-hot grants choose the heads, so these indexes are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INDEX_WIDTH-1:0] sched_gnt_index;
  logic [INDEX_WIDTH-1:0] credit_gnt_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sched_gnt_valid;
  logic credit_gnt_valid;
  logic [NUM_PLANES-1:0] cut_in_ready;
  logic [NUM_PLANES-1:0] cut_out_valid;
  ctrl_entry_t [NUM_PLANES-1:0] cut_out_entry;
  logic [NUM_PLANES-1:0] cut_gnt;
  logic [INDEX_WIDTH-1:0] cut_gnt_index;
  logic cut_gnt_valid;

  // Sort each plane's entries by type and destination
  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      logic mine;
      mine = rx_entry_valid[p] && (rx_entry[p].body[DST_FI_LSB+:FI_ID_WIDTH] == node_id);
      to_sched[p] = mine && (rx_entry[p].entry_type == ENTRY_GRANT);
      to_cut[p] = mine && rx_entry[p].entry_type == ENTRY_DISCARD &&
          rx_entry[p].body[ENTRY_PAYLOAD_WIDTH-1];
      to_credit[p] = mine && (rx_entry[p].entry_type == ENTRY_REQUEST ||
                              rx_entry[p].entry_type == ENTRY_STATUS ||
                              (rx_entry[p].entry_type == ENTRY_DISCARD && !to_cut[p]));
    end
  end

  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_plane
    // An entry that finds its FIFO empty is offered to the merge at once,
    // and enters the FIFO only when the merge passes it over. The FIFO
    // writes its free entry in every cycle, so that the merge is off the
    // write enable of its words.
    assign sched_out_valid[p] = sched_fifo_valid[p] || to_sched[p];
    assign sched_out_entry[p] = sched_fifo_valid[p] ? sched_fifo_entry[p] : rx_entry[p];
    assign credit_out_valid[p] = credit_fifo_valid[p] || to_credit[p];
    assign credit_out_entry[p] = credit_fifo_valid[p] ? credit_fifo_entry[p] : rx_entry[p];

    /* verilator lint_off PINCONNECTEMPTY */
    // The FIFO fill levels are not needed
    ats_fifo_flop #(
        .WIDTH           ($bits(ctrl_entry_t)),
        .DEPTH           (FIFO_DEPTH),
        .WRITE_WHILE_ROOM(1'b1)
    ) u_sched_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (to_sched[p] && (sched_fifo_valid[p] || !sched_gnt[p])),
        .in_ready (sched_in_ready[p]),
        .in_data  (rx_entry[p]),
        .out_valid(sched_fifo_valid[p]),
        .out_ready(sched_gnt[p] && sched_fifo_valid[p]),
        .out_data (sched_fifo_entry[p]),
        .count    ()
    );

    ats_fifo_flop #(
        .WIDTH           ($bits(ctrl_entry_t)),
        .DEPTH           (FIFO_DEPTH),
        .WRITE_WHILE_ROOM(1'b1)
    ) u_credit_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (to_credit[p] && (credit_fifo_valid[p] || !credit_gnt[p])),
        .in_ready (credit_in_ready[p]),
        .in_data  (rx_entry[p]),
        .out_valid(credit_fifo_valid[p]),
        .out_ready(credit_gnt[p] && credit_fifo_valid[p]),
        .out_data (credit_fifo_entry[p]),
        .count    ()
    );

    ats_fifo_flop #(
        .WIDTH($bits(ctrl_entry_t)),
        .DEPTH(CUT_FIFO_DEPTH)
    ) u_cut_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (to_cut[p]),
        .in_ready (cut_in_ready[p]),
        .in_data  (rx_entry[p]),
        .out_valid(cut_out_valid[p]),
        .out_ready(cut_gnt[p]),
        .out_data (cut_out_entry[p]),
        .count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Merge the planes in round robin
  ats_arb_rr #(
      .N(NUM_PLANES)
  ) u_sched_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (sched_out_valid),
      .advance  (1'b1),
      .gnt      (sched_gnt),
      .gnt_index(sched_gnt_index),
      .gnt_valid(sched_gnt_valid)
  );

  ats_arb_rr #(
      .N(NUM_PLANES)
  ) u_credit_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (credit_out_valid),
      .advance  (1'b1),
      .gnt      (credit_gnt),
      .gnt_index(credit_gnt_index),
      .gnt_valid(credit_gnt_valid)
  );

  ats_arb_rr #(
      .N(NUM_PLANES)
  ) u_cut_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (cut_out_valid),
      .advance  (1'b1),
      .gnt      (cut_gnt),
      .gnt_index(cut_gnt_index),
      .gnt_valid(cut_gnt_valid)
  );

  logic sched_valid_q;
  logic credit_valid_q;
  ctrl_entry_t sched_entry_q;
  ctrl_entry_t credit_entry_q;
  logic [NUM_PLANES-1:0] foreign_q;
  logic [NUM_PLANES-1:0] overflow_q;
  logic [MAX_FI-1:0] open_padded;
  logic [NUM_PLANES-1:0] sched_head_pass;
  logic [NUM_PLANES-1:0] credit_head_pass;
  logic sched_pass_q;
  logic credit_pass_q;

  // Session filter: an entry other than a session entry passes only from a
  // peer whose session is UP. It is applied to each FIFO head beside the
  // merge, so that a passed entry leaves with the merge's register.
  assign open_padded = MAX_FI'(session_open);

  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      sched_head_pass[p] = sched_out_entry[p].body[ENTRY_FLAGS_LSB+:2] == '0 &&
          open_padded[sched_out_entry[p].body[SRC_FI_LSB+:FI_ID_WIDTH]];
      credit_head_pass[p] = credit_out_entry[p].body[ENTRY_FLAGS_LSB+:2] == '0 &&
          open_padded[credit_out_entry[p].body[SRC_FI_LSB+:FI_ID_WIDTH]];
    end
  end

  // Take the chosen heads by the one-hot grants
  ctrl_entry_t sched_chosen;
  ctrl_entry_t credit_chosen;

  always_comb begin
    sched_chosen  = '0;
    credit_chosen = '0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      sched_chosen  = sched_chosen | ({$bits(ctrl_entry_t){sched_gnt[p]}} & sched_out_entry[p]);
      credit_chosen = credit_chosen | ({$bits(ctrl_entry_t){credit_gnt[p]}} & credit_out_entry[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_valid_q <= 1'b0;
      credit_valid_q <= 1'b0;
      sched_pass_q <= 1'b0;
      credit_pass_q <= 1'b0;
      foreign_q <= '0;
      overflow_q <= '0;
    end else begin
      sched_valid_q <= sched_gnt_valid;
      credit_valid_q <= credit_gnt_valid;
      sched_pass_q <= (sched_gnt & sched_head_pass) != '0;
      credit_pass_q <= (credit_gnt & credit_head_pass) != '0;
      foreign_q <= rx_entry_valid & ~to_sched & ~to_credit & ~to_cut;
      overflow_q <= (to_sched & ~sched_in_ready) | (to_credit & ~credit_in_ready) |
          (to_cut & ~cut_in_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (sched_gnt_valid) sched_entry_q <= sched_chosen;
    if (credit_gnt_valid) credit_entry_q <= credit_chosen;
  end

  // Session entries go to the session unit, and the other entries are
  // reported to it by source
  logic [FI_ID_WIDTH-1:0] sched_source;
  logic [FI_ID_WIDTH-1:0] credit_source;
  logic credit_session;
  logic credit_flagged;
  logic sched_flagged;
  logic sched_pass;
  logic credit_pass;
  logic session_valid_q;
  logic session_ack_q;
  logic session_up_q;
  logic [1:0] other_valid_q;
  logic [1:0] session_drop_q;
  logic [FI_ID_WIDTH-1:0] session_source_q;
  logic [1:0][FI_ID_WIDTH-1:0] other_source_q;

  assign sched_source = sched_entry_q.body[SRC_FI_LSB+:FI_ID_WIDTH];
  assign credit_source = credit_entry_q.body[SRC_FI_LSB+:FI_ID_WIDTH];
  assign credit_session = session_entry(credit_entry_q);
  // Flag bits on any other entry make it malformed
  assign credit_flagged = credit_entry_q.body[ENTRY_FLAGS_LSB+:2] != '0;
  assign sched_flagged = sched_entry_q.body[ENTRY_FLAGS_LSB+:2] != '0;
  assign sched_pass = sched_valid_q && sched_pass_q;
  assign credit_pass = credit_valid_q && credit_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_valid_q <= 1'b0;
      other_valid_q   <= '0;
      session_drop_q  <= '0;
    end else begin
      session_valid_q <= credit_valid_q && credit_session;
      other_valid_q <= {sched_valid_q && !sched_flagged, credit_valid_q && !credit_flagged};
      session_drop_q <= {
        sched_valid_q && !sched_pass, credit_valid_q && !credit_session && !credit_pass
      };
    end
  end

  always_ff @(posedge clk) begin
    if (credit_valid_q) begin
      session_source_q   <= credit_source;
      session_ack_q      <= credit_entry_q.body[ENTRY_FLAGS_LSB+1];
      session_up_q       <= credit_entry_q.body[ENTRY_FLAGS_LSB+2];
    end
    other_source_q <= {sched_source, credit_source};
  end

  assign hub_sched_entry_valid = sched_pass;
  assign hub_sched_entry = sched_entry_q;
  assign hub_credit_entry_valid = credit_pass;
  assign hub_credit_entry = credit_entry_q;
  assign hub_session_entry_valid = session_valid_q;
  assign hub_session_entry_source = session_source_q;
  assign hub_session_entry_ack = session_ack_q;
  assign hub_session_entry_up = session_up_q;
  assign hub_session_other_valid = other_valid_q;
  assign hub_session_other_source = other_source_q;
  // Multicast cuts from a peer whose session is UP go to the egress
  logic cut_valid_q;
  logic cut_out_q;
  mcast_cut_t cut_q;
  // Only the source, class and payload fields of a cut are kept
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_entry_t cut_entry_q;
  addr_entry_t cut_body;
  mcast_discard_payload_t cut_payload;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_valid_q <= 1'b0;
      cut_out_q   <= 1'b0;
    end else begin
      cut_valid_q <= cut_gnt_valid;
      cut_out_q   <= cut_valid_q && cut_body.flags[1:0] == '0 && open_padded[cut_body.src_fi];
    end
  end

  assign cut_body = addr_entry_t'(cut_entry_q.body);
  assign cut_payload = mcast_discard_payload_t'(cut_body.payload);

  always_ff @(posedge clk) begin
    if (cut_gnt_valid) cut_entry_q <= cut_out_entry[cut_gnt_index];
    if (cut_valid_q) begin
      cut_q.src_fi        <= cut_body.src_fi;
      cut_q.traffic_class <= cut_body.traffic_class;
      cut_q.plane         <= cut_payload.plane;
      cut_q.seq_first     <= cut_payload.seq_first;
      cut_q.seq_cut       <= cut_payload.seq_cut;
    end
  end

  assign hub_egress_cut_valid = cut_out_q;
  assign hub_egress_cut = cut_q;
  assign event_session_drop = session_drop_q;
  assign event_foreign = foreign_q;
  assign event_overflow = overflow_q;

endmodule
