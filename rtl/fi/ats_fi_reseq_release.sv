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
    input logic [1:0]                       head_set_en,
    input logic [1:0][FLOW_INDEX_WIDTH-1:0] head_set_flow,
    input logic [1:0][      NUM_PLANES-1:0] head_set_onehot,
    input logic [1:0][   CELL_ID_WIDTH-1:0] head_set_cell,
    input logic [1:0][       SEQ_WIDTH-1:0] head_set_seq,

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
    output logic                     chain_rd_en,
    output logic                     chain_pop,
    output logic                     pick_rd_en,
    output logic [CELL_ID_WIDTH-1:0] pick_rd_cell,
    input  logic [CELL_ID_WIDTH-1:0] node_rd_next,
    input  logic [    SEQ_WIDTH-1:0] node_rd_seq,
    input  logic [   NUM_PLANES-1:0] head_late_linked,
    output logic [CELL_ID_WIDTH-1:0] refill_cell,
    input  logic                     refill_linked,
    output logic                     refill_keep,
    input  logic                     refill_late_linked,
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

  reseq_head_set_t     [                  1:0]                 sets;

  // Stages ahead of the active flow
  reseq_held_t                                                 held;
  reseq_leaving_t                                              leaving;
  reseq_flow_ref_t                                             request;
  reseq_load_t                                                 load;
  reseq_skip_merge_t                                           merge;
  reseq_expect_t                                               load_expect;
  reseq_expect_write_t                                         expect_write;
  reseq_expect_write_t                                         sweep_write;
  reseq_expect_write_t                                         exit_flow;
  reseq_flow_ref_t                                             yield_wake;
  logic                [        SEQ_WIDTH-1:0]                 append_expect_rd_seq;
  logic                                                        blocked_q;
  reseq_flow_state_t                                           loaded;
  reseq_flow_state_t                                           loaded_raw;
  logic                                                        loaded_eligible;
  logic                [       MAX_PLANES-1:0]                 loaded_late;

  // Loaded flows waiting for the active slot
  logic                [                  1:0]                 queue_count;
  logic                [RESEQ_QUEUE_DEPTH-1:0][FLOW_WIDTH-1:0] queue_flows;
  reseq_flow_state_t                                           queue_head;
  reseq_flow_state_t                                           queue_head_merged;
  reseq_pick_t                                                 queue_pick;
  logic                [    CELL_ID_WIDTH-1:0]                 queue_cell;
  logic                [        SEQ_WIDTH-1:0]                 queue_seq;
  logic                                                        queue_linked;
  logic                                                        skip_queued;
  logic                                                        queue_push;
  logic                                                        take;

  // Active flow
  logic                                                        act_valid;
  logic                                                        act_exit;
  logic                [       FLOW_WIDTH-1:0]                 act_flow;
  // Only the expected number and the heads of a leaving flow are written back
  /* verilator lint_off UNUSEDSIGNAL */
  reseq_flow_state_t                                           exit_state;
  /* verilator lint_on UNUSEDSIGNAL */

  // Loss credit ends
  logic                                                        loss_push;
  logic                                                        loss_room;

  // The fill level is only watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [                  1:0]                 loss_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar port = 0; port < 2; port++) begin : gen_set
    assign sets[port] = '{
            en: head_set_en[port],
            flow : FLOW_WIDTH'(head_set_flow[port]),
            onehot: MAX_PLANES'(head_set_onehot[port]),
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
  logic [NUM_PLANES-1:0][CELL_ID_WIDTH-1:0] exit_head_cell;
  logic [NUM_PLANES-1:0][    SEQ_WIDTH-1:0] exit_head_seq;

  always_comb begin
    exit_flow.valid    = act_exit;
    exit_flow.flow     = act_flow;
    exit_flow.expected = '{gap: exit_state.gap, seq: exit_state.expect_seq};
    if (exit_state.flush) exit_flow.expected = '0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      exit_head_cell[plane] = exit_state.head_cell[plane];
      exit_head_seq[plane]  = exit_state.head_seq[plane];
    end
  end

  ats_fi_reseq_writeback #(
      .NUM_FLOWS       (NUM_FLOWS),
      .NUM_PLANES      (NUM_PLANES),
      .FLOW_INDEX_WIDTH(FLOW_INDEX_WIDTH)
  ) u_writeback (
      .clk            (clk),
      .rst_n          (rst_n),
      .exit_flow      (exit_flow),
      .exit_head_cell (exit_head_cell),
      .exit_head_seq  (exit_head_seq),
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
    held.active_valid = act_valid;
    held.active_exit  = act_exit;
    held.active_flow  = act_flow;
    held.queue_count  = queue_count;
    held.queue_flow   = queue_flows;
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

  // The heads of an issued flow are read in the next cycle, from registers
  assign head_rd_en   = request.valid;
  assign head_rd_flow = FLOW_INDEX_WIDTH'(request.flow);

  // Captured flow, kept only if it has something to do
  always_comb begin
    reseq_flow_state_t raw;
    raw            = '0;
    raw.flow       = load.flow;
    raw.flush      = load.flush;
    raw.expect_seq = load_expect.seq;
    raw.gap        = load_expect.gap;
    raw.skip       = load.skip;
    raw.skip_seq   = load.skip_seq;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      raw.head_valid[plane] = head_rd_valid[plane];
      raw.head_cell[plane]  = head_rd_cell[plane];
      raw.head_seq[plane]   = head_rd_seq[plane];
    end
    loaded_raw = raw;
    loaded     = reseq_merge_heads(raw, sets);
  end

  // The link flags of the read heads arrive a cycle after the push, so the
  // queue notes which heads still wait for them
  assign loaded_late = loaded_raw.head_valid & ~reseq_set_planes(sets, load.flow);

  // A flow is kept when it has a head, a skip it can apply, a new head in
  // this cycle or a flush. Whether a head can be released is left to the
  // pick, because the sequence compares on the head read would stretch the
  // queue control past the clock. A kept flow with nothing to do leaves at
  // once.
  assign loaded_eligible = loaded_raw.head_valid != '0 || reseq_skip_ready(
      loaded_raw
  ) || reseq_set_planes(
      sets, load.flow
  ) != '0 || load.flush;
  assign queue_push = load.valid && loaded_eligible;

  // -------------------------------------------------------------------------
  // Loaded flow queue and active flow
  // -------------------------------------------------------------------------
  ats_fi_reseq_queue u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .sets         (sets),
      .link_now_en  (link_now_en),
      .link_now_tail(link_now_tail),
      .merge        (merge),
      .push         (queue_push),
      .push_state   (loaded),
      .push_late    (loaded_late),
      .late_linked  (MAX_PLANES'(head_late_linked)),
      .take         (take),
      .count        (queue_count),
      .flows        (queue_flows),
      .head         (queue_head),
      .head_merged  (queue_head_merged),
      .head_pick    (queue_pick),
      .head_cell    (queue_cell),
      .head_seq     (queue_seq),
      .head_linked  (queue_linked),
      .skip_queued  (skip_queued)
  );

  assign refill_cell = node_rd_next;

  ats_fi_reseq_active #(
      .NUM_FLOWS       (NUM_FLOWS),
      .NUM_PLANES      (NUM_PLANES),
      .FLOW_INDEX_WIDTH(FLOW_INDEX_WIDTH)
  ) u_active (
      .clk               (clk),
      .rst_n             (rst_n),
      .sets              (sets),
      .link_now_en       (link_now_en),
      .link_now_tail     (link_now_tail),
      .merge             (merge),
      .blocked           (blocked_q),
      .release_allow     (release_allow),
      .queue_count       (queue_count),
      .queue_head        (queue_head),
      .queue_head_merged (queue_head_merged),
      .queue_pick        (queue_pick),
      .queue_cell        (queue_cell),
      .queue_seq         (queue_seq),
      .queue_linked      (queue_linked),
      .skip_queued       (skip_queued),
      .take              (take),
      .chain_rd_en       (chain_rd_en),
      .chain_pop         (chain_pop),
      .pick_rd_en        (pick_rd_en),
      .pick_rd_cell      (pick_rd_cell),
      .node_rd_next      (node_rd_next),
      .node_rd_seq       (node_rd_seq),
      .refill_linked     (refill_linked),
      .refill_keep       (refill_keep),
      .refill_late_linked(refill_late_linked),
      .busy_clear_en     (busy_clear_en),
      .busy_clear_list   (busy_clear_list),
      .pop_last_q        (pop_last_q),
      .pop_last_cell_q   (pop_last_cell_q),
      .act_valid         (act_valid),
      .act_exit          (act_exit),
      .act_flow          (act_flow),
      .exit_state        (exit_state),
      .yield_wake        (yield_wake),
      .release_valid     (release_valid),
      .release_cell      (release_cell),
      .release_seq       (release_seq),
      .stale_drop        (stale_drop),
      .flush_drop        (flush_drop),
      .flush_close_valid (flush_close_valid),
      .flush_close_flow  (flush_close_flow),
      .loss_room         (loss_room),
      .loss_push         (loss_push)
  );

  // -------------------------------------------------------------------------
  // Credit ends of declared losses
  // -------------------------------------------------------------------------
  assign loss_declared = loss_push;

  ats_fifo_flop #(
      .WIDTH($bits(credit_end_t)),
      .DEPTH(2)
  ) u_loss_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (loss_push),
      .in_ready (loss_room),
      .in_data  (credit_end_t'(act_flow)),
      .out_valid(loss_valid),
      .out_ready(loss_ready),
      .out_data (loss),
      .count    (loss_count)
  );

endmodule
