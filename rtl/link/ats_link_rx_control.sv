// Plane link receiver: control beat entries

module ats_link_rx_control
  import ats_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 control_valid_r3,
    input  logic           [CONTROL_CRC_LSB-1:0] control_body_r3,
    input  logic                                 rx_accept,
    input  link_state_e                          state,
    output logic                                 rx_hello_valid,
    output hello_body_t                          rx_hello,
    output logic                                 rx_entry_valid,
    output ctrl_entry_t                          rx_entry,
    output link_local_t                          rx_local,
    output peer_identity_t                       peer,
    output logic                                 entry_dropped
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned PTR_WIDTH = 3;
  localparam int unsigned COUNT_WIDTH = 4;
  localparam int unsigned DROP_PENDING_WIDTH = 8;
  localparam int unsigned HELLO_WIDTH = $bits(hello_body_t);

  ctrl_entry_t entry[ENTRIES_PER_BEAT];
  logic [ENTRIES_PER_BEAT-1:0] addressed;

  // Split the beat
  always_comb begin
    for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
      entry[j] = control_body_r3[j*ENTRY_WIDTH+:ENTRY_WIDTH];
      addressed[j] = control_valid_r3 && entry[j].entry_type[3];
    end
  end

  // ---------------------------------------------------------------------------
  // Link-local entries: the last one of each kind in the beat wins
  // ---------------------------------------------------------------------------
  link_local_t local_q;
  link_local_t local_next;
  peer_identity_t peer_q;
  logic hello_found;
  hello_body_t hello_seen;
  logic hello_valid_q;
  hello_body_t hello_q;

  // Reserved body bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  pause_body_t pause;
  reach_body_t reach;
  allow_body_t allow;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    local_next  = local_q;
    hello_found = 1'b0;
    hello_seen  = '0;
    for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
      pause = pause_body_t'(entry[j].body);
      reach = reach_body_t'(entry[j].body);
      allow = allow_body_t'(entry[j].body);
      if (control_valid_r3) begin
        unique case (entry[j].entry_type)
          ENTRY_HELLO: begin
            hello_found = 1'b1;
            hello_seen  = hello_body_t'(entry[j].body[HELLO_WIDTH-1:0]);
          end
          ENTRY_PAUSE: begin
            local_next.paused = pause.paused;
            local_next.mcast_wanted = pause.mcast_wanted;
            local_next.mcast_sent = pause.mcast_sent;
          end
          ENTRY_REACH: begin
            if (reach.half) begin
              local_next.reachable[63:32] = reach.reachable;
            end else begin
              local_next.reachable[31:0] = reach.reachable;
            end
          end
          ENTRY_ALLOW: local_next.allow_total = allow.allow_total;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_q <= '0;
      peer_q <= '0;
      hello_valid_q <= 1'b0;
      hello_q <= '0;
    end else begin
      // Multicast counts belong to a link session, so a DOWN link forgets them
      if (state == LINK_DOWN) begin
        local_q.allow_total  <= '0;
        local_q.mcast_wanted <= '0;
        local_q.mcast_sent   <= '0;
        if (control_valid_r3) begin
          local_q.paused    <= local_next.paused;
          local_q.reachable <= local_next.reachable;
        end
      end else if (control_valid_r3) begin
        local_q <= local_next;
      end
      hello_valid_q <= hello_found;
      if (hello_found) begin
        hello_q <= hello_seen;
        peer_q <= '{
            valid: 1'b1,
            is_pe: hello_seen.is_pe,
            node_id: hello_seen.node_id,
            plane_id: hello_seen.plane_id,
            link_id: hello_seen.link_id
        };
      end
    end
  end

  always_comb begin
    rx_local = local_q;
    rx_local.peer_up = (hello_q.state == LINK_UP);
  end
  assign peer = peer_q;
  assign rx_hello_valid = hello_valid_q;
  assign rx_hello = hello_q;

  // ---------------------------------------------------------------------------
  // Addressed entry queue: up to four in, one out per cycle
  // ---------------------------------------------------------------------------
  ctrl_entry_t queue_q[QUEUE_DEPTH];
  logic [PTR_WIDTH-1:0] write_ptr_q;
  logic [PTR_WIDTH-1:0] read_ptr_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic [COUNT_WIDTH-1:0] room;
  logic [2:0] rank[ENTRIES_PER_BEAT];
  logic [ENTRIES_PER_BEAT-1:0] keep;
  logic [2:0] offered;
  logic [2:0] kept;
  logic [2:0] dropped;
  logic pop;
  logic out_valid_q;
  ctrl_entry_t out_entry_q;

  assign room = COUNT_WIDTH'(QUEUE_DEPTH) - count_q;

  // Pack the addressed entries and keep those that fit
  always_comb begin
    offered = '0;
    kept = '0;
    for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
      rank[j] = offered;
      keep[j] = addressed[j] && rx_accept && (COUNT_WIDTH'(offered) < room);
      offered = offered + 3'(addressed[j] && rx_accept);
      kept = kept + 3'(keep[j]);
    end
    dropped = offered - kept;
  end

  assign pop = (count_q != '0);

  always_ff @(posedge clk) begin
    for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
      if (keep[j]) queue_q[write_ptr_q+PTR_WIDTH'(rank[j])] <= entry[j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (kept != '0) write_ptr_q <= write_ptr_q + PTR_WIDTH'(kept);
      if (pop) read_ptr_q <= read_ptr_q + 1'b1;
      if (kept != '0 || pop) count_q <= count_q + COUNT_WIDTH'(kept) - COUNT_WIDTH'(pop);
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) out_entry_q <= queue_q[read_ptr_q];
  end

  assign rx_entry_valid = out_valid_q;
  assign rx_entry = out_entry_q;

  // ---------------------------------------------------------------------------
  // Drop events, one pulse per dropped entry
  // ---------------------------------------------------------------------------
  logic [DROP_PENDING_WIDTH-1:0] drop_pending_q;
  logic [  DROP_PENDING_WIDTH:0] drop_sum;

  assign drop_sum = (DROP_PENDING_WIDTH + 1)'(drop_pending_q) + (DROP_PENDING_WIDTH + 1)'(dropped) -
      (DROP_PENDING_WIDTH + 1)'(drop_pending_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pending_q <= '0;
    end else begin
      if (dropped != '0 || drop_pending_q != '0) begin
        drop_pending_q <= drop_sum[DROP_PENDING_WIDTH] ? '1 : drop_sum[DROP_PENDING_WIDTH-1:0];
      end
    end
  end

  assign entry_dropped = (drop_pending_q != '0);

endmodule
