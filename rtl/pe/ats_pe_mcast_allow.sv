// PE multicast allowance

module ats_pe_mcast_allow
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int PE_CELLS  = 256
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic [  CELL_COUNT_WIDTH-1:0]                         cfg_mcast_cap,
    // link sessions and the counts each FI reports
    input  logic [         NUM_LINKS-1:0]                         link_allow_session,
    input  logic [         NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] link_allow_wanted,
    input  logic [         NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] link_allow_sent,
    // first cells seen by each input, and what admitted segments give back
    input  logic [         NUM_LINKS-1:0][     SEG_LEN_WIDTH-1:0] input_allow_charge,
    input  logic [         NUM_LINKS-1:0]                         input_allow_reserve,
    input  logic [         NUM_LINKS-1:0][     SEG_LEN_WIDTH-1:0] input_allow_release,
    // multicast rows given back and free rows, from the buffer
    input  logic [$clog2(PE_CELLS+1)-1:0]                         buffer_allow_freed,
    input  logic [$clog2(PE_CELLS+1)-1:0]                         buffer_allow_free_cells,
    // allowance per link
    output logic [         NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] allow_total,
    output logic [         NUM_LINKS-1:0][CREDIT_COUNT_WIDTH-1:0] allow_outstanding,
    output logic [         NUM_LINKS-1:0]                         allow_grant,
    output logic [  CELL_COUNT_WIDTH-1:0]                         allow_committed
);

  localparam int LINK_INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int SETTLE_WIDTH = $clog2(PE_ALLOW_SETTLE + 1);
  localparam int DROP_WIDTH = $clog2(NUM_LINKS * 2 * PE_MCAST_WINDOW + 1);
  localparam int SUM_WIDTH = CELL_COUNT_WIDTH + 1;
  localparam logic [CREDIT_COUNT_WIDTH-1:0] WINDOW_MAX = CREDIT_COUNT_WIDTH'(PE_MCAST_WINDOW);

  // A link's visit and decision must fall in different cycles
  if (NUM_LINKS < 2) begin : gen_links_check
    $error("ats_pe_mcast_allow needs at least two links");
  end

  logic [CREDIT_COUNT_WIDTH-1:0] granted_q[NUM_LINKS];
  logic [CREDIT_COUNT_WIDTH-1:0] received_q[NUM_LINKS];
  logic [CREDIT_COUNT_WIDTH-1:0] outstanding_q[NUM_LINKS];
  logic [CREDIT_COUNT_WIDTH-1:0] orphan_q[NUM_LINKS];
  logic [NUM_LINKS-1:0] settle_valid_q;
  logic [CREDIT_COUNT_WIDTH-1:0] settle_value_q[NUM_LINKS];
  logic [SETTLE_WIDTH-1:0] settle_timer_q[NUM_LINKS];
  logic [CELL_COUNT_WIDTH-1:0] committed_q;
  logic [CELL_COUNT_WIDTH-1:0] committed_kept;
  logic [CELL_COUNT_WIDTH-1:0] committed_granted;
  logic [CELL_COUNT_WIDTH-1:0] cap_q;
  logic [LINK_INDEX_WIDTH-1:0] visit_q;
  logic [LINK_INDEX_WIDTH-1:0] decide_q;
  logic [CREDIT_COUNT_WIDTH-1:0] want_q;
  logic waiting_valid_q;
  logic [LINK_INDEX_WIDTH-1:0] waiting_q;
  logic [DROP_WIDTH-1:0] dropped_q;
  logic [SEG_LEN_WIDTH-1:0] charge_q[NUM_LINKS];
  logic [NUM_LINKS-1:0] reserve_q;
  logic [SEG_LEN_WIDTH-1:0] release_q[NUM_LINKS];

  logic [CREDIT_COUNT_WIDTH-1:0] outstanding[NUM_LINKS];
  logic [CREDIT_COUNT_WIDTH-1:0] dec[NUM_LINKS];
  logic [CREDIT_COUNT_WIDTH-1:0] left[NUM_LINKS];
  logic [PE_MCAST_WINDOW_WIDTH:0] dropped[NUM_LINKS];
  logic [PE_MCAST_WINDOW_WIDTH:0] dropped_link_q[NUM_LINKS];
  logic [CREDIT_COUNT_WIDTH-1:0] ask;
  logic [CREDIT_COUNT_WIDTH-1:0] want;
  logic [SUM_WIDTH-1:0] need;
  logic room;
  logic blocked;
  logic grant;
  logic denied;
  logic visit_session;
  logic settle_now;
  logic [CREDIT_COUNT_WIDTH-1:0] settle_ahead[NUM_LINKS];
  logic [CREDIT_COUNT_WIDTH-1:0] settle_link[NUM_LINKS];
  logic [CREDIT_COUNT_WIDTH-1:0] settle_amount;
  logic settle_hit_q;
  logic [CREDIT_COUNT_WIDTH-1:0] settle_amount_q;
  logic [CREDIT_COUNT_WIDTH-1:0] orphan_amount_q;

  // Raise a cap below one window to one window, so that the longest segment
  // can still be granted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q <= CELL_COUNT_WIDTH'(PE_MCAST_WINDOW);
    end else begin
      cap_q <= (cfg_mcast_cap < CELL_COUNT_WIDTH'(PE_MCAST_WINDOW)) ?
          CELL_COUNT_WIDTH'(PE_MCAST_WINDOW) : cfg_mcast_cap;
    end
  end

  // Register the charges and returns of the inputs, which come late in the
  // cycle from the header check. A link's next first cell comes at least
  // eight cycles later, so it always sees its own charge applied.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q <= '0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        charge_q[link]  <= '0;
        release_q[link] <= '0;
      end
    end else begin
      reserve_q <= input_allow_reserve;
      for (int link = 0; link < NUM_LINKS; link++) begin
        charge_q[link]  <= input_allow_charge[link];
        release_q[link] <= input_allow_release[link];
      end
    end
  end

  // Add in a prefix network, because the link counts are updated from
  // the charge compare in the same cycle and a ripple carry does not meet
  // the clock at 64 links
  function automatic logic [CREDIT_COUNT_WIDTH-1:0] prefix_sum(
      input logic [CREDIT_COUNT_WIDTH-1:0] a, input logic [CREDIT_COUNT_WIDTH-1:0] b,
      input logic carry_in);
    logic [CREDIT_COUNT_WIDTH-1:0] carry_generate;
    logic [CREDIT_COUNT_WIDTH-1:0] carry_propagate;
    carry_generate    = a & b;
    carry_propagate   = a ^ b;
    carry_generate[0] = carry_generate[0] | (carry_propagate[0] & carry_in);
    for (int step = 1; step < CREDIT_COUNT_WIDTH; step *= 2) begin
      for (int index = CREDIT_COUNT_WIDTH - 1; index >= step; index--) begin
        carry_generate[index] = carry_generate[index] |
            (carry_propagate[index] & carry_generate[index-step]);
        carry_propagate[index] = carry_propagate[index] & carry_propagate[index-step];
      end
    end
    return (a ^ b) ^ {carry_generate[CREDIT_COUNT_WIDTH-2:0], carry_in};
  endfunction

  // A first cell takes its segment from what the link holds, up to what it
  // holds. The charge of an admitted segment stays in the pool until the
  // segment gives back what its kept cells did not use. Any other charge
  // leaves the pool at once. What the link holds, its grants less what it
  // received, is kept in a register of its own, so the charge compare
  // starts from flops.
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      logic charge_below;
      outstanding[link] = outstanding_q[link];
      charge_below = CREDIT_COUNT_WIDTH'(charge_q[link]) < outstanding_q[link];
      dec[link] = charge_below ? CREDIT_COUNT_WIDTH'(charge_q[link]) : outstanding_q[link];
      left[link] = charge_below ?
          prefix_sum(outstanding_q[link], ~CREDIT_COUNT_WIDTH'(charge_q[link]), 1'b1) : '0;
      dropped[link] = (reserve_q[link] ? '0 : (PE_MCAST_WINDOW_WIDTH + 1)'(dec[link])) +
          (PE_MCAST_WINDOW_WIDTH + 1)'(release_q[link]);
    end
  end

  // Visit one link per cycle. What it asks for is registered, and the
  // decision follows in the next cycle. A grant covers the wanted count up to
  // one longest segment.
  assign ask = link_allow_wanted[visit_q] - granted_q[visit_q];
  assign want = !count_ahead(
      link_allow_wanted[visit_q], granted_q[visit_q]
  ) ? '0 : (ask > WINDOW_MAX) ? WINDOW_MAX : ask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_q <= '0;
      want_q   <= '0;
    end else begin
      decide_q <= visit_q;
      want_q   <= link_allow_session[visit_q] ? want : '0;
    end
  end

  assign visit_session = link_allow_session[decide_q];
  assign need = SUM_WIDTH'(committed_q) + SUM_WIDTH'(want_q);
  assign room = (need <= SUM_WIDTH'(cap_q)) && (need <= SUM_WIDTH'(buffer_allow_free_cells));

  // A link that finds no room waits, and no other link is granted until it
  // has its grant, because small grants to busy links would otherwise always
  // come first
  assign blocked = waiting_valid_q && (waiting_q != decide_q);
  assign grant = visit_session && !blocked && (want_q != '0) && room;
  assign denied = visit_session && !blocked && (want_q != '0) && !room;

  // Take the FI's sent count as arrived once the settle time has passed. The
  // cells it counts that never arrived were lost, and their allowance goes
  // back to the pool. The amount is found at the visit and applied at the
  // decision, so a link with a charge in either cycle waits for its next
  // visit. What a link out of session left goes back the same way.
  // Each link's amount is found beside the others and the visit only
  // selects one, which keeps the subtract and compare off the visit pointer.
  // The select is AND-OR, because synthesis shares a subtract across the
  // inputs of a multiplexer and puts it back after the select.
  assign settle_now = settle_valid_q[visit_q] && (settle_timer_q[visit_q] == '0) &&
      (charge_q[visit_q] == '0) && (input_allow_charge[visit_q] == '0) &&
      link_allow_session[visit_q];

  always_comb begin
    settle_amount = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      logic visiting;
      settle_ahead[link] = settle_value_q[link] - received_q[link];
      settle_link[link] = !count_ahead(settle_value_q[link], received_q[link]) ?
          '0 : (settle_ahead[link] < outstanding[link]) ? settle_ahead[link] : outstanding[link];
      visiting = settle_now && (int'(visit_q) == link);
      settle_amount = settle_amount | ({CREDIT_COUNT_WIDTH{visiting}} & settle_link[link]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_hit_q    <= 1'b0;
      settle_amount_q <= '0;
      orphan_amount_q <= '0;
    end else begin
      settle_hit_q    <= settle_now;
      settle_amount_q <= settle_amount;
      orphan_amount_q <= orphan_q[visit_q];
    end
  end

  // Link state. A link out of session holds nothing: its counts restart at
  // zero and what it held goes back to the pool at its next visit. A charge
  // in that cycle leaves the pool by its own way, as a drop or as the
  // reserve of a segment that the input closes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        granted_q[link] <= '0;
        received_q[link] <= '0;
        outstanding_q[link] <= '0;
        orphan_q[link] <= '0;
        settle_value_q[link] <= '0;
        settle_timer_q[link] <= '0;
      end
      settle_valid_q <= '0;
    end else begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        logic visited;
        logic [CREDIT_COUNT_WIDTH-1:0] orphan_left;
        logic [CREDIT_COUNT_WIDTH-1:0] settled;
        logic [CREDIT_COUNT_WIDTH-1:0] kept;
        logic [CREDIT_COUNT_WIDTH-1:0] kept_granted;
        visited = (int'(decide_q) == link);
        settled = visited ? settle_amount_q : '0;
        kept = prefix_sum(left[link], ~settled, 1'b1);
        kept_granted = prefix_sum(kept, want_q, 1'b0);
        orphan_left = prefix_sum(orphan_q[link], ~(visited ? orphan_amount_q : '0), 1'b1);
        if (!link_allow_session[link]) begin
          granted_q[link] <= '0;
          received_q[link] <= '0;
          outstanding_q[link] <= '0;
          settle_valid_q[link] <= 1'b0;
          orphan_q[link] <= prefix_sum(orphan_left, left[link], 1'b0);
        end else begin
          if (visited && grant) granted_q[link] <= granted_q[link] + want_q;
          received_q[link] <= received_q[link] + dec[link] + settled;
          // Sum with and without the grant, which only selects
          outstanding_q[link] <= ({CREDIT_COUNT_WIDTH{visited && grant}} & kept_granted) |
              ({CREDIT_COUNT_WIDTH{!(visited && grant)}} & kept);
          orphan_q[link]   <= orphan_left;
          if (visited && settle_hit_q) begin
            settle_valid_q[link] <= 1'b0;
          end else if (!settle_valid_q[link] && count_ahead(
                  link_allow_sent[link], received_q[link]
              )) begin
            settle_valid_q[link] <= 1'b1;
            settle_value_q[link] <= link_allow_sent[link];
            settle_timer_q[link] <= SETTLE_WIDTH'(PE_ALLOW_SETTLE);
          end else if (settle_valid_q[link] && settle_timer_q[link] != '0) begin
            settle_timer_q[link] <= settle_timer_q[link] - 1'b1;
          end
        end
      end
    end
  end

  // Sum the pool with and without the grant ahead of the decision, which
  // only selects one. The select is written as AND-OR, because synthesis
  // folds a multiplexer back into the adder and puts the adder after the
  // decision.
  assign committed_kept = committed_q - CELL_COUNT_WIDTH'(settle_amount_q) -
      CELL_COUNT_WIDTH'(orphan_amount_q) - CELL_COUNT_WIDTH'(dropped_q) -
      CELL_COUNT_WIDTH'(buffer_allow_freed);
  assign committed_granted = committed_kept + CELL_COUNT_WIDTH'(want_q);

  // Pool of cells held plus allowance outstanding. Gains come at once and
  // the inputs' losses two cycles late, each link's registered before the
  // sum, so the pool never reads below what it holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= '0;
      dropped_q   <= '0;
      for (int link = 0; link < NUM_LINKS; link++) dropped_link_q[link] <= '0;
    end else begin
      logic [DROP_WIDTH-1:0] count;
      count = '0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        dropped_link_q[link] <= dropped[link];
        count = count + DROP_WIDTH'(dropped_link_q[link]);
      end
      dropped_q <= count;
      committed_q <= ({CELL_COUNT_WIDTH{grant}} & committed_granted) |
          ({CELL_COUNT_WIDTH{!grant}} & committed_kept);
    end
  end

  // Visit pointer and the waiting link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_q <= '0;
      waiting_valid_q <= 1'b0;
      waiting_q <= '0;
    end else begin
      visit_q <= (int'(visit_q) == NUM_LINKS - 1) ? '0 : visit_q + 1'b1;
      if (!waiting_valid_q && denied) begin
        waiting_valid_q <= 1'b1;
        waiting_q <= decide_q;
      end else if (waiting_valid_q && !blocked && (grant || !visit_session || want_q == '0)) begin
        waiting_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      allow_total[link] = granted_q[link];
      allow_outstanding[link] = outstanding[link];
      allow_grant[link] = grant && (int'(decide_q) == link);
    end
  end

  assign allow_committed = committed_q;

endmodule
