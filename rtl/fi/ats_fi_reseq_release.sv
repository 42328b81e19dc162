// Resequencer release engine

module ats_fi_reseq_release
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

    // Clearing of the expected numbers after reset
    input logic                        init_active,
    input logic [FLOW_INDEX_WIDTH-1:0] init_flow,

    // New list heads from the append pipeline
    input logic [          1:0]                        head_set_en,
    input logic [          1:0][ FLOW_INDEX_WIDTH-1:0] head_set_flow,
    input logic [          1:0][       NUM_PLANES-1:0] head_set_onehot,
    input logic [          1:0][    CELL_ID_WIDTH-1:0] head_set_cell,
    input logic [          1:0][        SEQ_WIDTH-1:0] head_set_seq,

    // Head load and write-back
    output logic                                           head_rd_en,
    output logic [FLOW_INDEX_WIDTH-1:0]                    head_rd_flow,
    input  logic [      NUM_PLANES-1:0]                    head_rd_valid,
    input  logic [      NUM_PLANES-1:0][CELL_ID_WIDTH-1:0] head_rd_cell,
    input  logic [      NUM_PLANES-1:0][    SEQ_WIDTH-1:0] head_rd_seq,
    output logic                                           head_wb_en,
    output logic [FLOW_INDEX_WIDTH-1:0]                    head_wb_flow,
    output logic [      NUM_PLANES-1:0][CELL_ID_WIDTH-1:0] head_wb_cell,
    output logic [      NUM_PLANES-1:0][    SEQ_WIDTH-1:0] head_wb_seq,
    output logic [      NUM_PLANES-1:0]                    head_wb_keep,

    // Pops
    output logic                     node_rd_en,
    output logic [CELL_ID_WIDTH-1:0] node_rd_cell,
    input  logic [CELL_ID_WIDTH-1:0] node_rd_next,
    input  logic [    SEQ_WIDTH-1:0] node_rd_seq,
    input  logic [   NUM_PLANES-1:0] head_rd_linked,
    output logic [CELL_ID_WIDTH-1:0] refill_cell,
    input  logic                     refill_linked,
    output logic                     busy_clear_en,
    output logic [   LIST_WIDTH-1:0] busy_clear_list,
    input  logic                     link_now_en,
    input  logic [CELL_ID_WIDTH-1:0] link_now_tail,
    output logic                     pop_last_q,
    output logic [CELL_ID_WIDTH-1:0] pop_last_cell_q,

    // Expected numbers of cells in the append pipeline, for the wake, and for
    // the sweep one cycle after its request
    input  logic                        append_expect_rd_en,
    input  logic [FLOW_INDEX_WIDTH-1:0] append_expect_rd_flow,
    input  logic                        sweep_expect_rd_en,
    input  logic [FLOW_INDEX_WIDTH-1:0] sweep_expect_rd_flow,
    output logic [       SEQ_WIDTH-1:0] sweep_expect_rd_seq,

    // Loss declarations from the sweep: skip seq if the flow still waits on it
    input  logic                        skip_valid,
    output logic                        skip_ready,
    input  logic [FLOW_INDEX_WIDTH-1:0] skip_flow,
    input  logic [       SEQ_WIDTH-1:0] skip_seq,

    // Flush of one flow at a time: every cell of its lists is dropped, then
    // the flow leaves with a close for reassembly and its expected number at
    // zero. Skips of flushed flows are dropped.
    input  logic                        flush_req_valid,
    input  logic [FLOW_INDEX_WIDTH-1:0] flush_req_flow,
    output logic                        flush_req_ready,
    output logic [FLOW_INDEX_WIDTH-1:0] flushed_rd_flow,
    input  logic                        flushed_rd,
    output logic                        flush_close_valid,
    output logic [FLOW_INDEX_WIDTH-1:0] flush_close_flow,
    output logic                        flush_drop,

    // Released cells
    input  logic                           release_allow,
    output logic                           release_valid,
    output reseq_release_t                 release_cell,
    output logic           [SEQ_WIDTH-1:0] release_seq,

    // Credit ends of declared losses
    output logic        loss_valid,
    input  logic        loss_ready,
    output credit_end_t loss,

    output logic stale_drop,
    output logic loss_declared
);

  localparam int QUEUE_DEPTH = RESEQ_QUEUE_DEPTH;
  localparam int TURN_POPS = 4;
  localparam int TURN_WIDTH = $clog2(TURN_POPS + 1);

  typedef struct packed {
    logic [FLOW_INDEX_WIDTH-1:0] flow;
    logic                                     flush;
    logic [SEQ_WIDTH-1:0]                     expect_seq;
    logic                                     gap;
    logic                                     skip;
    logic [SEQ_WIDTH-1:0]                     skip_seq;
    logic [NUM_PLANES-1:0]                    head_valid;
    logic [NUM_PLANES-1:0][CELL_ID_WIDTH-1:0] head_cell;
    logic [NUM_PLANES-1:0][SEQ_WIDTH-1:0]     head_seq;
    logic [NUM_PLANES-1:0]                    head_linked;
  } flow_state_t;

  typedef struct packed {
    logic                         valid;
    logic                         stale;
    logic [NUM_PLANES-1:0]        onehot;
    logic [PLANE_INDEX_WIDTH-1:0] plane;
  } pick_t;

  // Heads of a queued flow that hold its expected number and that lie behind it
  typedef struct packed {
    logic [NUM_PLANES-1:0] due;
    logic [NUM_PLANES-1:0] behind;
  } marks_t;

  typedef struct packed {
    logic                         en;
    logic [FLOW_INDEX_WIDTH-1:0]  flow;
    logic [NUM_PLANES-1:0]        onehot;
    logic [CELL_ID_WIDTH-1:0]     cell_id;
    logic [SEQ_WIDTH-1:0]         seq;
  } head_set_t;

  // Merge new heads of the flow into a state
  function automatic flow_state_t merge_heads(input flow_state_t state,
                                              input head_set_t [1:0] head_sets);
    flow_state_t result;
    result = state;
    for (int port = 0; port < 2; port++) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (head_sets[port].en && head_sets[port].onehot[plane] &&
            head_sets[port].flow == state.flow) begin
          result.head_valid[plane]  = 1'b1;
          result.head_cell[plane]   = head_sets[port].cell_id;
          result.head_seq[plane]    = head_sets[port].seq;
          result.head_linked[plane] = 1'b0;
        end
      end
    end
    return result;
  endfunction

  // Planes of a flow that get a new head in this cycle
  function automatic logic [NUM_PLANES-1:0] set_planes(input head_set_t [1:0] head_sets,
                                                       input logic [FLOW_INDEX_WIDTH-1:0] flow);
    logic [NUM_PLANES-1:0] planes;
    planes = '0;
    for (int port = 0; port < 2; port++) begin
      if (head_sets[port].en && head_sets[port].flow == flow) planes = planes | head_sets[port].onehot;
    end
    return planes;
  endfunction

  // Note a link made behind a head in this cycle
  function automatic flow_state_t note_link(input flow_state_t state, input logic link_en,
                                            input logic [CELL_ID_WIDTH-1:0] link_tail);
    flow_state_t result;
    result = state;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (link_en && state.head_valid[plane] && state.head_cell[plane] == link_tail) begin
        result.head_linked[plane] = 1'b1;
      end
    end
    return result;
  endfunction

  // The helpers below take a whole flow state and use part of it
  /* verilator lint_off UNUSEDSIGNAL */

  // Head to pop from the heads that hold the expected number and those behind
  // it: the expected number first, the lowest plane first
  function automatic pick_t pick_of(input logic [NUM_PLANES-1:0] due,
                                    input logic [NUM_PLANES-1:0] behind);
    pick_t result;
    logic [NUM_PLANES-1:0] candidates;
    result = '0;
    candidates = (due != '0) ? due : behind;
    result.valid = candidates != '0;
    result.stale = due == '0;
    result.onehot = candidates & (~candidates + 1'b1);
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (result.onehot[plane]) result.plane = PLANE_INDEX_WIDTH'(plane);
    end
    return result;
  endfunction

  function automatic marks_t marks_of(input flow_state_t state);
    marks_t result;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      result.due[plane] = !state.flush && state.head_valid[plane] &&
          state.head_seq[plane] == state.expect_seq;
      result.behind[plane] = state.head_valid[plane] &&
          (state.flush || seq_after(state.expect_seq, state.head_seq[plane]));
    end
    return result;
  endfunction

  // Marks of a queued flow after the new heads of this cycle
  function automatic marks_t merge_marks(input marks_t marks, input flow_state_t state,
                                         input head_set_t [1:0] head_sets);
    marks_t result;
    result = marks;
    for (int port = 0; port < 2; port++) begin
      logic due;
      logic behind;
      due = !state.flush && head_sets[port].seq == state.expect_seq;
      behind = state.flush || seq_after(state.expect_seq, head_sets[port].seq);
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (head_sets[port].en && head_sets[port].onehot[plane] &&
            head_sets[port].flow == state.flow) begin
          result.due[plane]    = due;
          result.behind[plane] = behind;
        end
      end
    end
    return result;
  endfunction

  function automatic logic skip_ready_now(input flow_state_t state);
    return state.skip && state.skip_seq == state.expect_seq;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  head_set_t   [                  1:0] sets;

  // Stages ahead of the active flow
  reseq_held_t                         held;
  reseq_leaving_t                      leaving;
  reseq_flow_ref_t                     request;
  reseq_load_t                         load;
  reseq_skip_merge_t                   merge;
  reseq_expect_t                       load_expect;
  reseq_expect_write_t                 expect_write;
  reseq_expect_write_t                 sweep_write;
  reseq_expect_write_t                 exit_flow;
  reseq_flow_ref_t                     yield_wake;
  logic        [        SEQ_WIDTH-1:0] append_expect_rd_seq;
  logic                                blocked_q;
  logic                                loading_q;
  logic        [ FLOW_INDEX_WIDTH-1:0] load_flow_q;
  logic                                skip_merge;
  logic        [ FLOW_INDEX_WIDTH-1:0] cand_flow;
  logic        [        SEQ_WIDTH-1:0] cand_skip_seq;
  flow_state_t                         loaded;
  flow_state_t                         loaded_raw;
  logic                                loaded_eligible;

  // Loaded flows waiting for the active slot
  flow_state_t                         queue_q             [QUEUE_DEPTH];
  marks_t                              queue_marks_q       [QUEUE_DEPTH];
  logic        [                  1:0] queue_count_q;
  flow_state_t                         queue_head;
  pick_t                               queue_pick;
  logic                                queue_push;

  // Active flow
  logic                                act_valid_q;
  flow_state_t                         act_q;
  logic                                pend_q;
  logic                                pend_capture;
  logic        [PLANE_INDEX_WIDTH-1:0] pend_plane_q;
  logic        [       NUM_PLANES-1:0] pend_onehot_q;
  logic        [       NUM_PLANES-1:0] refill;
  pick_t                               stored_pick;
  logic                                refill_due;
  logic        [    CELL_ID_WIDTH-1:0] stored_cell;
  logic        [        SEQ_WIDTH-1:0] stored_seq;
  logic                                stored_linked;
  logic                                refill_pop;
  logic                                early_pop;
  logic        [    CELL_ID_WIDTH-1:0] queue_cell;
  logic        [        SEQ_WIDTH-1:0] queue_seq;
  logic                                queue_linked;
  logic        [        SEQ_WIDTH-1:0] pop_seq;
  logic                                pop_linked;
  logic        [    CELL_ID_WIDTH-1:0] pend_cell_q;
  logic        [ FLOW_INDEX_WIDTH-1:0] pend_flow_q;
  flow_state_t                         refilled;
  flow_state_t                         eff;
  logic                                pend_linked_q;
  pick_t                               act_pick;
  logic                                act_pop;
  logic                                act_skip;
  logic                                act_leave;
  logic                                act_yield;
  logic                                act_exit;
  logic        [       TURN_WIDTH-1:0] turn_pops_q;
  logic                                skip_queued;
  logic                                yield_wake_q;
  logic        [ FLOW_INDEX_WIDTH-1:0] yield_flow_q;
  logic                                take;
  logic                                take_pop;
  // The skip fields of the popped flow are not needed for the pop
  /* verilator lint_off UNUSEDSIGNAL */
  flow_state_t                         pop_state;
  /* verilator lint_on UNUSEDSIGNAL */
  // The pick of a pop is valid by definition
  /* verilator lint_off UNUSEDSIGNAL */
  pick_t                               pop_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  flow_state_t                         next_act;
  logic                                pop;
  logic        [    CELL_ID_WIDTH-1:0] pop_cell;

  // Loss credit ends
  logic                                loss_push;
  logic                                loss_room;

  // The fill level is only watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [                  1:0] loss_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar port = 0; port < 2; port++) begin : gen_set
    assign sets[port] = '{
            en: head_set_en[port],
            flow: head_set_flow[port],
            onehot: head_set_onehot[port],
            cell_id: head_set_cell[port],
            seq: head_set_seq[port]
        };
  end

  // -------------------------------------------------------------------------
  // Expected numbers, one copy per reader
  // -------------------------------------------------------------------------
  ats_fi_reseq_expect #(
      .NUM_FLOWS       (NUM_FLOWS),
      .FLOW_INDEX_WIDTH(FLOW_INDEX_WIDTH)
  ) u_expect (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_active          (init_active),
      .init_flow            (init_flow),
      .wb_flow              (leaving.wb),
      .expect_write         (expect_write),
      .sweep_write          (sweep_write),
      .load_read            (request),
      .load_expect          (load_expect),
      .append_expect_rd_en  (append_expect_rd_en),
      .append_expect_rd_flow(append_expect_rd_flow),
      .append_expect_rd_seq (append_expect_rd_seq),
      .sweep_expect_rd_en   (sweep_expect_rd_en),
      .sweep_expect_rd_flow (sweep_expect_rd_flow),
      .sweep_expect_rd_seq  (sweep_expect_rd_seq)
  );

  // Write-back of a flow leaving the active slot
  always_comb begin
    exit_flow.valid    = act_exit;
    exit_flow.flow     = FLOW_WIDTH'(act_q.flow);
    exit_flow.expected = '{gap: eff.gap, seq: eff.expect_seq};
    if (act_q.flush) exit_flow.expected = '0;
  end

  assign yield_wake = '{valid: yield_wake_q, flow: FLOW_WIDTH'(yield_flow_q)};

  ats_fi_reseq_writeback #(
      .NUM_FLOWS       (NUM_FLOWS),
      .NUM_PLANES      (NUM_PLANES),
      .FLOW_INDEX_WIDTH(FLOW_INDEX_WIDTH)
  ) u_writeback (
      .clk            (clk),
      .rst_n          (rst_n),
      .exit_flow      (exit_flow),
      .exit_head_cell (eff.head_cell),
      .exit_head_seq  (eff.head_seq),
      .head_set_en    (head_set_en),
      .head_set_flow  (head_set_flow),
      .head_set_onehot(head_set_onehot),
      .yield_wake     (yield_wake),
      .head_wb_en     (head_wb_en),
      .head_wb_flow   (head_wb_flow),
      .head_wb_cell   (head_wb_cell),
      .head_wb_seq    (head_wb_seq),
      .head_wb_keep   (head_wb_keep),
      .expect_write   (expect_write),
      .sweep_write    (sweep_write),
      .leaving        (leaving)
  );

  // -------------------------------------------------------------------------
  // Load stage: wakes, skips and flushes chosen and issued for loading
  // -------------------------------------------------------------------------
  always_comb begin
    held.active_valid = act_valid_q;
    held.active_exit  = act_exit;
    held.active_flow  = FLOW_WIDTH'(act_q.flow);
    held.queue_count  = queue_count_q;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      held.queue_flow[entry] = FLOW_WIDTH'(queue_q[entry].flow);
    end
  end

  ats_fi_reseq_load #(
      .NUM_FLOWS       (NUM_FLOWS),
      .FLOW_INDEX_WIDTH(FLOW_INDEX_WIDTH)
  ) u_load (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_active         (init_active),
      .head_set_en         (head_set_en),
      .head_set_flow       (head_set_flow),
      .head_set_seq        (head_set_seq),
      .append_expect_rd_seq(append_expect_rd_seq),
      .skip_valid          (skip_valid),
      .skip_ready          (skip_ready),
      .skip_flow           (skip_flow),
      .skip_seq            (skip_seq),
      .flush_req_valid     (flush_req_valid),
      .flush_req_flow      (flush_req_flow),
      .flush_req_ready     (flush_req_ready),
      .flushed_rd_flow     (flushed_rd_flow),
      .flushed_rd          (flushed_rd),
      .held                (held),
      .leaving             (leaving),
      .request             (request),
      .load                (load),
      .skip_merge          (merge),
      .blocked_q           (blocked_q)
  );

  assign loading_q     = load.valid;
  assign load_flow_q   = FLOW_INDEX_WIDTH'(load.flow);
  assign skip_merge    = merge.valid;
  assign cand_flow     = FLOW_INDEX_WIDTH'(merge.flow);
  assign cand_skip_seq = merge.skip_seq;

  // The heads of an issued flow are read in the next cycle, from registers
  assign head_rd_en = request.valid;
  assign head_rd_flow = FLOW_INDEX_WIDTH'(request.flow);

  // Captured flow, kept only if it has something to do
  always_comb begin
    flow_state_t raw;
    raw.flow       = load_flow_q;
    raw.flush      = load.flush;
    raw.expect_seq = load_expect.seq;
    raw.gap        = load_expect.gap;
    raw.skip       = load.skip;
    raw.skip_seq   = load.skip_seq;
    raw.head_valid = head_rd_valid;
    raw.head_cell  = head_rd_cell;
    raw.head_seq   = head_rd_seq;
    raw.head_linked = head_rd_linked;
    loaded_raw     = raw;
    loaded         = merge_heads(raw, sets);
  end

  // A flow is kept when it has a head, a skip it can apply, a new head in
  // this cycle or a flush. Whether a head can be released is left to the
  // pick, because the sequence compares on the head read would stretch the
  // queue control past the clock. A kept flow with nothing to do leaves at
  // once.
  assign loaded_eligible = loaded_raw.head_valid != '0 || skip_ready_now(loaded_raw) ||
      set_planes(sets, load_flow_q) != '0 || load.flush;
  assign queue_push = loading_q && loaded_eligible;

  // -------------------------------------------------------------------------
  // Active flow. Every head carries whether a cell has been linked behind it,
  // as of the last cycle. The list popped last cycle takes its next head from
  // the link read, so one list can release in consecutive cycles. A link made
  // in the cycle of the pop is not seen, and the append pipeline repairs it.
  // -------------------------------------------------------------------------
  assign refill_cell = node_rd_next;

  assign refill = (pend_q && pend_linked_q) ? pend_onehot_q : '0;

  always_comb begin
    refilled = act_q;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (refill[plane]) begin
        refilled.head_valid[plane]  = 1'b1;
        refilled.head_cell[plane]   = node_rd_next;
        refilled.head_seq[plane]    = node_rd_seq;
        refilled.head_linked[plane] = refill_linked;
      end
    end
  end

  // New heads join the state after the pick, so a head set in this cycle is
  // picked from the next one
  assign eff = merge_heads(refilled, sets);

  // Pick of the active flow. The refilled head arrives late from the link
  // read, so its compares are made once and chosen per plane, and the cell
  // is chosen by the one-hot pick.
  // Only one head can hold the expected number, so a refilled head that holds
  // it wins outright, and the other heads are picked from registers alone
  always_comb begin
    logic [NUM_PLANES-1:0] due;
    logic [NUM_PLANES-1:0] behind;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      due[plane] = !act_q.flush && !refill[plane] && act_q.head_valid[plane] &&
          act_q.head_seq[plane] == act_q.expect_seq;
      behind[plane] = !refill[plane] && act_q.head_valid[plane] &&
          (act_q.flush || seq_after(act_q.expect_seq, act_q.head_seq[plane]));
    end
    stored_pick = pick_of(due, behind);
  end

  assign refill_due = refill != '0 && !act_q.flush && !act_yield &&
      node_rd_seq == act_q.expect_seq;

  always_comb begin
    act_pick = stored_pick;
    if (refill_due) begin
      act_pick = '{valid: 1'b1, stale: 1'b0, onehot: refill, plane: pend_plane_q};
    end
  end

  always_comb begin
    stored_cell   = '0;
    stored_seq    = '0;
    stored_linked = 1'b0;
    queue_cell   = '0;
    queue_seq    = '0;
    queue_linked = 1'b0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (stored_pick.onehot[plane]) begin
        stored_cell   = stored_cell | act_q.head_cell[plane];
        stored_seq    = stored_seq | act_q.head_seq[plane];
        stored_linked = stored_linked | act_q.head_linked[plane];
      end
      if (queue_pick.onehot[plane]) begin
        queue_cell   = queue_cell | queue_q[0].head_cell[plane];
        queue_seq    = queue_seq | queue_q[0].head_seq[plane];
        queue_linked = queue_linked | queue_q[0].head_linked[plane];
      end
    end
  end

  // Turns. The active flow gives up its slot, with its state written back and
  // its wake set again, once it has released TURN_POPS cells while another
  // flow is queued, while a queued flow carries a skip, or once a skip or a
  // flush could not be taken. A turn ends in place of a pop, and the flow
  // taken in its cycle pops in it. A flow with a skip it can apply or a flush
  // keeps its slot, so a declared loss is never dropped.
  always_comb begin
    skip_queued = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      skip_queued = skip_queued || (2'(entry) < queue_count_q && queue_q[entry].skip);
    end
  end

  assign act_yield = act_valid_q && !act_q.flush && !skip_ready_now(act_q) &&
      (blocked_q || (queue_count_q != '0 &&
                     (turn_pops_q == TURN_WIDTH'(TURN_POPS) || skip_queued)));

  assign act_pop = act_valid_q && act_pick.valid && release_allow && !act_yield;
  // A refilled head is only checked for the expected number in its first
  // cycle, so the flow neither skips nor leaves until it has been checked whole.
  // Without a refill only the stored pick counts, which keeps the link read
  // off these terms. A flushed flow leaves only when its close can go out.
  assign act_skip = act_valid_q && !act_q.flush && !stored_pick.valid && skip_ready_now(eff) &&
      refill == '0;
  assign act_leave = act_valid_q && !stored_pick.valid &&
      !(skip_ready_now(eff) && !act_q.flush) && refill == '0 && (!act_q.flush || release_allow);
  assign flush_close_valid = act_leave && act_q.flush;
  assign flush_close_flow = act_q.flow;

  assign queue_head = merge_heads(queue_q[0], sets);
  assign queue_pick = pick_of(queue_marks_q[0].due, queue_marks_q[0].behind);
  assign act_exit = act_leave || act_yield;
  assign take = (!act_valid_q || act_exit) && queue_count_q != '0;
  // A flushed flow's close takes the release slot of its last cycle, so the
  // flow taken then pops from the next cycle
  assign take_pop = take && queue_pick.valid && release_allow && !(act_valid_q && act_q.flush);

  // Pop from the active flow, or from the flow taken in this cycle. A take
  // and a pop of the active flow never meet, so the take chooses.
  assign pop = act_pop || take_pop;

  // Load the popped fields whenever a pop can happen, which keeps the late
  // pop decision off their enables. They are read only while pend_q is set.
  assign pend_capture = release_allow && (act_valid_q || queue_count_q != '0);
  assign pop_state = take ? queue_q[0] : refilled;
  assign pop_pick = take ? queue_pick : act_pick;
  // The refilled head is chosen last, so the link read reaches the pop
  // through one multiplexer
  assign refill_pop = act_valid_q && release_allow && refill_due;
  assign early_pop = act_valid_q && release_allow && !act_yield && stored_pick.valid;
  assign pop_cell = refill_pop ? node_rd_next : early_pop ? stored_cell : queue_cell;
  assign pop_seq = refill_pop ? node_rd_seq : early_pop ? stored_seq : queue_seq;
  assign pop_linked = refill_pop ? refill_linked : early_pop ? stored_linked : queue_linked;

  always_comb begin
    next_act = act_q;
    if (act_valid_q && !act_exit) next_act = eff;
    if (take) next_act = queue_head;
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
    if (skip_merge && next_act.flow == cand_flow) begin
      next_act.skip     = 1'b1;
      next_act.skip_seq = cand_skip_seq;
    end
    next_act = note_link(next_act, link_now_en, link_now_tail);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_q  <= 1'b0;
      act_q        <= '0;
      pend_q       <= 1'b0;
      pend_plane_q <= '0;
      pend_onehot_q <= '0;
      pend_cell_q  <= '0;
      pend_flow_q  <= '0;
      pend_linked_q <= 1'b0;
    end else begin
      if (act_valid_q || take) begin
        act_valid_q <= (act_valid_q && !act_exit) || take;
        act_q       <= next_act;
      end
      if (pend_q || pop) pend_q <= pop;
      if (pend_capture) begin
        pend_plane_q <= pop_pick.plane;
        pend_onehot_q <= pop_pick.onehot;
        pend_cell_q  <= pop_cell;
        pend_flow_q  <= pop_state.flow;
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
      if (act_yield || yield_wake_q) yield_wake_q <= act_yield && !act_leave && eff.head_valid != '0;
      if (act_yield) yield_flow_q <= act_q.flow;
    end
  end

  // Read the popped cell's link only if it has one. A link written in this
  // cycle is left to the repair, so the read never meets that write. The
  // enable is built per source of the pop, so the link read reaches it through
  // the refill compare alone.
  assign node_rd_en = (refill_pop && refill_linked) ||
      (early_pop && !refill_due && stored_linked) || (take_pop && queue_linked);
  // The address has a multiplexer of its own, chosen by the refill compare
  // alone, because the RAM's address pins are a heavy load. A refilled head
  // that is due is popped whenever anything is, so the choice is the same.
  assign node_rd_cell = refill_due ? node_rd_next : early_pop ? stored_cell : queue_cell;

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

  // -------------------------------------------------------------------------
  // Loaded flow queue. Each entry keeps its marks, so the pick of the head
  // entry needs no sequence compare.
  // -------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        queue_q[entry]       <= '0;
        queue_marks_q[entry] <= '0;
      end
    end else begin
      flow_state_t shifted[QUEUE_DEPTH];
      marks_t shifted_marks[QUEUE_DEPTH];
      logic [1:0] count;
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        shifted[entry] = note_link(merge_heads(queue_q[entry], sets), link_now_en, link_now_tail);
        shifted_marks[entry] = merge_marks(queue_marks_q[entry], queue_q[entry], sets);
        if (skip_merge && queue_q[entry].flow == cand_flow) begin
          shifted[entry].skip     = 1'b1;
          shifted[entry].skip_seq = cand_skip_seq;
        end
      end
      count = queue_count_q;
      if (take) begin
        for (int entry = 0; entry < QUEUE_DEPTH - 1; entry++) begin
          shifted[entry]       = shifted[entry+1];
          shifted_marks[entry] = shifted_marks[entry+1];
        end
        count = count - 1'b1;
      end
      if (queue_push) begin
        shifted[count]       = note_link(loaded, link_now_en, link_now_tail);
        shifted_marks[count] = marks_of(loaded);
        count = count + 1'b1;
      end
      if (queue_count_q != '0 || queue_push) begin
        queue_count_q <= count;
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          queue_q[entry]       <= shifted[entry];
          queue_marks_q[entry] <= shifted_marks[entry];
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign release_valid = pop;
  assign release_cell = '{
          has_cell: 1'b1,
          cell_id: pop_cell,
          mcast: 1'b0,
          index: FLOW_WIDTH'(pop_state.flow),
          gap: pop_state.gap && !pop_pick.stale,
          drop: pop_pick.stale
      };
  assign release_seq = pop_seq;
  assign stale_drop = pop && pop_pick.stale;
  assign flush_drop = pop && pop_state.flush;

  assign loss_push = act_skip && loss_room;
  assign loss_declared = loss_push;

  ats_fifo_flop #(
      .WIDTH($bits(credit_end_t)),
      .DEPTH(2)
  ) u_loss_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (loss_push),
      .in_ready (loss_room),
      .in_data  (credit_end_t'(FLOW_WIDTH'(act_q.flow))),
      .out_valid(loss_valid),
      .out_ready(loss_ready),
      .out_data (loss),
      .count    (loss_count)
  );

endmodule
