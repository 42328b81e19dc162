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

  localparam int QUEUE_DEPTH = 3;
  localparam int EXPECT_WIDTH = SEQ_WIDTH + 1;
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

  // Expected number copies
  logic                                expect_wr_en;
  logic        [ FLOW_INDEX_WIDTH-1:0] expect_wr_flow;
  logic        [     EXPECT_WIDTH-1:0] expect_wr_data;
  logic        [        SEQ_WIDTH-1:0] append_expect_rd_seq;
  logic                                sweep_wr_en;
  logic        [ FLOW_INDEX_WIDTH-1:0] sweep_wr_flow;
  logic        [        SEQ_WIDTH-1:0] sweep_wr_seq;
  logic                                append_rd_q;
  logic        [ FLOW_INDEX_WIDTH-1:0] append_rd_flow_q;
  logic                                append_hit_q;
  logic        [     EXPECT_WIDTH-1:0] load_expect_rd;
  logic        [        SEQ_WIDTH-1:0] append_expect_ram;
  logic        [        SEQ_WIDTH-1:0] sweep_expect_ram;
  logic                                append_bypass_q;
  logic                                sweep_bypass_q;
  logic        [        SEQ_WIDTH-1:0] bypass_append_seq_q;
  logic        [        SEQ_WIDTH-1:0] bypass_sweep_seq_q;
  logic                                append_hit;
  logic                                sweep_hit;

  // Wake requests
  logic        [        NUM_FLOWS-1:0] wake_q;
  logic        [        NUM_FLOWS-1:0] wake_set;
  logic        [        NUM_FLOWS-1:0] wake_clear;
  logic                                wake_gnt_valid;
  logic        [ FLOW_INDEX_WIDTH-1:0] wake_gnt_index;
  logic                                wake_take;
  logic                                wake_advance;
  logic                                wake_take_q;
  logic        [ FLOW_INDEX_WIDTH-1:0] wake_taken_q;

  // Skip requests
  logic                                skip_fifo_valid;
  logic                                skip_fifo_pop;
  logic        [ FLOW_INDEX_WIDTH-1:0] skip_fifo_flow;
  logic        [        SEQ_WIDTH-1:0] skip_fifo_seq;

  // Load stage
  logic                                offer_valid;
  logic                                cand_done;
  logic                                cand_preempt;
  logic                                cand_open;
  logic                                cand_blocked;
  logic                                blocked_q;
  logic                                offer_skip;
  logic                                cand_valid;
  logic                                cand_skip;
  logic                                cand_flush;
  logic                                cand_dead;
  logic                                offer_flush;
  logic        [ FLOW_INDEX_WIDTH-1:0] cand_flow;
  logic        [        SEQ_WIDTH-1:0] cand_skip_seq;
  logic                                cand_busy;
  logic                                skip_merge;
  logic                                skip_merge_hit;
  logic                                issue;
  logic                                request_q;
  logic        [ FLOW_INDEX_WIDTH-1:0] request_flow_q;
  logic                                request_skip_q;
  logic                                request_flush_q;
  logic                                load_flush_q;
  logic        [        SEQ_WIDTH-1:0] request_skip_seq_q;
  logic                                loading_q;
  logic        [ FLOW_INDEX_WIDTH-1:0] load_flow_q;
  logic                                load_skip_q;
  logic        [        SEQ_WIDTH-1:0] load_skip_seq_q;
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
  logic                                wb_valid_q;
  logic        [ FLOW_INDEX_WIDTH-1:0] wb_flow_q;
  logic        [     EXPECT_WIDTH-1:0] wb_expect_q;
  logic        [       NUM_PLANES-1:0][CELL_ID_WIDTH-1:0] wb_cell_q;
  logic        [       NUM_PLANES-1:0][    SEQ_WIDTH-1:0] wb_seq_q;
  logic                                wb2_valid_q;
  logic        [ FLOW_INDEX_WIDTH-1:0] wb2_flow_q;
  logic        [     EXPECT_WIDTH-1:0] wb2_expect_q;
  logic        [       NUM_PLANES-1:0][CELL_ID_WIDTH-1:0] wb2_cell_q;
  logic        [       NUM_PLANES-1:0][    SEQ_WIDTH-1:0] wb2_seq_q;
  logic        [       NUM_PLANES-1:0] wb2_keep_q;
  logic                                wb3_valid_q;
  logic        [ FLOW_INDEX_WIDTH-1:0] wb3_flow_q;
  logic                                pending2_q;
  logic        [ FLOW_INDEX_WIDTH-1:0] pending2_flow_q;
  logic                                pending3_q;
  logic        [ FLOW_INDEX_WIDTH-1:0] pending3_flow_q;
  logic        [        SEQ_WIDTH-1:0] wb3_seq_q;
  logic        [                  1:0] wake_req_q;
  logic        [                  1:0][FLOW_INDEX_WIDTH-1:0] wake_req_flow_q;
  logic                                cand_wb;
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

  // FIFO fill levels are only watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [                  1:0] skip_count;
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
  // Expected numbers: one copy per reader. The load and append copies are
  // written two cycles after a flow leaves, the sweep copy three. Each write
  // address comes from its own register, which spares the pick logic the load
  // of the RAM pins.
  // -------------------------------------------------------------------------
  assign expect_wr_en   = init_active || wb2_valid_q;
  assign expect_wr_flow = init_active ? init_flow : wb2_flow_q;
  assign expect_wr_data = init_active ? '0 : wb2_expect_q;
  assign sweep_wr_en    = init_active || wb3_valid_q;
  assign sweep_wr_flow  = init_active ? init_flow : wb3_flow_q;
  assign sweep_wr_seq   = init_active ? '0 : wb3_seq_q;

  // Loads never read a flow being written back
  ats_ram_1r1w #(
      .DATA_WIDTH(EXPECT_WIDTH),
      .DEPTH     (NUM_FLOWS)
  ) u_expect_load_ram (
      .clk    (clk),
      .rd_en  (request_q),
      .rd_addr(request_flow_q),
      .rd_data(load_expect_rd),
      .wr_en  (expect_wr_en),
      .wr_addr(expect_wr_flow),
      .wr_data(expect_wr_data)
  );

  // The append read is made a cycle after its request, and its match with
  // the write of that cycle is known a cycle ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_rd_q      <= 1'b0;
      append_rd_flow_q <= '0;
      append_hit_q     <= 1'b0;
    end else begin
      if (append_expect_rd_en || append_rd_q) append_rd_q <= append_expect_rd_en;
      if (append_expect_rd_en) begin
        append_rd_flow_q <= append_expect_rd_flow;
        append_hit_q     <= wb_valid_q && wb_flow_q == append_expect_rd_flow;
      end
    end
  end

  assign append_hit = append_rd_q && append_hit_q;
  assign sweep_hit  = sweep_expect_rd_en && sweep_wr_en && sweep_expect_rd_flow == sweep_wr_flow;

  ats_ram_1r1w #(
      .DATA_WIDTH(SEQ_WIDTH),
      .DEPTH     (NUM_FLOWS)
  ) u_expect_append_ram (
      .clk    (clk),
      .rd_en  (append_rd_q && !append_hit_q),
      .rd_addr(append_rd_flow_q),
      .rd_data(append_expect_ram),
      .wr_en  (expect_wr_en),
      .wr_addr(expect_wr_flow),
      .wr_data(expect_wr_data[SEQ_WIDTH-1:0])
  );

  ats_ram_1r1w #(
      .DATA_WIDTH(SEQ_WIDTH),
      .DEPTH     (NUM_FLOWS)
  ) u_expect_sweep_ram (
      .clk    (clk),
      .rd_en  (sweep_expect_rd_en && !sweep_hit),
      .rd_addr(sweep_expect_rd_flow),
      .rd_data(sweep_expect_ram),
      .wr_en  (sweep_wr_en),
      .wr_addr(sweep_wr_flow),
      .wr_data(sweep_wr_seq)
  );

  // Bypass a write to the address read in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_bypass_q     <= 1'b0;
      sweep_bypass_q      <= 1'b0;
      bypass_append_seq_q <= '0;
      bypass_sweep_seq_q  <= '0;
    end else begin
      if (append_rd_q) begin
        append_bypass_q     <= append_hit;
        bypass_append_seq_q <= expect_wr_data[SEQ_WIDTH-1:0];
      end
      if (sweep_expect_rd_en) begin
        sweep_bypass_q     <= sweep_hit;
        bypass_sweep_seq_q <= sweep_wr_seq;
      end
    end
  end

  assign append_expect_rd_seq = append_bypass_q ? bypass_append_seq_q : append_expect_ram;
  assign sweep_expect_rd_seq  = sweep_bypass_q ? bypass_sweep_seq_q : sweep_expect_ram;

  // -------------------------------------------------------------------------
  // Wake requests: a new head that may be released and that no loading or
  // queued flow holds. They are decoded a cycle later. The active flow is
  // woken too, because it may leave in this cycle.
  // -------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_req_q      <= '0;
      wake_req_flow_q <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        logic taken;
        logic worth;
        taken = (loading_q && load_flow_q == head_set_flow[port]) ||
            (request_q && request_flow_q == head_set_flow[port]);
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          taken = taken || (2'(entry) < queue_count_q && queue_q[entry].flow == head_set_flow[port]);
        end
        // A repair always wakes, and so does a head whose expected number was
        // read before a write-back of the flow had reached the RAM
        worth = (port == 1) || (act_valid_q && act_q.flow == head_set_flow[port]) ||
            (wb_valid_q && wb_flow_q == head_set_flow[port]) ||
            (pending2_q && pending2_flow_q == head_set_flow[port]) ||
            head_set_seq[port] == append_expect_rd_seq ||
            seq_after(append_expect_rd_seq, head_set_seq[port]);
        if (head_set_en[port] || wake_req_q[port]) begin
          wake_req_q[port] <= head_set_en[port] && !taken && worth;
        end
        if (head_set_en[port]) wake_req_flow_q[port] <= head_set_flow[port];
      end
    end
  end

  always_comb begin
    wake_set = '0;
    for (int port = 0; port < 2; port++) begin
      if (wake_req_q[port]) wake_set[wake_req_flow_q[port]] = 1'b1;
    end
    if (yield_wake_q) wake_set[yield_flow_q] = 1'b1;
  end

  // Write-back of a flow leaving the active slot: its state is held one
  // cycle, written to the heads and to two expected-number copies in the next,
  // and to the sweep copy and the fresh flags in the one after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q   <= 1'b0;
      wb_flow_q    <= '0;
      wb_expect_q  <= '0;
      wb_cell_q    <= '0;
      wb_seq_q     <= '0;
      wb2_valid_q  <= 1'b0;
      wb2_flow_q   <= '0;
      wb2_expect_q <= '0;
      wb2_cell_q   <= '0;
      wb2_seq_q    <= '0;
      wb2_keep_q   <= '0;
      wb3_valid_q  <= 1'b0;
      wb3_flow_q   <= '0;
      wb3_seq_q    <= '0;
      pending2_q      <= 1'b0;
      pending2_flow_q <= '0;
      pending3_q      <= 1'b0;
      pending3_flow_q <= '0;
    end else begin
      // Flows still being written back, for the compares. Unlike the write
      // addresses they are zero when idle, which keeps them separate
      // registers with a light load.
      if (wb_valid_q || pending2_q) begin
        pending2_q      <= wb_valid_q;
        pending2_flow_q <= wb_valid_q ? wb_flow_q : '0;
      end
      if (pending2_q || pending3_q) begin
        pending3_q      <= pending2_q;
        pending3_flow_q <= pending2_flow_q;
      end
      if (act_exit || wb_valid_q) wb_valid_q <= act_exit;
      if (act_exit) begin
        wb_flow_q   <= act_q.flow;
        wb_expect_q <= act_q.flush ? '0 : {eff.gap, eff.expect_seq};
        wb_cell_q   <= eff.head_cell;
        wb_seq_q    <= eff.head_seq;
      end
      if (wb_valid_q || wb2_valid_q) wb2_valid_q <= wb_valid_q;
      if (wb_valid_q) begin
        wb2_flow_q   <= wb_flow_q;
        wb2_expect_q <= wb_expect_q;
        wb2_cell_q   <= wb_cell_q;
        wb2_seq_q    <= wb_seq_q;
        wb2_keep_q   <= set_planes(sets, wb_flow_q);
      end
      if (wb2_valid_q || wb3_valid_q) wb3_valid_q <= wb2_valid_q;
      if (wb2_valid_q) begin
        wb3_flow_q <= wb2_flow_q;
        wb3_seq_q  <= wb2_expect_q[SEQ_WIDTH-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_q <= '0;
    end else begin
      if ((wake_set | wake_clear) != '0) wake_q <= (wake_q & ~wake_clear) | wake_set;
    end
  end

  ats_arb_rr_tree #(
      .N    (NUM_FLOWS),
      .GROUP(16)
  ) u_wake_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (wake_q),
      .advance  (wake_advance),
      .stall    (1'b0),
      .gnt_valid(wake_gnt_valid),
      .gnt_index(wake_gnt_index)
  );

  ats_fifo_flop #(
      .WIDTH(FLOW_INDEX_WIDTH + SEQ_WIDTH),
      .DEPTH(2)
  ) u_skip_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skip_valid),
      .in_ready (skip_ready),
      .in_data  ({skip_flow, skip_seq}),
      .out_valid(skip_fifo_valid),
      .out_ready(skip_fifo_pop),
      .out_data ({skip_fifo_flow, skip_fifo_seq}),
      .count    (skip_count)
  );

  // -------------------------------------------------------------------------
  // Load stage: flushes first, then skips, then wakes, offered into a
  // candidate register and decided in the next cycle. A flow already held is
  // not loaded again.
  // -------------------------------------------------------------------------
  // The candidate is held until it is decided, so the arbiter moves on only
  // from a wake that will be taken and every woken flow gets its turn. A wake
  // held while a skip or a flush waits gives way to it and keeps its flag, so
  // it comes round again. A skip or a flush stays in its FIFO until decided,
  // so the head is not offered again while it is the candidate. A wake
  // cleared after the arbiter saw it may still be offered once, and its load
  // finds nothing to do. A skip of a flushed flow belongs to the old session
  // and is dropped. A decided skip leaves the register empty for a cycle, so
  // the merge of a skip into a held flow stays off the arbiter.
  assign cand_done = flush_req_ready || wake_take;
  assign cand_preempt = cand_valid && !cand_skip && !cand_flush &&
      (skip_fifo_valid || flush_req_valid);
  assign cand_open = !cand_valid || cand_done || cand_preempt;

  assign offer_flush = flush_req_valid && !(cand_valid && cand_flush);
  assign offer_skip  = !offer_flush && skip_fifo_valid && !(cand_valid && cand_skip);
  assign offer_valid = !init_active && cand_open && (offer_flush || offer_skip || wake_gnt_valid);
  assign flushed_rd_flow = skip_fifo_flow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid    <= 1'b0;
      cand_skip     <= 1'b0;
      cand_flush    <= 1'b0;
      cand_dead     <= 1'b0;
      cand_flow     <= '0;
      cand_skip_seq <= '0;
    end else begin
      if (cand_open || skip_fifo_pop) cand_valid <= cand_open && offer_valid;
      if (offer_valid) begin
        cand_skip     <= offer_skip;
        cand_flush    <= offer_flush;
        cand_dead     <= offer_skip && flushed_rd;
        cand_flow     <= offer_flush ? flush_req_flow : offer_skip ? skip_fifo_flow : wake_gnt_index;
        cand_skip_seq <= skip_fifo_seq;
      end
    end
  end

  // A flow is loaded again only once its write-back and its fresh flags are
  // done
  assign cand_wb = (wb_valid_q && wb_flow_q == cand_flow) ||
      (pending2_q && pending2_flow_q == cand_flow) || (pending3_q && pending3_flow_q == cand_flow);

  always_comb begin
    cand_busy = (act_valid_q && act_q.flow == cand_flow) || (loading_q && load_flow_q == cand_flow) ||
        (request_q && request_flow_q == cand_flow) || cand_wb;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      cand_busy = cand_busy || (2'(entry) < queue_count_q && queue_q[entry].flow == cand_flow);
    end
  end
  // A wake takes no queue room while a skip or a flush waits, so a declared
  // loss is applied at the first room and its flow's wait stays bounded
  assign issue = cand_valid && !cand_busy && !cand_dead &&
      !(!cand_skip && !cand_flush && (skip_fifo_valid || flush_req_valid)) &&
      ({1'b0, queue_count_q} + {2'b0, loading_q} + {2'b0, request_q} < 3'(QUEUE_DEPTH));

  // The heads of an issued flow are read in the next cycle, from registers
  assign head_rd_en = request_q;
  assign head_rd_flow = request_flow_q;

  // A skip of the active flow, while it stays, or of a queued flow is merged
  // into that flow's state, which applies it once the flow has no head to
  // release. A skip of a flow that is being loaded or written back waits for
  // it, because the sweep does not send a skip again before its next visit.
  always_comb begin
    skip_merge_hit = act_valid_q && !act_exit && act_q.flow == cand_flow;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      skip_merge_hit = skip_merge_hit ||
          (2'(entry) < queue_count_q && queue_q[entry].flow == cand_flow);
    end
  end

  assign skip_merge = cand_valid && cand_skip && !cand_dead && skip_merge_hit;

  // A held flow already has every head, so its wake is dropped. A flush of a
  // held flow waits until the flow has left. A wake of a flow being written
  // back, or any request that finds the queue full, stays in the candidate
  // register.
  assign skip_fifo_pop = cand_valid && cand_skip && (issue || cand_dead || skip_merge);
  assign flush_req_ready = cand_valid && cand_flush && issue;
  assign wake_take = cand_valid && !cand_skip && !cand_flush && (issue || (cand_busy && !cand_wb));

  assign wake_advance = offer_valid && !offer_skip && !offer_flush;

  // A flush that could not be taken, or a skip that found the queue full,
  // makes the active flow give up its slot from the next cycle
  assign cand_blocked = cand_valid && !cand_dead && !issue &&
      (cand_flush || (cand_skip && !skip_merge && !cand_busy));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= 1'b0;
    end else begin
      if (cand_blocked || blocked_q) blocked_q <= cand_blocked;
    end
  end

  // A taken wake is cleared a cycle later. The arbiter has moved on by then,
  // and a wake set in that cycle wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_take_q  <= 1'b0;
      wake_taken_q <= '0;
    end else begin
      if (wake_take || wake_take_q) wake_take_q <= wake_take;
      if (wake_take) wake_taken_q <= cand_flow;
    end
  end

  always_comb begin
    wake_clear = '0;
    if (wake_take_q) wake_clear[wake_taken_q] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q          <= 1'b0;
      request_flow_q     <= '0;
      request_skip_q     <= 1'b0;
      request_flush_q    <= 1'b0;
      request_skip_seq_q <= '0;
      loading_q          <= 1'b0;
      load_flow_q        <= '0;
      load_skip_q        <= 1'b0;
      load_flush_q       <= 1'b0;
      load_skip_seq_q    <= '0;
    end else begin
      if (issue || request_q) request_q <= issue;
      if (issue) begin
        request_flow_q     <= cand_flow;
        request_skip_q     <= cand_skip;
        request_flush_q    <= cand_flush;
        request_skip_seq_q <= cand_skip_seq;
      end
      if (request_q || loading_q) loading_q <= request_q;
      if (request_q) begin
        load_flow_q     <= request_flow_q;
        load_skip_q     <= request_skip_q;
        load_flush_q    <= request_flush_q;
        load_skip_seq_q <= request_skip_seq_q;
      end
    end
  end

  // Captured flow, kept only if it has something to do
  always_comb begin
    flow_state_t raw;
    raw.flow       = load_flow_q;
    raw.flush      = load_flush_q;
    raw.expect_seq = load_expect_rd[SEQ_WIDTH-1:0];
    raw.gap        = load_expect_rd[SEQ_WIDTH];
    raw.skip       = load_skip_q;
    raw.skip_seq   = load_skip_seq_q;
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
      set_planes(sets, load_flow_q) != '0 || load_flush_q;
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

  // Write back a flow that left the active slot. Lists that got a new head
  // since it left keep their fresh flags.
  assign head_wb_keep = wb2_keep_q | set_planes(sets, pending2_flow_q);
  assign head_wb_en   = wb2_valid_q;
  assign head_wb_flow = wb2_flow_q;
  assign head_wb_cell = wb2_cell_q;
  assign head_wb_seq  = wb2_seq_q;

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
