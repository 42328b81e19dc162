// FI entry hub, transmit side

module ats_fi_entry_tx
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic        [FI_ID_WIDTH-1:0]             node_id,
    input  logic                                      sched_hub_entry_valid,
    input  ctrl_entry_t                               sched_hub_entry,
    output logic                                      hub_sched_entry_ready,
    input  logic                                      credit_hub_entry_valid,
    input  ctrl_entry_t                               credit_hub_entry,
    output logic                                      hub_credit_entry_ready,
    input  logic                                      session_hub_entry_valid,
    input  ctrl_entry_t                               session_hub_entry,
    output logic                                      hub_session_entry_ready,
    // The source field of a cut is filled in here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                      spray_hub_cut_valid,
    input  mcast_cut_t                                spray_hub_cut,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [     NUM_FI-1:0]             session_open,
    input  link_state_e [ NUM_PLANES-1:0]             link_state,
    input  logic        [ NUM_PLANES-1:0][MAX_FI-1:0] link_reachable,
    input  logic        [ NUM_PLANES-1:0]             tx_entry_ready,
    output logic        [ NUM_PLANES-1:0]             tx_entry_valid,
    output ctrl_entry_t [ NUM_PLANES-1:0]             tx_entry,
    output logic                                      event_no_plane,
    output logic                                      event_cut_drop
);

  localparam int unsigned INPUT_DEPTH = 2;
  localparam int unsigned INDEX_WIDTH = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;
  localparam int unsigned DST_FI_LSB = ENTRY_BODY_WIDTH - FI_ID_WIDTH;
  localparam int unsigned FI_INDEX_WIDTH = $clog2(NUM_FI);

  // Input FIFOs, so the sources see a registered ready
  logic sched_valid;
  logic credit_valid;
  logic session_valid;
  logic sched_take;
  logic credit_take;
  logic session_take;
  logic sched_fifo_valid;
  logic credit_fifo_valid;
  ctrl_entry_t sched_fifo_entry;
  ctrl_entry_t credit_fifo_entry;
  ctrl_entry_t sched_entry;
  ctrl_entry_t credit_entry;
  ctrl_entry_t session_entry_in;

  // A scheduler entry that finds its FIFO empty is offered to the route stage
  // at once, and enters the FIFO only when the route stage does not take it
  assign sched_valid = sched_fifo_valid || (sched_hub_entry_valid && hub_sched_entry_ready);
  assign sched_entry = sched_fifo_valid ? sched_fifo_entry : sched_hub_entry;
  assign credit_valid = credit_fifo_valid || (credit_hub_entry_valid && hub_credit_entry_ready);
  assign credit_entry = credit_fifo_valid ? credit_fifo_entry : credit_hub_entry;

  /* verilator lint_off PINCONNECTEMPTY */
  // The FIFO fill levels are not needed
  ats_fifo_flop #(
      .WIDTH($bits(ctrl_entry_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_sched_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sched_hub_entry_valid && (sched_fifo_valid || !sched_take)),
      .in_ready (hub_sched_entry_ready),
      .in_data  (sched_hub_entry),
      .out_valid(sched_fifo_valid),
      .out_ready(sched_take && sched_fifo_valid),
      .out_data (sched_fifo_entry),
      .count    ()
  );

  ats_fifo_flop #(
      .WIDTH($bits(ctrl_entry_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_credit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (credit_hub_entry_valid && (credit_fifo_valid || !credit_take)),
      .in_ready (hub_credit_entry_ready),
      .in_data  (credit_hub_entry),
      .out_valid(credit_fifo_valid),
      .out_ready(credit_take && credit_fifo_valid),
      .out_data (credit_fifo_entry),
      .count    ()
  );

  ats_fifo_flop #(
      .WIDTH($bits(ctrl_entry_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_session_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (session_hub_entry_valid),
      .in_ready (hub_session_entry_ready),
      .in_data  (session_hub_entry),
      .out_valid(session_valid),
      .out_ready(session_take),
      .out_data (session_entry_in),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Multicast cuts wait here, one per plane at most, and a cut that finds
  // the queue full is dropped, so its members time the segment out instead
  logic cut_in_ready;
  logic cut_out_valid;
  mcast_cut_t cut_out;
  logic cut_pop;
  logic cut_active_q;
  /* verilator lint_off UNUSEDSIGNAL */
  mcast_cut_t cut_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FI_INDEX_WIDTH-1:0] cut_dst_q;
  logic cut_last;
  logic cut_take;
  logic cut_valid;
  logic cut_drop_q;
  logic [NUM_FI-1:0] reached_q;
  ctrl_entry_t cut_entry;

  /* verilator lint_off PINCONNECTEMPTY */
  ats_fifo_flop #(
      .WIDTH($bits(mcast_cut_t)),
      .DEPTH(NUM_PLANES)
  ) u_cut_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (spray_hub_cut_valid),
      .in_ready (cut_in_ready),
      .in_data  (spray_hub_cut),
      .out_valid(cut_out_valid),
      .out_ready(cut_pop),
      .out_data (cut_out),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // FIs that some UP plane reaches
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reached_q <= '0;
    end else begin
      for (int d = 0; d < NUM_FI; d++) begin
        logic reached;
        reached = 1'b0;
        for (int p = 0; p < NUM_PLANES; p++) begin
          reached = reached || (link_state[p] == LINK_UP && link_reachable[p][d]);
        end
        reached_q[d] <= reached;
      end
    end
  end

  // Name the cut to every FI in turn, skipping those with no session or no
  // plane, because the group's members are known only to the PE
  assign cut_valid = cut_active_q && session_open[cut_dst_q] && reached_q[cut_dst_q];
  assign cut_last  = (cut_dst_q == FI_INDEX_WIDTH'(NUM_FI - 1));
  assign cut_pop   = !cut_active_q && cut_out_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_active_q <= 1'b0;
      cut_q        <= '0;
      cut_dst_q    <= '0;
      cut_drop_q   <= 1'b0;
    end else begin
      if (cut_pop) begin
        cut_active_q <= 1'b1;
        cut_q        <= cut_out;
        cut_dst_q    <= '0;
      end else if (cut_active_q && (cut_take || !cut_valid)) begin
        cut_active_q <= !cut_last;
        cut_dst_q    <= cut_dst_q + 1'b1;
      end
      cut_drop_q <= spray_hub_cut_valid && !cut_in_ready;
    end
  end

  // Build the DISCARD entry for one FI
  always_comb begin
    addr_entry_t body;
    mcast_discard_payload_t payload;
    payload = '0;
    payload.mcast = 1'b1;
    payload.plane = cut_q.plane;
    payload.seq_first = cut_q.seq_first;
    payload.seq_cut = cut_q.seq_cut;
    body = '0;
    body.dst_fi = FI_ID_WIDTH'(cut_dst_q);
    body.src_fi = node_id;
    body.traffic_class = cut_q.traffic_class;
    body.payload = payload;
    cut_entry = '0;
    cut_entry.entry_type = ENTRY_DISCARD;
    cut_entry.body = body;
  end

  assign event_cut_drop = cut_drop_q;

  // Route stage
  logic route_valid_q;
  ctrl_entry_t route_entry_q;
  logic [FI_ID_WIDTH-1:0] route_dst_fi;
  logic route_leave;
  logic route_load;
  logic [1:0] sched_run_q;
  logic [NUM_PLANES-1:0] eligible;
  logic [NUM_PLANES-1:0] open;
  logic [NUM_PLANES-1:0] plane_gnt;
  // The one-hot grant drives the planes, so the index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INDEX_WIDTH-1:0] plane_gnt_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic plane_gnt_valid;
  logic in_range;
  logic route_session_q;
  logic [MAX_FI-1:0] open_padded;
  logic route_closed;

  // Planes that are UP and whose PE reaches the destination
  assign route_dst_fi = route_entry_q.body[DST_FI_LSB+:FI_ID_WIDTH];
  assign in_range = (32'(route_dst_fi) < NUM_FI);

  // Only session entries go to a peer whose session is not UP
  assign open_padded = MAX_FI'(session_open);
  assign route_closed = in_range && !route_session_q && !open_padded[route_dst_fi];

  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      eligible[p] = route_valid_q && in_range && !route_closed && (link_state[p] == LINK_UP) &&
          link_reachable[p][route_dst_fi];
    end
  end

  assign open = eligible & tx_entry_ready;

  ats_arb_rr #(
      .N(NUM_PLANES)
  ) u_plane_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (open),
      .advance  (route_valid_q),
      .gnt      (plane_gnt),
      .gnt_index(plane_gnt_index),
      .gnt_valid(plane_gnt_valid)
  );

  assign tx_entry_valid = route_valid_q ? plane_gnt : '0;
  assign tx_entry = {NUM_PLANES{route_entry_q}};

  // Leave when sent, or drop when no plane can take the entry
  assign route_leave = route_valid_q && (plane_gnt_valid || eligible == '0);
  assign route_load = !route_valid_q || route_leave;

  // Session entries first, then multicast cuts, which are few and bounded.
  // The VOQ scheduler owns two entries per flow and the credit scheduler one,
  // so while both wait the credit scheduler takes every third turn.
  always_comb begin
    sched_take   = 1'b0;
    credit_take  = 1'b0;
    session_take = 1'b0;
    cut_take     = 1'b0;
    if (route_load) begin
      if (session_valid) begin
        session_take = 1'b1;
      end else if (cut_valid) begin
        cut_take = 1'b1;
      end else if (sched_valid && credit_valid) begin
        credit_take = (sched_run_q == 2'd2);
        sched_take  = !credit_take;
      end else begin
        sched_take  = sched_valid;
        credit_take = credit_valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_valid_q <= 1'b0;
      sched_run_q   <= 2'd0;
    end else begin
      if (route_load) route_valid_q <= sched_take || credit_take || session_take || cut_take;
      if (credit_take) sched_run_q <= 2'd0;
      else if (sched_take && sched_run_q != 2'd2) sched_run_q <= sched_run_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_take || credit_take || session_take || cut_take) begin
      route_entry_q <= session_take ? session_entry_in :
                       cut_take ? cut_entry : credit_take ? credit_entry : sched_entry;
      route_session_q <= session_take;
    end
  end

  logic no_plane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_plane_q <= 1'b0;
    end else begin
      no_plane_q <= route_valid_q && !route_closed && (eligible == '0);
    end
  end

  assign event_no_plane = no_plane_q;

endmodule
