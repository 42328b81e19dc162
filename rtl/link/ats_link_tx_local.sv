// Plane link transmitter: link-local entries

module ats_link_tx_local
  import ats_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // Only the identity, build and refresh fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  link_state_e              state,
    input  logic                     peer_up,
    input  link_local_t              tx_local,
    input  logic        [       3:0] local_sent,
    output ctrl_entry_t              ordered_entry [ENTRIES_PER_BEAT],
    output logic        [       3:0] ordered_valid,
    output logic        [       1:0] ordered_index [ENTRIES_PER_BEAT]
);

  localparam int unsigned LOCAL_COUNT = 4;
  localparam int unsigned AGE_WIDTH = 17;
  localparam int unsigned CANDIDATES = 2 * LOCAL_COUNT;

  // Entry positions: 0 HELLO, then PAUSE in an FI, or REACH low, REACH high
  // and ALLOW in a PE
  logic up;
  logic [LOCAL_COUNT-1:0] present_q;

  assign up = (state == LINK_UP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= '0;
    end else begin
      present_q <= cfg.is_pe ? 4'b1111 : 4'b0011;
    end
  end

  // Register the offered state and flag what changed
  link_local_t tx_local_q;
  link_state_e state_seen_q;
  logic [LOCAL_COUNT-1:0] change;

  always_comb begin
    change = '0;
    change[0] = (state != state_seen_q);
    if (cfg.is_pe) begin
      change[1] = (tx_local.reachable[31:0] != tx_local_q.reachable[31:0]);
      change[2] = (tx_local.reachable[63:32] != tx_local_q.reachable[63:32]);
      change[3] = (tx_local.allow_total != tx_local_q.allow_total);
    end else begin
      change[1] = (tx_local.paused != tx_local_q.paused) ||
          (tx_local.mcast_wanted != tx_local_q.mcast_wanted) ||
          (tx_local.mcast_sent != tx_local_q.mcast_sent);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_local_q   <= '0;
      state_seen_q <= LINK_DOWN;
    end else begin
      if (tx_local != tx_local_q) tx_local_q <= tx_local;
      if (state != state_seen_q) state_seen_q <= state;
    end
  end

  // Build the entries
  ctrl_entry_t local_entry[LOCAL_COUNT];
  hello_body_t hello;
  pause_body_t pause;
  reach_body_t reach_low;
  reach_body_t reach_high;
  allow_body_t allow;

  always_comb begin
    hello = '0;
    hello.state = state;
    hello.is_pe = cfg.is_pe;
    hello.node_id = cfg.node_id;
    hello.plane_id = cfg.plane_id;
    hello.link_id = cfg.link_id;
    pause = '0;
    pause.paused = tx_local_q.paused;
    pause.mcast_wanted = tx_local_q.mcast_wanted;
    pause.mcast_sent = tx_local_q.mcast_sent;
    reach_low = '0;
    reach_low.half = 1'b0;
    reach_low.reachable = tx_local_q.reachable[31:0];
    reach_high = '0;
    reach_high.half = 1'b1;
    reach_high.reachable = tx_local_q.reachable[63:32];
    allow = '0;
    allow.allow_total = tx_local_q.allow_total;
    local_entry[0] = '{entry_type: ENTRY_HELLO, body: ENTRY_BODY_WIDTH'(hello)};
    if (cfg.is_pe) begin
      local_entry[1] = '{entry_type: ENTRY_REACH, body: reach_low};
      local_entry[2] = '{entry_type: ENTRY_REACH, body: reach_high};
      local_entry[3] = '{entry_type: ENTRY_ALLOW, body: allow};
    end else begin
      local_entry[1] = '{entry_type: ENTRY_PAUSE, body: pause};
      local_entry[2] = '0;
      local_entry[3] = '0;
    end
  end

  // An entry turns urgent this many cycles before its refresh is due. The
  // margin covers one control-slot position per frame for every entry of the
  // build, so an urgent entry always goes out before the interval ends.
  logic [AGE_WIDTH-1:0] interval;
  logic [AGE_WIDTH-1:0] margin;
  logic [AGE_WIDTH-1:0] threshold_q;
  logic threshold_low_q;

  assign interval = (cfg.refresh_interval == '0) ? AGE_WIDTH'(17'h1_0000) :
      AGE_WIDTH'(cfg.refresh_interval);
  assign margin = cfg.is_pe ? AGE_WIDTH'(LOCAL_COUNT * FRAME_CYCLES) :
      AGE_WIDTH'(2 * FRAME_CYCLES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q <= '0;
      threshold_low_q <= 1'b1;
    end else begin
      threshold_q <= (interval > margin) ? interval - margin : '0;
      threshold_low_q <= (interval <= margin + AGE_WIDTH'(1));
    end
  end

  // Cycles since each entry was last placed in a beat
  logic [AGE_WIDTH-1:0] age_q[LOCAL_COUNT];
  logic [LOCAL_COUNT-1:0] urgent_q;
  logic [LOCAL_COUNT-1:0] changed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LOCAL_COUNT; i++) age_q[i] <= '0;
      urgent_q  <= '0;
      changed_q <= '0;
    end else begin
      for (int i = 0; i < LOCAL_COUNT; i++) begin
        if (local_sent[i]) begin
          age_q[i] <= AGE_WIDTH'(1);
          urgent_q[i] <= threshold_low_q;
        end else if (age_q[i] < threshold_q) begin
          age_q[i] <= age_q[i] + 1'b1;
          urgent_q[i] <= (age_q[i] + 1'b1 >= threshold_q);
        end else begin
          urgent_q[i] <= 1'b1;
        end
        if (change[i]) begin
          changed_q[i] <= 1'b1;
        end else if (local_sent[i]) begin
          changed_q[i] <= 1'b0;
        end
      end
    end
  end

  // Keep the PAUSE entry in every control beat while a class is paused, and
  // in the next three after the pause state changes, so that a lost beat
  // delays a pause or a resume by one frame instead of a refresh interval
  localparam logic [1:0] PAUSE_REPEAT = 2'd3;

  logic [1:0] pause_repeat_q;
  logic pause_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_repeat_q <= '0;
    end else begin
      if (tx_local.paused != tx_local_q.paused) begin
        pause_repeat_q <= PAUSE_REPEAT;
      end else if (local_sent[1] && pause_repeat_q != '0) begin
        pause_repeat_q <= pause_repeat_q - 1'b1;
      end
    end
  end

  assign pause_due = !cfg.is_pe && ((tx_local_q.paused != '0) || (pause_repeat_q != '0));

  // Rotating starts, one per group, each moved past the last entry it sent
  logic [ENTRIES_PER_BEAT-1:0] ordered_valid_q;
  logic [ENTRIES_PER_BEAT-1:0] ordered_urgent_q;
  logic [1:0] ordered_index_q[ENTRIES_PER_BEAT];
  logic [1:0] urgent_pointer_q;
  logic [1:0] changed_pointer_q;
  logic [1:0] urgent_last;
  logic [1:0] changed_last;
  logic urgent_sent;
  logic changed_sent;

  always_comb begin
    urgent_last  = urgent_pointer_q;
    changed_last = changed_pointer_q;
    urgent_sent  = 1'b0;
    changed_sent = 1'b0;
    for (int k = 0; k < ENTRIES_PER_BEAT; k++) begin
      if (ordered_valid_q[k] && local_sent[ordered_index_q[k]]) begin
        if (ordered_urgent_q[k]) begin
          urgent_last = ordered_index_q[k];
          urgent_sent = 1'b1;
        end else begin
          changed_last = ordered_index_q[k];
          changed_sent = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_pointer_q  <= '0;
      changed_pointer_q <= '0;
    end else begin
      if (urgent_sent) urgent_pointer_q <= urgent_last + 2'd1;
      if (changed_sent) changed_pointer_q <= changed_last + 2'd1;
    end
  end

  // Order the candidates: urgent entries, then changed ones, each from its
  // own pointer round, and every entry while the link is not UP. The HELLO is
  // urgent while the far end last reported itself not UP, so a peer that
  // trains again need not wait for a refresh. The order is
  // registered, so it does not yet show the entries of a beat planned in the
  // cycle before, and a control beat right after another may repeat them.
  logic [LOCAL_COUNT-1:0] urgent;
  logic [LOCAL_COUNT-1:0] changed_only;
  logic [CANDIDATES-1:0] candidate_valid;
  logic [1:0] candidate_index[CANDIDATES];
  logic [2:0] candidate_rank[CANDIDATES];

  assign urgent = present_q & (up ? (urgent_q | {2'b00, pause_due, !peer_up}) : '1);
  assign changed_only = present_q & changed_q & ~urgent;

  always_comb begin
    logic [2:0] rank;
    rank = '0;
    for (int r = 0; r < LOCAL_COUNT; r++) begin
      candidate_index[r] = urgent_pointer_q + 2'(r);
      candidate_valid[r] = urgent[candidate_index[r]];
      candidate_index[LOCAL_COUNT+r] = changed_pointer_q + 2'(r);
      candidate_valid[LOCAL_COUNT+r] = changed_only[candidate_index[LOCAL_COUNT+r]];
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      candidate_rank[c] = rank;
      rank = rank + 3'(candidate_valid[c]);
    end
  end

  // Compact into beat positions

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordered_valid_q  <= '0;
      ordered_urgent_q <= '0;
      for (int k = 0; k < ENTRIES_PER_BEAT; k++) ordered_index_q[k] <= '0;
    end else begin
      for (int k = 0; k < ENTRIES_PER_BEAT; k++) begin
        ordered_valid_q[k]  <= 1'b0;
        ordered_urgent_q[k] <= 1'b0;
        ordered_index_q[k]  <= '0;
        for (int c = 0; c < CANDIDATES; c++) begin
          if (candidate_valid[c] && candidate_rank[c] == 3'(k)) begin
            ordered_valid_q[k]  <= 1'b1;
            ordered_urgent_q[k] <= (c < LOCAL_COUNT);
            ordered_index_q[k]  <= candidate_index[c];
          end
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < ENTRIES_PER_BEAT; k++) begin
      ordered_valid[k] = ordered_valid_q[k];
      ordered_index[k] = ordered_index_q[k];
      ordered_entry[k] = ordered_valid_q[k] ? local_entry[ordered_index_q[k]] : '0;
    end
  end

endmodule
