// Scheduler request and credit engine

module ats_fi_voq_sched_engine
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NODES = 33292,
    parameter int STEP_SLOTS = 8,
    parameter int GRANT_DEPTH = 4,
    parameter int NUM_UNICAST = NUM_FI * NUM_CLASSES,
    parameter int NUM_QUEUES = NUM_UNICAST + NUM_CLASSES,
    parameter int QUEUE_WIDTH = $clog2(NUM_QUEUES),
    parameter int UNICAST_WIDTH = $clog2(NUM_UNICAST),
    parameter int NODE_WIDTH = $clog2(NODES)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic [CREDIT_COUNT_WIDTH-1:0]                    request_window,
    // Grants, returns due and queues wanting service
    input  logic                                             grant_valid,
    input  logic [     UNICAST_WIDTH-1:0]                    grant_voq,
    input  logic [CREDIT_COUNT_WIDTH-1:0]                    grant_total,
    output logic                                             grant_dropped,
    // Session flush of the eight VOQs of one destination
    input  logic                                             flush_valid,
    input  logic [       FI_ID_WIDTH-1:0]                    flush_dest,
    output logic                                             flush_ready,
    input  logic                                             return_valid,
    input  logic [     UNICAST_WIDTH-1:0]                    return_voq,
    output logic                                             return_take,
    input  logic [       NUM_UNICAST-1:0]                    used,
    input  logic                                             want_pick_valid,
    input  logic [       QUEUE_WIDTH-1:0]                    want_pick_voq,
    output logic                                             want_pick_take,
    // Step lists
    output logic                                             tail_read_valid,
    output logic [       QUEUE_WIDTH-1:0]                    tail_read_voq,
    input  logic [        NODE_WIDTH-1:0]                    tail_read_node,
    output logic                                             node_read_valid,
    output logic [        NODE_WIDTH-1:0]                    node_read_addr,
    input  logic [        NODE_WIDTH-1:0]                    node_read_next,
    input  logic [     SEG_LEN_WIDTH-1:0]                    node_read_cells,
    input  logic [       GROUP_WIDTH-1:0]                    node_read_group,
    output logic                                             free_push_valid,
    output logic [        NODE_WIDTH-1:0]                    free_push_node,
    // Open steps
    output logic [       QUEUE_WIDTH-1:0]                    open_read_voq,
    input  logic [     SEG_LEN_WIDTH-1:0]                    open_read_cells,
    input  logic                                             touch_valid,
    input  logic [       QUEUE_WIDTH-1:0]                    touch_voq,
    input  logic                                             touch_next_valid,
    input  logic [       QUEUE_WIDTH-1:0]                    touch_next_voq,
    output logic                                             take_ahead_valid,
    output logic [       QUEUE_WIDTH-1:0]                    take_ahead_voq,
    // Credit balances
    output logic [     UNICAST_WIDTH-1:0]                    balance_read_voq,
    input  logic [CREDIT_COUNT_WIDTH-1:0]                    balance_read,
    input  logic                                             balance_pending,
    output logic                                             adjust_valid,
    output logic                                             adjust_clear,
    output logic [     UNICAST_WIDTH-1:0]                    adjust_voq,
    output logic [     UNICAST_WIDTH-1:0]                    adjust_ahead_voq,
    output logic                                             adjust_ahead_valid,
    output logic [CREDIT_COUNT_WIDTH-1:0]                    adjust_add,
    output logic [CREDIT_COUNT_WIDTH-1:0]                    adjust_sub,
    // Multicast head segments
    input  logic [       NUM_CLASSES-1:0]                    head_valid,
    output logic                                             head_load_valid,
    output logic [       CLASS_WIDTH-1:0]                    head_load_class,
    output logic [     SEG_LEN_WIDTH-1:0]                    head_load_cells,
    output logic [       GROUP_WIDTH-1:0]                    head_load_group,
    // Flags
    output logic                                             want_set_valid,
    output logic [       QUEUE_WIDTH-1:0]                    want_set_voq,
    output logic                                             used_set_valid,
    output logic [     UNICAST_WIDTH-1:0]                    used_set_voq,
    output logic                                             blocked_valid,
    output logic                                             blocked,
    output logic                                             request_changed_valid,
    output logic                                             status_changed_valid,
    output logic [     UNICAST_WIDTH-1:0]                    changed_voq,
    // Reported totals
    output logic                                             report_write_valid,
    output logic [     UNICAST_WIDTH-1:0]                    report_write_voq,
    output logic [CREDIT_COUNT_WIDTH-1:0]                    report_req_total,
    output logic [CREDIT_COUNT_WIDTH-1:0]                    report_seg_end,
    output logic [CREDIT_COUNT_WIDTH-1:0]                    report_ret_total,
    output logic [       NUM_UNICAST-1:0]                    report_valid,
    // Sequence numbers restart at zero after a flush
    output logic                                             seq_clear_valid,
    output logic [     UNICAST_WIDTH-1:0]                    seq_clear_voq,
    // Returns in flight hold the issue of their VOQ
    output logic [                   4:0]                    hold_valid,
    output logic [                   4:0][UNICAST_WIDTH-1:0] hold_voq
);

  localparam int CNT = CREDIT_COUNT_WIDTH;
  localparam int SLOT_WIDTH = $clog2(STEP_SLOTS + 1);

  typedef enum logic [1:0] {
    OP_SERVICE = 2'd0,
    OP_GRANT   = 2'd1,
    OP_RETURN  = 2'd2,
    OP_FLUSH   = 2'd3
  } op_kind_e;

  typedef enum logic [1:0] {
    STEP_NONE  = 2'd0,
    STEP_FRONT = 2'd1,
    STEP_LIST  = 2'd2,
    STEP_OPEN  = 2'd3
  } step_source_e;

  // Ends of requested steps not yet used, oldest first; the newest is the
  // request total
  typedef struct packed {
    logic [NODE_WIDTH-1:0]          cur;
    logic [CNT-1:0]                 req_total;
    logic [CNT-1:0]                 grant_total;
    logic [CNT-1:0]                 front;
    logic [CNT-1:0]                 ret_total;
    logic [SLOT_WIDTH-1:0]          end_count;
    logic [STEP_SLOTS-1:0][CNT-1:0] ends;
  } state_t;

  typedef struct packed {
    logic                   valid;
    op_kind_e               kind;
    logic [QUEUE_WIDTH-1:0] voq;
    logic [CNT-1:0]         grant;
  } op_t;

  localparam int STATE_WIDTH = $bits(state_t);

  // ---------------------------------------------------------------------------
  // Operation choice (E0)
  // ---------------------------------------------------------------------------
  op_t                                     op0;
  op_t                                     op0_q;
  op_t                                     op1_q;
  op_t                                     op2_q;
  op_t                                     op3_q;
  // The grant total is used before commit
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                                     op4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [            4:0]                  pipe_valid;
  logic [            4:0][QUEUE_WIDTH-1:0] pipe_voq;
  logic                                    choice_valid;
  logic                                    choice_grant;
  logic                                    choice_flush;
  logic                                    choice_return;
  logic [QUEUE_WIDTH-1:0]                  choice_voq;
  logic [        CNT-1:0]                  choice_total;

  assign pipe_valid = {op4_q.valid, op3_q.valid, op2_q.valid, op1_q.valid, op0_q.valid};
  assign pipe_voq   = {op4_q.voq, op3_q.voq, op2_q.voq, op1_q.voq, op0_q.voq};

  ats_fi_voq_sched_intake #(
      .NUM_FI       (NUM_FI),
      .GRANT_DEPTH  (GRANT_DEPTH),
      .NUM_UNICAST  (NUM_UNICAST),
      .QUEUE_WIDTH  (QUEUE_WIDTH),
      .UNICAST_WIDTH(UNICAST_WIDTH),
      .PIPE_STAGES  (5)
  ) u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .grant_valid    (grant_valid),
      .grant_voq      (grant_voq),
      .grant_total    (grant_total),
      .grant_dropped  (grant_dropped),
      .flush_valid    (flush_valid),
      .flush_dest     (flush_dest),
      .flush_ready    (flush_ready),
      .return_valid   (return_valid),
      .return_voq     (return_voq),
      .return_take    (return_take),
      .want_pick_valid(want_pick_valid),
      .want_pick_voq  (want_pick_voq),
      .want_pick_take (want_pick_take),
      .pipe_valid     (pipe_valid),
      .pipe_voq       (pipe_voq),
      .choice_valid   (choice_valid),
      .choice_grant   (choice_grant),
      .choice_flush   (choice_flush),
      .choice_return  (choice_return),
      .choice_voq     (choice_voq),
      .choice_total   (choice_total),
      .hold_valid     (hold_valid),
      .hold_voq       (hold_voq)
  );

  always_comb begin
    op0 = '0;
    op0.valid = choice_valid;
    op0.kind = choice_flush ? OP_FLUSH : choice_grant ? OP_GRANT : choice_return ? OP_RETURN : OP_SERVICE;
    op0.voq = choice_voq;
    op0.grant = choice_total;
  end

  // State and tail reads
  logic   [      NUM_QUEUES-1:0] state_valid_q;
  logic                          commit_valid_q;
  logic   [     QUEUE_WIDTH-1:0] commit_voq_q;
  logic   [(1<<QUEUE_WIDTH)-1:0] state_valid_padded;
  logic   [     STATE_WIDTH-1:0] state_rdata;
  logic                          state_write;
  state_t                        state_next;

  // The reads take a copy of the queue number of their own, because the
  // macro address pins and the flag lookup loaded the copy that the pipeline
  // compares against the next choice, and that compare missed the clock. The
  // copy equals op0_q from reset on, so it is kept apart in synthesis.
  (* keep *) logic                          read_valid_q;
  (* keep *) logic   [     QUEUE_WIDTH-1:0] read_voq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_voq_q   <= '0;
    end else begin
      read_valid_q <= op0.valid;
      read_voq_q   <= op0.voq;
    end
  end

  ats_ram_1r1w #(
      .DATA_WIDTH(STATE_WIDTH),
      .DEPTH     (NUM_QUEUES)
  ) u_state (
      .clk    (clk),
      .rd_en  (read_valid_q),
      .rd_addr(read_voq_q),
      .rd_data(state_rdata),
      .wr_en  (state_write),
      .wr_addr(op4_q.voq),
      .wr_data(state_next)
  );

  // Register the choice ahead of the reads, which fan out to wide tables
  assign tail_read_valid = read_valid_q;
  assign balance_read_voq = op1_q.voq[UNICAST_WIDTH-1:0];
  assign tail_read_voq = read_voq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op0_q <= '0;
      op1_q <= '0;
      op2_q <= '0;
      op3_q <= '0;
      op4_q <= '0;
    end else begin
      op0_q <= op0;
      op1_q <= op0_q;
      op2_q <= op1_q;
      op3_q <= op2_q;
      op4_q <= op3_q;
    end
  end

  // ---------------------------------------------------------------------------
  // State in hand (E1): read the next step node
  // ---------------------------------------------------------------------------
  logic   state_known_q;
  state_t state1;
  logic   touched1;

  // Pad the flags to the index range, so a read can never pass their end
  assign state_valid_padded = (1 << QUEUE_WIDTH)'(state_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_known_q <= 1'b0;
    else state_known_q <= state_valid_padded[read_voq_q];
  end

  // A queue never written starts empty on its own sentinel node
  always_comb begin
    state1 = state_known_q ? state_t'(state_rdata) : '0;
    if (!state_known_q) state1.cur = NODE_WIDTH'(op1_q.voq);
  end

  assign node_read_valid = op1_q.valid && (tail_read_node != state1.cur);
  assign node_read_addr = state1.cur;
  assign touched1 = touch_valid && (touch_voq == op1_q.voq);

  state_t                           state2_q;
  logic   [STEP_SLOTS-1:0][CNT-1:0] gap2_q;
  logic                             grant_ok2_q;
  logic   [       CNT-1:0]          grant_gap2_q;
  logic   [       CNT-1:0]          outstanding2_q;
  logic   [       CNT-1:0]          grant_gap1;
  logic                             grant_ok1;

  // Take a grant total only if it is ahead of G and not ahead of R. The check
  // is made as soon as the state is read.
  assign grant_gap1 = op1_q.grant - state1.grant_total;
  assign grant_ok1 = (op1_q.kind == OP_GRANT) && count_ahead(
      op1_q.grant, state1.grant_total
  ) && !count_ahead(
      op1_q.grant, state1.req_total
  );
  logic                  listed2_q;
  logic [NODE_WIDTH-1:0] tail2_q;
  logic                  touched2_q;

  always_ff @(posedge clk) begin
    if (op1_q.valid) begin
      state2_q <= state1;
      for (int i = 0; i < STEP_SLOTS; i++) gap2_q[i] <= state1.ends[i] - state1.grant_total;
      grant_ok2_q <= grant_ok1;
      grant_gap2_q <= grant_gap1;
      outstanding2_q <= grant_ok1 ? state1.req_total - op1_q.grant :
          state1.req_total - state1.grant_total;
      listed2_q <= (tail_read_node != state1.cur);
      tail2_q <= tail_read_node;
      touched2_q <= touched1 || (touch_next_valid && touch_next_voq == op1_q.voq);
    end
  end

  // ---------------------------------------------------------------------------
  // Node in hand (E2a): grant, used steps and return candidates
  // ---------------------------------------------------------------------------
  logic [       CNT-1:0]          grant_new;
  logic [       CNT-1:0]          delta;
  logic [STEP_SLOTS-1:0]          end_done;
  logic [STEP_SLOTS-1:0]          end_above;
  logic [STEP_SLOTS-1:0]          end_fits;
  logic [STEP_SLOTS-1:0][CNT-1:0] end_back;
  logic [STEP_SLOTS-1:0][CNT-1:0] front_after;
  logic [STEP_SLOTS-1:0][CNT-1:0] ret_after;
  logic                           grant_ok;
  logic                           touched2;


  assign open_read_voq = op2_q.voq;
  // Segments are matched a cycle ahead, from the one arriving at the intake
  assign touched2 = touched2_q;

  // Grant checked in the last stage
  assign grant_ok = grant_ok2_q;
  assign grant_new = grant_ok ? op2_q.grant : state2_q.grant_total;
  assign delta = grant_ok2_q ? grant_gap2_q : '0;

  // A step end is used when it is not ahead of the credit used, G less the
  // balance. Its distance from G is taken a stage early.
  function automatic logic ahead_of_zero(input logic [CNT-1:0] distance);
    return (distance != '0) && !distance[CNT-1];
  endfunction

  // Step ends and R less the credit used so far (G less the balance), which a
  // flush keeps as the new session's requests. They share the sum that finds
  // the used steps, so the decide stage needs no adder for them.
  logic [STEP_SLOTS-1:0][CNT-1:0] end_unused;
  logic [       CNT-1:0]          req_unused;

  always_comb begin
    for (int i = 0; i < STEP_SLOTS; i++) begin
      end_unused[i] = gap2_q[i] + balance_read - CNT'(balance_pending);
    end
    req_unused = state2_q.req_total - state2_q.grant_total + balance_read - CNT'(balance_pending);
  end

  // Count the used steps here, to keep the pop shift in the next stage short
  logic [SLOT_WIDTH-1:0] done_count;

  always_comb begin
    done_count = '0;
    for (int i = 0; i < STEP_SLOTS; i++) done_count = done_count + SLOT_WIDTH'(end_done[i]);
  end

  // Step ends used, above the new G, and within a return's reach
  always_comb begin
    for (int i = 0; i < STEP_SLOTS; i++) begin
      logic present;
      present        = (SLOT_WIDTH'(i) < state2_q.end_count);
      end_done[i]    = present && !ahead_of_zero(end_unused[i]);
      end_above[i]   = present && count_ahead(state2_q.ends[i], grant_new);
      end_back[i]    = state2_q.grant_total - state2_q.ends[i];
      end_fits[i]    = present && (end_back[i] <= request_window);
      front_after[i] = state2_q.front + end_back[i];
      ret_after[i]   = state2_q.ret_total + end_back[i];
    end
  end

  state_t                              state3_q;
  logic   [          CNT-1:0]          grant_new3_q;
  logic   [          CNT-1:0]          delta3_q;
  logic   [   SLOT_WIDTH-1:0]          pops3_q;
  logic   [   SLOT_WIDTH-1:0]          kept3_q;
  logic   [   STEP_SLOTS-1:0]          end_above3_q;
  logic   [   STEP_SLOTS-1:0]          end_fits3_q;
  logic   [   STEP_SLOTS-1:0][CNT-1:0] end_back3_q;
  logic   [   STEP_SLOTS-1:0][CNT-1:0] front_after3_q;
  logic   [   STEP_SLOTS-1:0][CNT-1:0] ret_after3_q;
  logic                                listed3_q;
  logic   [   NODE_WIDTH-1:0]          tail3_q;
  logic   [   NODE_WIDTH-1:0]          next3_q;
  logic   [SEG_LEN_WIDTH-1:0]          node_cells3_q;
  logic   [  GROUP_WIDTH-1:0]          node_group3_q;
  logic   [SEG_LEN_WIDTH-1:0]          open3_q;
  logic                                touched3_q;
  logic                                head_valid3_q;
  logic   [          CNT-1:0]          outstanding3_q;
  logic                                used3_q;
  logic   [   STEP_SLOTS-1:0][CNT-1:0] end_unused3_q;
  logic   [          CNT-1:0]          req_unused3_q;

  always_ff @(posedge clk) begin
    if (op2_q.valid) begin
      state3_q       <= state2_q;
      grant_new3_q   <= grant_new;
      delta3_q       <= delta;
      pops3_q        <= done_count;
      kept3_q        <= state2_q.end_count - done_count;
      end_above3_q   <= end_above;
      end_fits3_q    <= end_fits;
      end_back3_q    <= end_back;
      front_after3_q <= front_after;
      ret_after3_q   <= ret_after;
      listed3_q      <= listed2_q;
      tail3_q        <= tail2_q;
      next3_q        <= node_read_next;
      node_cells3_q  <= node_read_cells;
      node_group3_q  <= node_read_group;
      open3_q        <= open_read_cells;
      touched3_q     <= touched2 || (touch_next_valid && touch_next_voq == op2_q.voq);
      head_valid3_q  <= head_valid[op2_q.voq[CLASS_WIDTH-1:0]];
      outstanding3_q <= outstanding2_q;
      used3_q        <= used[op2_q.voq[UNICAST_WIDTH-1:0]];
      end_unused3_q  <= end_unused;
      req_unused3_q  <= req_unused;
    end
  end

  // ---------------------------------------------------------------------------
  // Decide (E2b): pop used steps, return, request the next step
  // ---------------------------------------------------------------------------
  logic                                   unicast3;
  logic                                   touched3;
  logic         [SLOT_WIDTH-1:0]          pops;
  logic         [SLOT_WIDTH-1:0]          kept;
  logic         [STEP_SLOTS-1:0][CNT-1:0] ends_left;
  logic         [STEP_SLOTS-1:0]          above_left;
  logic         [STEP_SLOTS-1:0]          fits_left;
  logic         [STEP_SLOTS-1:0][CNT-1:0] back_left;
  logic         [STEP_SLOTS-1:0][CNT-1:0] front_left;
  logic         [STEP_SLOTS-1:0][CNT-1:0] ret_left;
  logic         [STEP_SLOTS-1:0][CNT-1:0] unused_left;
  logic         [       CNT-1:0]          front_returned;
  logic         [       CNT-1:0]          ret_returned;
  logic                                   do_return;
  logic         [       CNT-1:0]          returned;
  logic         [SLOT_WIDTH-1:0]          return_kept;
  step_source_e                           source;
  logic         [       CNT-1:0]          step;
  logic                                   fits;
  logic                                   do_request;
  logic                                   do_load;
  logic                                   flush3;
  state_t                                 flushed;
  logic         [       CNT-1:0]          flushed_seg_end;
  state_t                                 decided;
  logic         [       CNT-1:0]          seg_end;
  logic                                   more;

  assign unicast3 = (int'(op3_q.voq) < NUM_UNICAST);
  assign touched3 = touched3_q;

  always_comb begin
    pops = pops3_q;
    kept = kept3_q;
    ends_left = '0;
    above_left = '0;
    fits_left = '0;
    back_left = '0;
    front_left = '0;
    ret_left = '0;
    unused_left = '0;
    for (int i = 0; i < STEP_SLOTS; i++) begin
      for (int j = 0; j < STEP_SLOTS; j++) begin
        if (SLOT_WIDTH'(j) == SLOT_WIDTH'(i) + pops) begin
          ends_left[i] = state3_q.ends[j];
          above_left[i] = end_above3_q[j];
          fits_left[i] = end_fits3_q[j];
          back_left[i] = end_back3_q[j];
          front_left[i] = front_after3_q[j];
          ret_left[i] = ret_after3_q[j];
          unused_left[i] = end_unused3_q[j];
        end
      end
    end
  end

  // A return gives back whole steps past the one in use, no more than the
  // request window at once, and only when every requested step is granted.
  // The front and returned total after each possible return are summed a
  // stage early.
  // A grant or an issue since the sweep queued the return cancels it.
  always_comb begin
    do_return      = 1'b0;
    returned       = '0;
    front_returned = '0;
    ret_returned   = '0;
    return_kept    = kept;
    if (op3_q.kind == OP_RETURN && unicast3 && !used3_q &&
        state3_q.req_total == state3_q.grant_total && kept > SLOT_WIDTH'(1)) begin
      for (int i = STEP_SLOTS - 2; i >= 0; i--) begin
        if (SLOT_WIDTH'(i) < kept - 1'b1 && fits_left[i]) begin
          do_return      = 1'b1;
          returned       = back_left[i];
          front_returned = front_left[i];
          ret_returned   = ret_left[i];
          return_kept    = SLOT_WIDTH'(i + 1);
        end
      end
    end
  end

  // Next step: returned cells first, then closed steps, then the open step
  always_comb begin
    source = STEP_NONE;
    step   = '0;
    if (state3_q.front != '0) begin
      source = STEP_FRONT;
      step   = state3_q.front;
    end else if (listed3_q) begin
      source = STEP_LIST;
      step   = CNT'(node_cells3_q);
    end else if (open3_q != '0 && !touched3) begin
      source = STEP_OPEN;
      step   = CNT'(open3_q);
    end
  end

  assign fits = (kept < SLOT_WIDTH'(STEP_SLOTS)) &&
      ((outstanding3_q == '0) || (outstanding3_q + step <= request_window));
  assign flush3 = unicast3 && op3_q.kind == OP_FLUSH;
  assign do_request = unicast3 && (op3_q.kind != OP_RETURN) && !flush3 && (source != STEP_NONE) &&
      fits;
  assign do_load = !unicast3 && !head_valid3_q && listed3_q;

  always_comb begin
    decided = state3_q;
    decided.grant_total = grant_new3_q;
    decided.ends = ends_left;
    decided.end_count = kept;
    // The returned cells are added to the kept ends at commit
    if (do_return) begin
      for (int i = 0; i < STEP_SLOTS; i++) begin
        if (SLOT_WIDTH'(i) >= return_kept) decided.ends[i] = '0;
      end
      decided.end_count = return_kept;
      decided.front     = front_returned;
      decided.ret_total = ret_returned;
    end
    if (do_request) begin
      decided.req_total = state3_q.req_total + step;
      decided.ends[kept[$clog2(STEP_SLOTS)-1:0]] = state3_q.req_total + step;
      decided.end_count = kept + 1'b1;
      if (source == STEP_FRONT) decided.front = '0;
    end
    if ((do_request && source == STEP_LIST) || do_load) decided.cur = next3_q;
    if (flush3) decided = flushed;
  end

  // A flush starts a new session at zero: the steps requested and not yet
  // sent are requested again from zero, the returned cells stay at the front,
  // and the grant and returned totals are cleared
  always_comb begin
    flushed             = state3_q;
    flushed.req_total   = req_unused3_q;
    flushed.grant_total = '0;
    flushed.ret_total   = '0;
    flushed.end_count   = kept;
    for (int i = 0; i < STEP_SLOTS; i++) begin
      flushed.ends[i] = (SLOT_WIDTH'(i) < kept) ? unused_left[i] : '0;
    end
    flushed_seg_end = (kept != '0) ? flushed.ends[0] : flushed.req_total;
  end

  // Oldest requested step end above the grant total, or the request total
  always_comb begin
    seg_end = decided.req_total;
    for (int i = STEP_SLOTS - 1; i >= 0; i--) begin
      if (SLOT_WIDTH'(i) < kept && above_left[i]) seg_end = ends_left[i];
    end
  end

  // Come back while there is more to request and the last request went
  // through, or after a return to request its cells
  always_comb begin
    more = do_return || flush3;
    if (do_request && source == STEP_FRONT) more = listed3_q || (open3_q != '0);
    if (do_request && source == STEP_LIST) more = (next3_q != tail3_q) || (open3_q != '0);
  end

  // ---------------------------------------------------------------------------
  // Commit (E3)
  // ---------------------------------------------------------------------------
  state_t                     state4_q;
  logic                       do_return4_q;
  logic                       do_load4_q;
  logic                       list_step4_q;
  logic   [          CNT-1:0] delta4_q;
  logic   [          CNT-1:0] returned4_q;
  logic   [          CNT-1:0] seg_end4_q;
  logic                       more4_q;
  logic   [SEG_LEN_WIDTH-1:0] load_cells4_q;
  logic   [  GROUP_WIDTH-1:0] load_group4_q;
  logic   [   NODE_WIDTH-1:0] freed4_q;
  logic                       changed4_q;
  logic                       blocked4_q;
  logic                       flush4_q;

  always_ff @(posedge clk) begin
    if (op3_q.valid) begin
      state4_q      <= decided;
      do_return4_q  <= do_return;
      do_load4_q    <= do_load;
      list_step4_q  <= (do_request && source == STEP_LIST) || do_load;
      delta4_q      <= delta3_q;
      returned4_q   <= returned;
      seg_end4_q    <= flush3 ? flushed_seg_end : seg_end;
      flush4_q      <= flush3;
      more4_q       <= more;
      load_cells4_q <= node_cells3_q;
      load_group4_q <= node_group3_q;
      freed4_q      <= state3_q.cur;
      changed4_q    <= do_request || (delta3_q != '0) || do_return || flush3;
      blocked4_q    <= (source != STEP_NONE) && (kept == SLOT_WIDTH'(STEP_SLOTS));
    end
  end

  // Add the returned cells to the kept ends
  always_comb begin
    state_next = state4_q;
    if (do_return4_q) begin
      for (int i = 0; i < STEP_SLOTS; i++) begin
        if (SLOT_WIDTH'(i) < state4_q.end_count)
          state_next.ends[i] = state4_q.ends[i] + returned4_q;
      end
    end
  end

  logic unicast4;
  assign unicast4 = (int'(op4_q.voq) < NUM_UNICAST);

  assign state_write = op4_q.valid;
  assign take_ahead_valid = op3_q.valid && do_request && source == STEP_OPEN;
  assign take_ahead_voq = op3_q.voq;

  assign free_push_valid = op4_q.valid && list_step4_q;
  assign free_push_node = freed4_q;

  assign adjust_valid = op4_q.valid && (delta4_q != '0 || do_return4_q || flush4_q);
  assign adjust_clear = flush4_q;
  assign adjust_voq = op4_q.voq[UNICAST_WIDTH-1:0];
  assign adjust_ahead_voq = op3_q.voq[UNICAST_WIDTH-1:0];
  assign adjust_ahead_valid = op3_q.valid;
  assign adjust_add = delta4_q;
  assign adjust_sub = do_return4_q ? returned4_q : '0;

  assign head_load_valid = op4_q.valid && do_load4_q;
  assign head_load_class = op4_q.voq[CLASS_WIDTH-1:0];
  assign head_load_cells = load_cells4_q;
  assign head_load_group = load_group4_q;

  assign want_set_valid = op4_q.valid && more4_q;
  assign want_set_voq = commit_voq_q;
  assign used_set_valid = op4_q.valid && (delta4_q != '0);

  // A request refused only for want of step slots waits for cells to issue
  assign blocked_valid = op4_q.valid && unicast4 && op4_q.kind != OP_RETURN;
  assign blocked = blocked4_q;
  assign used_set_voq = commit_voq_q[UNICAST_WIDTH-1:0];

  assign request_changed_valid = op4_q.valid && unicast4 && changed4_q;
  assign status_changed_valid = op4_q.valid && unicast4 && (do_return4_q || flush4_q);
  assign changed_voq = commit_voq_q[UNICAST_WIDTH-1:0];

  assign report_write_valid = op4_q.valid && unicast4;
  assign report_write_voq = commit_voq_q[UNICAST_WIDTH-1:0];
  assign report_req_total = state_next.req_total;
  assign report_seg_end = seg_end4_q;
  assign report_ret_total = state4_q.ret_total;
  assign report_valid = state_valid_q[NUM_UNICAST-1:0];
  assign seq_clear_valid = op4_q.valid && flush4_q;
  assign seq_clear_voq = commit_voq_q[UNICAST_WIDTH-1:0];

  // Keep a copy of the committing queue's number for the flag decoders, so the
  // operation registers that the pipeline compares stay lightly loaded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_valid_q <= 1'b0;
    else commit_valid_q <= op3_q.valid;
  end

  always_ff @(posedge clk) begin
    if (op3_q.valid) commit_voq_q <= op3_q.voq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_valid_q <= '0;
    else if (commit_valid_q) state_valid_q[commit_voq_q] <= 1'b1;
  end

endmodule
