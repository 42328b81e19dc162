// Resequencer active flow

module ats_fi_reseq_active
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FLOWS = 512,
    parameter int NUM_PLANES = 8,
    parameter int FLOW_INDEX_WIDTH = $clog2(NUM_FLOWS),
    parameter int PLANE_INDEX_WIDTH = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1,
    parameter int LIST_WIDTH = FLOW_INDEX_WIDTH + PLANE_INDEX_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // New heads, links and skips that the active flow takes in
    input reseq_head_set_t   [              1:0] sets,
    input logic                                  link_now_en,
    input logic              [CELL_ID_WIDTH-1:0] link_now_tail,
    input reseq_skip_merge_t                     merge,
    input logic                                  blocked,
    input logic                                  release_allow,

    // Head entry of the loaded flow queue
    input  logic              [              1:0] queue_count,
    input  reseq_flow_state_t                     queue_head,
    input  reseq_flow_state_t                     queue_head_merged,
    input  reseq_pick_t                           queue_pick,
    input  logic              [CELL_ID_WIDTH-1:0] queue_cell,
    input  logic              [    SEQ_WIDTH-1:0] queue_seq,
    input  logic                                  queue_linked,
    input  logic                                  skip_queued,
    output logic                                  take,

    // Link reads of the pops
    output logic                     chain_rd_en,
    output logic                     chain_pop,
    output logic                     pick_rd_en,
    output logic [CELL_ID_WIDTH-1:0] pick_rd_cell,
    input  logic [CELL_ID_WIDTH-1:0] node_rd_next,
    input  logic [    SEQ_WIDTH-1:0] node_rd_seq,
    input  logic                     refill_linked,
    output logic                     refill_keep,
    input  logic                     refill_late_linked,
    output logic                     busy_clear_en,
    output logic [   LIST_WIDTH-1:0] busy_clear_list,
    output logic                     pop_last_q,
    output logic [CELL_ID_WIDTH-1:0] pop_last_cell_q,

    // Active flow as held, and as it leaves
    output logic                               act_valid,
    output logic                               act_exit,
    output logic              [FLOW_WIDTH-1:0] act_flow,
    output reseq_flow_state_t                  exit_state,
    output reseq_flow_ref_t                    yield_wake,

    // Releases, flush closes and loss declarations
    output logic                                  release_valid,
    output reseq_release_t                        release_cell,
    output logic           [       SEQ_WIDTH-1:0] release_seq,
    output logic                                  stale_drop,
    output logic                                  flush_drop,
    output logic                                  flush_close_valid,
    output logic           [FLOW_INDEX_WIDTH-1:0] flush_close_flow,
    input  logic                                  loss_room,
    output logic                                  loss_push
);

  localparam int TURN_POPS = 4;
  localparam int TURN_WIDTH = $clog2(TURN_POPS + 1);

  logic                                      act_valid_q;
  reseq_flow_state_t                         act_q;
  reseq_flow_state_t                         act_cur;
  logic              [       MAX_PLANES-1:0] act_late_q;
  logic                                      pend_q;
  logic                                      pend_capture;
  logic              [PLANE_INDEX_WIDTH-1:0] pend_plane_q;
  logic              [       MAX_PLANES-1:0] pend_onehot_q;
  logic              [       MAX_PLANES-1:0] refill;
  reseq_pick_t                               stored_pick;
  logic                                      refill_due;
  logic              [    CELL_ID_WIDTH-1:0] stored_cell;
  logic              [        SEQ_WIDTH-1:0] stored_seq;
  logic                                      stored_linked;
  logic                                      refill_pop;
  logic                                      early_pop;
  logic              [        SEQ_WIDTH-1:0] pop_seq;
  logic                                      pop_linked;
  logic              [    CELL_ID_WIDTH-1:0] pend_cell_q;
  logic              [ FLOW_INDEX_WIDTH-1:0] pend_flow_q;
  reseq_flow_state_t                         refilled;
  reseq_flow_state_t                         eff;
  logic                                      pend_linked_q;
  reseq_pick_t                               act_pick;
  logic                                      act_pop;
  logic                                      act_skip;
  logic                                      act_leave;
  logic                                      act_yield;
  logic              [       TURN_WIDTH-1:0] turn_pops_q;
  logic                                      yield_wake_q;
  logic              [ FLOW_INDEX_WIDTH-1:0] yield_flow_q;
  logic                                      take_pop;
  // The skip fields of the popped flow are not needed for the pop
  /* verilator lint_off UNUSEDSIGNAL */
  reseq_flow_state_t                         pop_state;
  /* verilator lint_on UNUSEDSIGNAL */
  // The pick of a pop is valid by definition
  /* verilator lint_off UNUSEDSIGNAL */
  reseq_pick_t                               pop_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  reseq_flow_state_t                         next_act;
  logic                                      pop;
  logic              [    CELL_ID_WIDTH-1:0] pop_cell;

  assign act_valid = act_valid_q;
  assign act_flow = act_q.flow;
  assign exit_state = eff;

  // -------------------------------------------------------------------------
  // Every head carries whether a cell has been linked behind it, as of the
  // last cycle. The list popped last cycle takes its next head from the link
  // read, so one list can release in consecutive cycles. A link made in the
  // cycle of the pop is not seen, and the append pipeline repairs it.
  // -------------------------------------------------------------------------
  assign refill = (pend_q && pend_linked_q) ? pend_onehot_q : '0;

  // A refilled head that stays held takes its link flag a cycle late, from
  // a lookup of the registered cell, which keeps the flag lookup on the link
  // read data off the state. The pop of a refilled head uses the flag at once.
  assign refill_keep = refill != '0;

  always_comb begin
    act_cur = act_q;
    act_cur.head_linked = act_q.head_linked | (act_late_q & {MAX_PLANES{refill_late_linked}});
  end

  always_comb begin
    refilled = act_cur;
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      if (refill[plane]) begin
        refilled.head_valid[plane]  = 1'b1;
        refilled.head_cell[plane]   = node_rd_next;
        refilled.head_seq[plane]    = node_rd_seq;
        refilled.head_linked[plane] = 1'b0;
      end
    end
  end

  // New heads join the state after the pick, so a head set in this cycle is
  // picked from the next one
  assign eff = reseq_merge_heads(refilled, sets);

  // Pick of the active flow. The refilled head arrives late from the link
  // read, so its compares are made once and chosen per plane, and the cell
  // is chosen by the one-hot pick.
  // Only one head can hold the expected number, so a refilled head that holds
  // it wins outright, and the other heads are picked from registers alone
  always_comb begin
    logic [MAX_PLANES-1:0] due;
    logic [MAX_PLANES-1:0] behind;
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      due[plane] = !act_q.flush && !refill[plane] && act_q.head_valid[plane] &&
          act_q.head_seq[plane] == act_q.expect_seq;
      behind[plane] = !refill[plane] && act_q.head_valid[plane] &&
          (act_q.flush || seq_after(act_q.expect_seq, act_q.head_seq[plane]));
    end
    stored_pick = reseq_pick_of(due, behind);
  end

  assign refill_due = refill != '0 && !act_q.flush && !act_yield && node_rd_seq == act_q.expect_seq;

  always_comb begin
    act_pick = stored_pick;
    if (refill_due) begin
      act_pick = '{
          valid: 1'b1,
          stale: 1'b0,
          onehot: refill,
          plane: PLANE_ID_WIDTH'(pend_plane_q)
      };
    end
  end

  always_comb begin
    stored_cell   = '0;
    stored_seq    = '0;
    stored_linked = 1'b0;
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      if (stored_pick.onehot[plane]) begin
        stored_cell   = stored_cell | act_q.head_cell[plane];
        stored_seq    = stored_seq | act_q.head_seq[plane];
        stored_linked = stored_linked | act_cur.head_linked[plane];
      end
    end
  end

  // Turns. The active flow gives up its slot, with its state written back and
  // its wake set again, once it has released TURN_POPS cells while another
  // flow is queued, while a queued flow carries a skip, or once a skip or a
  // flush could not be taken. A turn ends in place of a pop, and the flow
  // taken in its cycle pops in it. A flow with a skip it can apply or a flush
  // keeps its slot, so a declared loss is never dropped.
  assign act_yield = act_valid_q && !act_q.flush && !reseq_skip_ready(
      act_q
  ) && (blocked || (queue_count != '0 && (turn_pops_q == TURN_WIDTH'(TURN_POPS) || skip_queued)));

  assign act_pop = act_valid_q && act_pick.valid && release_allow && !act_yield;
  // A refilled head is only checked for the expected number in its first
  // cycle, so the flow neither skips nor leaves until it has been checked whole.
  // Without a refill only the stored pick counts, which keeps the link read
  // off these terms. A flushed flow leaves only when its close can go out.
  assign act_skip = act_valid_q && !act_q.flush && !stored_pick.valid && reseq_skip_ready(
      eff
  ) && refill == '0;
  assign act_leave = act_valid_q && !stored_pick.valid && !(reseq_skip_ready(
      eff
  ) && !act_q.flush) && refill == '0 && (!act_q.flush || release_allow);
  assign flush_close_valid = act_leave && act_q.flush;
  assign flush_close_flow = FLOW_INDEX_WIDTH'(act_q.flow);

  assign act_exit = act_leave || act_yield;
  assign take = (!act_valid_q || act_exit) && queue_count != '0;
  // A flushed flow's close takes the release slot of its last cycle, so the
  // flow taken then pops from the next cycle
  assign take_pop = take && queue_pick.valid && release_allow && !(act_valid_q && act_q.flush);

  // Pop from the active flow, or from the flow taken in this cycle. A take
  // and a pop of the active flow never meet, so the take chooses.
  assign pop = act_pop || take_pop;

  // Load the popped fields whenever a pop can happen, which keeps the late
  // pop decision off their enables. They are read only while pend_q is set.
  assign pend_capture = release_allow && (act_valid_q || queue_count != '0);
  assign pop_state = take ? queue_head : refilled;
  assign pop_pick = take ? queue_pick : act_pick;
  // The refilled head is chosen last, so the link read reaches the pop
  // through one multiplexer
  assign refill_pop = act_valid_q && release_allow && refill_due;
  assign early_pop = act_valid_q && release_allow && !act_yield && stored_pick.valid;
  assign pop_cell = refill_pop ? node_rd_next : early_pop ? stored_cell : queue_cell;
  assign pop_seq = refill_pop ? node_rd_seq : early_pop ? stored_seq : queue_seq;
  assign pop_linked = refill_pop ? refill_linked : early_pop ? stored_linked : queue_linked;

  always_comb begin
    next_act = act_cur;
    if (act_valid_q && !act_exit) next_act = eff;
    if (take) next_act = queue_head_merged;
    if (pop) begin
      next_act.head_valid = next_act.head_valid & ~pop_pick.onehot;
      if (!pop_pick.stale) begin
        next_act.expect_seq = next_act.expect_seq + 1'b1;
        next_act.gap        = 1'b0;
      end
    end else if (act_skip && loss_room) begin
      next_act.expect_seq = eff.expect_seq + 1'b1;
      next_act.gap        = 1'b1;
      next_act.skip       = 1'b0;
    end
    if (merge.valid && next_act.flow == merge.flow) begin
      next_act.skip     = 1'b1;
      next_act.skip_seq = merge.skip_seq;
    end
    next_act = reseq_note_link(next_act, link_now_en, link_now_tail);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_q   <= 1'b0;
      act_q         <= '0;
      act_late_q    <= '0;
      pend_q        <= 1'b0;
      pend_plane_q  <= '0;
      pend_onehot_q <= '0;
      pend_cell_q   <= '0;
      pend_flow_q   <= '0;
      pend_linked_q <= 1'b0;
    end else begin
      if (act_valid_q || take) begin
        act_valid_q <= (act_valid_q && !act_exit) || take;
        act_q       <= next_act;
      end
      if (refill_keep || act_late_q != '0) begin
        act_late_q <= (act_valid_q && !act_exit) ?
            refill & next_act.head_valid & ~reseq_set_planes(sets, act_q.flow) : '0;
      end
      if (pend_q || pop) pend_q <= pop;
      if (pend_capture) begin
        pend_plane_q  <= PLANE_INDEX_WIDTH'(pop_pick.plane);
        pend_onehot_q <= pop_pick.onehot;
        pend_cell_q   <= pop_cell;
        pend_flow_q   <= FLOW_INDEX_WIDTH'(pop_state.flow);
        pend_linked_q <= pop_linked;
      end
    end
  end

  // Count the pops of a turn, and wake a flow that gave up its slot with
  // heads left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_pops_q  <= '0;
      yield_wake_q <= 1'b0;
      yield_flow_q <= '0;
    end else begin
      if (take) begin
        turn_pops_q <= TURN_WIDTH'(take_pop);
      end else if (act_pop && turn_pops_q != TURN_WIDTH'(TURN_POPS)) begin
        turn_pops_q <= turn_pops_q + 1'b1;
      end
      if (act_yield || yield_wake_q)
        yield_wake_q <= act_yield && !act_leave && eff.head_valid != '0;
      if (act_yield) yield_flow_q <= FLOW_INDEX_WIDTH'(act_q.flow);
    end
  end

  assign yield_wake = '{valid: yield_wake_q, flow : FLOW_WIDTH'(yield_flow_q)};

  // Read the link of a refilled head in the chain copy whenever it may be
  // popped, before its compare, and the link of a stored or queued head in
  // the pick copy whenever it has one. A refilled head that is due is popped
  // whenever anything is, and its pop picks the chain copy's data for the
  // next cycle. A link written in this cycle is left to the repair, so a pick
  // read never meets that write, and the store skips a chain read that would.
  assign chain_rd_en = act_valid_q && release_allow && refill != '0 && !act_q.flush && !act_yield;
  assign chain_pop = refill_pop;
  assign pick_rd_en = (early_pop && stored_linked) || (take_pop && queue_linked);
  assign pick_rd_cell = early_pop ? stored_cell : queue_cell;

  // A pop without a next cell empties its list
  assign busy_clear_en = pend_q && !pend_linked_q;
  assign busy_clear_list = {pend_flow_q, pend_plane_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_last_q      <= 1'b0;
      pop_last_cell_q <= '0;
    end else begin
      if (busy_clear_en || pop_last_q) pop_last_q <= busy_clear_en;
      if (busy_clear_en) pop_last_cell_q <= pend_cell_q;
    end
  end

  // Released cells and declared losses
  assign release_valid = pop;
  assign release_cell = '{
          has_cell: 1'b1,
          cell_id: pop_cell,
          mcast: 1'b0,
          index: pop_state.flow,
          gap: pop_state.gap && !pop_pick.stale,
          drop: pop_pick.stale
      };
  assign release_seq = pop_seq;
  assign stale_drop = pop && pop_pick.stale;
  assign flush_drop = pop && pop_state.flush;

  assign loss_push = act_skip && loss_room;

endmodule
