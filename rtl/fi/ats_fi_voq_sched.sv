// VOQ scheduler and credit requester

module ats_fi_voq_sched
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int VOQ_CELLS = 32768,
    parameter int STEP_LIMIT = 32,
    parameter int STEP_SLOTS = 8,
    parameter int DEQ_LATENCY = BM_DEQ_LATENCY,
    parameter int SPRAY_ALLOC_DEPTH = 16,
    parameter int DISCARD_DEPTH =
        NUM_PLANES * (NUM_FI - (NUM_FI + NUM_PLANES - 1) / NUM_PLANES + SPRAY_ALLOC_DEPTH)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  frame_t                           frame,
    // Only the scheduler's own fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  fi_cfg_t                          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // VOQ buffer manager
    input  logic                             bm_sched_seg_valid,
    input  seg_enqueue_t                     bm_sched_seg,
    output logic                             sched_bm_deq_valid,
    output dequeue_req_t                     sched_bm_deq,
    output voq_id_t                          sched_bm_deq_read_voq,
    input  logic                             bm_sched_deq_valid,
    input  dequeue_rsp_t                     bm_sched_deq,
    // Spray
    output logic                             sched_spray_alloc_valid,
    output spray_alloc_t                     sched_spray_alloc,
    output mcast_head_t   [ NUM_CLASSES-1:0] sched_spray_mcast_head,
    input  logic          [ NUM_CLASSES-1:0] spray_sched_mcast_ok,
    output logic                             sched_spray_desc_valid,
    output cell_desc_t                       sched_spray_desc,
    input  logic          [      NUM_FI-1:0] spray_sched_room,
    input  logic          [PLANE_ID_WIDTH:0] spray_sched_planes_up,
    input  logic                             spray_sched_discard_valid,
    input  discard_note_t                    spray_sched_discard,
    // Entry hub
    input  logic                             hub_sched_entry_valid,
    input  ctrl_entry_t                      hub_sched_entry,
    output logic                             sched_hub_entry_valid,
    output ctrl_entry_t                      sched_hub_entry,
    input  logic                             hub_sched_entry_ready,
    // Session flush of one destination
    input  logic                             session_sched_flush_valid,
    input  logic          [ FI_ID_WIDTH-1:0] session_sched_flush_dest,
    output logic                             sched_session_flush_ready,
    // Events
    output logic                             sched_grant_dropped
);

  localparam int NUM_UNICAST = NUM_FI * NUM_CLASSES;
  localparam int NUM_QUEUES = NUM_UNICAST + NUM_CLASSES;
  localparam int QUEUE_WIDTH = $clog2(NUM_QUEUES);
  localparam int UNICAST_WIDTH = $clog2(NUM_UNICAST);
  localparam int MEMBER_WIDTH = $clog2(NUM_FI + 1);
  // Every node past the sentinels holds at least one buffered cell, and a
  // few freed nodes may be on their way back through the free queue
  localparam int FREE_SLACK = 8;
  localparam int NODES = VOQ_CELLS + NUM_QUEUES + FREE_SLACK;
  localparam int NODE_WIDTH = $clog2(NODES);
  localparam int NODE_DATA_WIDTH = NODE_WIDTH + SEG_LEN_WIDTH + GROUP_WIDTH;

  if (NUM_FI < 4 || NUM_FI > MAX_FI) begin : gen_fi_check
    $error("ats_fi_voq_sched needs NUM_FI from 4 to 64");
  end
  if (STEP_LIMIT < 1 || STEP_LIMIT > 127) begin : gen_step_check
    $error("ats_fi_voq_sched needs STEP_LIMIT from 1 to 127");
  end

  // Grants addressed to this FI
  logic                                    grant_valid_q;
  logic           [     UNICAST_WIDTH-1:0] grant_voq_q;
  logic           [CREDIT_COUNT_WIDTH-1:0] grant_total_q;
  // Flags and reserved payload bits of a grant carry nothing for the source
  /* verilator lint_off UNUSEDSIGNAL */
  addr_entry_t                             grant_body;
  grant_payload_t                          grant_payload;
  /* verilator lint_on UNUSEDSIGNAL */

  assign grant_body = addr_entry_t'(hub_sched_entry.body);
  assign grant_payload = grant_payload_t'(grant_body.payload);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
    end else begin
      grant_valid_q <= hub_sched_entry_valid && hub_sched_entry.entry_type == ENTRY_GRANT &&
          grant_body.dst_fi == cfg.node_id && int'(grant_body.src_fi) < NUM_FI;
    end
  end

  always_ff @(posedge clk) begin
    if (hub_sched_entry_valid) begin
      grant_voq_q   <= UNICAST_WIDTH'({grant_body.src_fi, grant_body.traffic_class});
      grant_total_q <= grant_payload.grant_total;
    end
  end

  // ---------------------------------------------------------------------------
  // Step lists
  // ---------------------------------------------------------------------------
  logic                       take_ahead_valid;
  logic [    QUEUE_WIDTH-1:0] take_ahead_voq;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  SEG_LEN_WIDTH-1:0] take_cells;
  logic                       fresh_left;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    QUEUE_WIDTH-1:0] open_read_voq;
  logic [  SEG_LEN_WIDTH-1:0] open_read_cells;
  logic                       touch_valid;
  logic [    QUEUE_WIDTH-1:0] touch_voq;
  logic                       touch_next_valid;
  logic [    QUEUE_WIDTH-1:0] touch_next_voq;
  logic                       node_write_valid;
  logic [     NODE_WIDTH-1:0] node_write_addr;
  logic [     NODE_WIDTH-1:0] node_write_next;
  logic [  SEG_LEN_WIDTH-1:0] node_write_cells;
  logic [    GROUP_WIDTH-1:0] node_write_group;
  logic                       tail_read_valid;
  logic [    QUEUE_WIDTH-1:0] tail_read_voq;
  logic [     NODE_WIDTH-1:0] tail_read_node;
  logic                       node_read_valid;
  logic [     NODE_WIDTH-1:0] node_read_addr;
  logic [NODE_DATA_WIDTH-1:0] node_rdata;
  logic [     NODE_WIDTH-1:0] node_read_next;
  logic [  SEG_LEN_WIDTH-1:0] node_read_cells;
  logic [    GROUP_WIDTH-1:0] node_read_group;
  logic                       free_push_valid;
  logic [     NODE_WIDTH-1:0] free_push_node;
  logic                       free_out_valid;
  logic [     NODE_WIDTH-1:0] free_out_node;
  logic                       free_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       free_in_ready;
  logic [$clog2(NODES+1)-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       seg_want_valid;
  logic [    QUEUE_WIDTH-1:0] seg_want_voq;

  ats_fi_voq_sched_seg #(
      .NUM_FI    (NUM_FI),
      .NODES     (NODES),
      .STEP_LIMIT(STEP_LIMIT)
  ) u_seg (
      .clk             (clk),
      .rst_n           (rst_n),
      .seg_valid       (bm_sched_seg_valid),
      .seg             (bm_sched_seg),
      .take_ahead_valid(take_ahead_valid),
      .take_ahead_voq  (take_ahead_voq),
      .take_cells      (take_cells),
      .open_read_voq   (open_read_voq),
      .open_read_cells (open_read_cells),
      .touch_valid     (touch_valid),
      .touch_voq       (touch_voq),
      .touch_next_valid(touch_next_valid),
      .touch_next_voq  (touch_next_voq),
      .node_write_valid(node_write_valid),
      .node_write_addr (node_write_addr),
      .node_write_next (node_write_next),
      .node_write_cells(node_write_cells),
      .node_write_group(node_write_group),
      .tail_read_valid (tail_read_valid),
      .tail_read_voq   (tail_read_voq),
      .tail_read_node  (tail_read_node),
      .free_valid      (free_out_valid),
      .free_node       (free_out_node),
      .free_take       (free_take),
      .fresh_left      (fresh_left),
      .want_valid      (seg_want_valid),
      .want_voq        (seg_want_voq)
  );

  ats_ram_1r1w #(
      .DATA_WIDTH(NODE_DATA_WIDTH),
      .DEPTH     (NODES)
  ) u_nodes (
      .clk    (clk),
      .rd_en  (node_read_valid),
      .rd_addr(node_read_addr),
      .rd_data(node_rdata),
      .wr_en  (node_write_valid),
      .wr_addr(node_write_addr),
      .wr_data({node_write_next, node_write_cells, node_write_group})
  );

  assign {node_read_next, node_read_cells, node_read_group} = node_rdata;

  ats_fifo_ram #(
      .WIDTH(NODE_WIDTH),
      .DEPTH(NODES)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_push_valid),
      .in_ready (free_in_ready),
      .in_data  (free_push_node),
      .out_valid(free_out_valid),
      .out_ready(free_take),
      .out_data (free_out_node),
      .count    (free_count)
  );

  // ---------------------------------------------------------------------------
  // Engine, balances and lifetime sweep
  // ---------------------------------------------------------------------------
  logic                                             return_valid;
  logic [     UNICAST_WIDTH-1:0]                    return_voq;
  logic                                             return_take;
  logic [       NUM_UNICAST-1:0]                    used;
  logic                                             want_pick_valid;
  logic [       QUEUE_WIDTH-1:0]                    want_pick_voq;
  logic                                             want_pick_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        NUM_QUEUES-1:0]                    want_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     UNICAST_WIDTH-1:0]                    balance_read_voq;
  logic [CREDIT_COUNT_WIDTH-1:0]                    balance_read;
  logic                                             balance_pending;
  logic                                             adjust_valid;
  logic                                             adjust_clear;
  logic                                             seq_clear_valid;
  logic [     UNICAST_WIDTH-1:0]                    seq_clear_voq;
  // The adjusted VOQ is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     UNICAST_WIDTH-1:0]                    adjust_voq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     UNICAST_WIDTH-1:0]                    adjust_ahead_voq;
  logic                                             adjust_ahead_valid;
  logic [CREDIT_COUNT_WIDTH-1:0]                    adjust_add;
  logic [CREDIT_COUNT_WIDTH-1:0]                    adjust_sub;
  logic [       NUM_CLASSES-1:0]                    head_valid;
  logic                                             head_load_valid;
  logic [       CLASS_WIDTH-1:0]                    head_load_class;
  logic [     SEG_LEN_WIDTH-1:0]                    head_load_cells;
  logic [       GROUP_WIDTH-1:0]                    head_load_group;
  logic                                             engine_want_valid;
  logic [       QUEUE_WIDTH-1:0]                    engine_want_voq;
  logic                                             engine_used_valid;
  logic [     UNICAST_WIDTH-1:0]                    engine_used_voq;
  logic                                             blocked_valid;
  logic                                             blocked;
  logic                                             request_changed_valid;
  logic                                             status_changed_valid;
  logic [     UNICAST_WIDTH-1:0]                    changed_voq;
  logic                                             report_write_valid;
  logic [     UNICAST_WIDTH-1:0]                    report_write_voq;
  logic [CREDIT_COUNT_WIDTH-1:0]                    report_req_total;
  logic [CREDIT_COUNT_WIDTH-1:0]                    report_seg_end;
  logic [CREDIT_COUNT_WIDTH-1:0]                    report_ret_total;
  logic [       NUM_UNICAST-1:0]                    report_valid;
  logic [                   4:0]                    hold_valid;
  logic [                   4:0][UNICAST_WIDTH-1:0] hold_voq;

  ats_fi_voq_sched_engine #(
      .NUM_FI    (NUM_FI),
      .NODES     (NODES),
      .STEP_SLOTS(STEP_SLOTS)
  ) u_engine (
      .clk                  (clk),
      .rst_n                (rst_n),
      .request_window       (cfg.request_window),
      .grant_valid          (grant_valid_q),
      .grant_voq            (grant_voq_q),
      .grant_total          (grant_total_q),
      .grant_dropped        (sched_grant_dropped),
      .flush_valid          (session_sched_flush_valid),
      .flush_dest           (session_sched_flush_dest),
      .flush_ready          (sched_session_flush_ready),
      .return_valid         (return_valid),
      .return_voq           (return_voq),
      .return_take          (return_take),
      .used                 (used),
      .want_pick_valid      (want_pick_valid),
      .want_pick_voq        (want_pick_voq),
      .want_pick_take       (want_pick_take),
      .tail_read_valid      (tail_read_valid),
      .tail_read_voq        (tail_read_voq),
      .tail_read_node       (tail_read_node),
      .node_read_valid      (node_read_valid),
      .node_read_addr       (node_read_addr),
      .node_read_next       (node_read_next),
      .node_read_cells      (node_read_cells),
      .node_read_group      (node_read_group),
      .free_push_valid      (free_push_valid),
      .free_push_node       (free_push_node),
      .open_read_voq        (open_read_voq),
      .open_read_cells      (open_read_cells),
      .touch_valid          (touch_valid),
      .touch_voq            (touch_voq),
      .touch_next_valid     (touch_next_valid),
      .touch_next_voq       (touch_next_voq),
      .take_ahead_valid     (take_ahead_valid),
      .take_ahead_voq       (take_ahead_voq),
      .balance_read_voq     (balance_read_voq),
      .balance_read         (balance_read),
      .balance_pending      (balance_pending),
      .adjust_valid         (adjust_valid),
      .adjust_clear         (adjust_clear),
      .adjust_voq           (adjust_voq),
      .adjust_ahead_voq     (adjust_ahead_voq),
      .adjust_ahead_valid   (adjust_ahead_valid),
      .adjust_add           (adjust_add),
      .adjust_sub           (adjust_sub),
      .head_valid           (head_valid),
      .head_load_valid      (head_load_valid),
      .head_load_class      (head_load_class),
      .head_load_cells      (head_load_cells),
      .head_load_group      (head_load_group),
      .want_set_valid       (engine_want_valid),
      .want_set_voq         (engine_want_voq),
      .used_set_valid       (engine_used_valid),
      .used_set_voq         (engine_used_voq),
      .blocked_valid        (blocked_valid),
      .blocked              (blocked),
      .request_changed_valid(request_changed_valid),
      .status_changed_valid (status_changed_valid),
      .changed_voq          (changed_voq),
      .report_write_valid   (report_write_valid),
      .report_write_voq     (report_write_voq),
      .report_req_total     (report_req_total),
      .report_seg_end       (report_seg_end),
      .report_ret_total     (report_ret_total),
      .report_valid         (report_valid),
      .seq_clear_valid      (seq_clear_valid),
      .seq_clear_voq        (seq_clear_voq),
      .hold_valid           (hold_valid),
      .hold_voq             (hold_voq)
  );

  logic [UNICAST_WIDTH-1:0] check_voq;
  logic                     check_nonzero;
  logic                     check_one;
  logic                     credit_take;
  logic [  NUM_UNICAST-1:0] has_credit;

  ats_fi_voq_sched_credit #(
      .NUM_VOQS(NUM_UNICAST)
  ) u_credit (
      .clk               (clk),
      .rst_n             (rst_n),
      .adjust_valid      (adjust_valid),
      .adjust_clear      (adjust_clear),
      .adjust_ahead_valid(adjust_ahead_valid),
      .adjust_ahead_voq  (adjust_ahead_voq),
      .adjust_add        (adjust_add),
      .adjust_sub        (adjust_sub),
      .read_voq          (balance_read_voq),
      .read_balance      (balance_read),
      .read_pending      (balance_pending),
      .check_voq         (check_voq),
      .check_nonzero     (check_nonzero),
      .check_one         (check_one),
      .take_valid        (credit_take),
      .has_credit        (has_credit)
  );

  logic                     issue_used_valid;
  logic                     exhaust_valid;
  logic [UNICAST_WIDTH-1:0] issue_voq;
  logic                     issue_used_valid_q;
  logic                     engine_used_valid_q;
  logic [UNICAST_WIDTH-1:0] engine_used_voq_q;
  logic                     exhaust_valid_q;
  logic [UNICAST_WIDTH-1:0] issue_voq_q;
  logic                     poke_valid;
  logic [UNICAST_WIDTH-1:0] poke_voq;

  ats_fi_voq_sched_sweep #(
      .NUM_UNICAST(NUM_UNICAST)
  ) u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .grant_lifetime(cfg.grant_lifetime),
      .has_credit    (has_credit),
      .used_set_valid({issue_used_valid_q, engine_used_valid_q}),
      .used_set_voq  ({issue_voq_q, engine_used_voq_q}),
      .return_valid  (return_valid),
      .return_voq    (return_voq),
      .return_take   (return_take),
      .poke_valid    (poke_valid),
      .poke_voq      (poke_voq),
      .used          (used)
  );

  // Queues wanting the engine. A VOQ whose request waited on step slots is
  // woken by each cell it issues, since that may free a slot.
  logic                   head_done_valid;
  logic [QUEUE_WIDTH-1:0] head_done_voq;
  logic [NUM_UNICAST-1:0] slot_blocked_q;
  logic                   wake_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_blocked_q <= '0;
    else if (blocked_valid) slot_blocked_q[report_write_voq] <= blocked;
  end

  assign wake_valid = issue_used_valid_q && slot_blocked_q[issue_voq_q];

  ats_fi_voq_sched_set #(
      .N   (NUM_QUEUES),
      .SETS(6)
  ) u_want (
      .clk(clk),
      .rst_n(rst_n),
      .set_valid({
        wake_valid, poke_valid, head_done_valid, exhaust_valid_q, engine_want_valid, seg_want_valid
      }),
      .set_index({
        QUEUE_WIDTH'(issue_voq_q),
        QUEUE_WIDTH'(poke_voq),
        head_done_voq,
        QUEUE_WIDTH'(issue_voq_q),
        engine_want_voq,
        seg_want_voq
      }),
      .pick_valid(want_pick_valid),
      .pick_index(want_pick_voq),
      .pick_take(want_pick_take),
      .flags(want_flags)
  );

  // ---------------------------------------------------------------------------
  // Selection and issue
  // ---------------------------------------------------------------------------
  localparam int PICK_COPIES = 6;

  logic                                      pick_valid;
  logic [PICK_COPIES-1:0][  CLASS_WIDTH-1:0] pick_class;
  logic [PICK_COPIES-1:0][ MEMBER_WIDTH-1:0] pick_member;
  logic [PICK_COPIES-1:0]                    pick_mcast;
  logic                     refund;
  logic [  NUM_CLASSES-1:0] mcast_ready;
  logic                     seq_write_valid;
  logic [UNICAST_WIDTH-1:0] seq_write_voq;
  logic [    SEQ_WIDTH-1:0] seq_write_next;
  logic [  NUM_UNICAST-1:0] seq_valid;

  ats_fi_voq_sched_select #(
      .NUM_FI     (NUM_FI),
      .PICK_COPIES(PICK_COPIES)
  ) u_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame      (frame),
      .weight     (cfg.sched_weight),
      .planes_up  (spray_sched_planes_up),
      .has_credit (has_credit),
      .room       (spray_sched_room),
      .mcast_ready(mcast_ready),
      .refund     (refund),
      .pick_valid (pick_valid),
      .pick_class (pick_class),
      .pick_member(pick_member),
      .pick_mcast (pick_mcast)
  );

  ats_fi_voq_sched_issue #(
      .NUM_FI     (NUM_FI),
      .DEQ_LATENCY(DEQ_LATENCY),
      .PICK_COPIES(PICK_COPIES)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame          (frame),
      .pick_valid     (pick_valid),
      .pick_class     (pick_class),
      .pick_member    (pick_member),
      .pick_mcast     (pick_mcast),
      .refund         (refund),
      .check_voq      (check_voq),
      .check_nonzero  (check_nonzero),
      .check_one      (check_one),
      .take_valid     (credit_take),
      .hold_valid     (hold_valid),
      .hold_voq       (hold_voq),
      .room           (spray_sched_room),
      .mcast_ok       (spray_sched_mcast_ok),
      .alloc_valid    (sched_spray_alloc_valid),
      .alloc          (sched_spray_alloc),
      .mcast_head     (sched_spray_mcast_head),
      .desc_valid     (sched_spray_desc_valid),
      .desc           (sched_spray_desc),
      .head_load_valid(head_load_valid),
      .head_load_class(head_load_class),
      .head_load_cells(head_load_cells),
      .head_load_group(head_load_group),
      .head_valid     (head_valid),
      .mcast_ready    (mcast_ready),
      .head_done_valid(head_done_valid),
      .head_done_voq  (head_done_voq),
      .deq_valid      (sched_bm_deq_valid),
      .deq            (sched_bm_deq),
      .deq_read_voq   (sched_bm_deq_read_voq),
      .rsp_valid      (bm_sched_deq_valid),
      .rsp            (bm_sched_deq),
      .used_set_valid (issue_used_valid),
      .exhaust_valid  (exhaust_valid),
      .issue_voq      (issue_voq),
      .seq_write_valid(seq_write_valid),
      .seq_write_voq  (seq_write_voq),
      .seq_write_next (seq_write_next),
      .seq_valid      (seq_valid),
      .seq_clear_valid(seq_clear_valid),
      .seq_clear_voq  (seq_clear_voq)
  );

  // Register the notes of use, which decode into the flag sets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_used_valid_q  <= 1'b0;
      exhaust_valid_q     <= 1'b0;
      engine_used_valid_q <= 1'b0;
    end else begin
      issue_used_valid_q  <= issue_used_valid;
      exhaust_valid_q     <= exhaust_valid;
      engine_used_valid_q <= engine_used_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_used_valid) issue_voq_q <= issue_voq;
    if (engine_used_valid) engine_used_voq_q <= engine_used_voq;
  end

  // ---------------------------------------------------------------------------
  // Control entries
  // ---------------------------------------------------------------------------
  ats_fi_voq_sched_entry #(
      .NUM_FI       (NUM_FI),
      .DISCARD_DEPTH(DISCARD_DEPTH)
  ) u_entry (
      .clk                  (clk),
      .rst_n                (rst_n),
      .node_id              (cfg.node_id),
      .refresh_interval     (cfg.refresh_interval),
      .request_changed_valid(request_changed_valid),
      .status_changed_valid (status_changed_valid),
      .changed_voq          (changed_voq),
      .exhaust_valid        (exhaust_valid_q),
      .exhaust_voq          (issue_voq_q),
      .report_write_valid   (report_write_valid),
      .report_write_voq     (report_write_voq),
      .report_req_total     (report_req_total),
      .report_seg_end       (report_seg_end),
      .report_ret_total     (report_ret_total),
      .report_valid         (report_valid),
      .seq_write_valid      (seq_write_valid),
      .seq_write_voq        (seq_write_voq),
      .seq_write_next       (seq_write_next),
      .seq_valid            (seq_valid),
      .discard_valid        (spray_sched_discard_valid),
      .discard              (spray_sched_discard),
      .entry_valid          (sched_hub_entry_valid),
      .entry                (sched_hub_entry),
      .entry_ready          (hub_sched_entry_ready)
  );

endmodule
