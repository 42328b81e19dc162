// FI resequencer

module ats_fi_reseq
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int EGRESS_CELLS = 4096
) (
    input logic    clk,
    input logic    rst_n,
    // Only the timeouts and the plane enables are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input fi_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Plane links that are up
    input logic [NUM_PLANES-1:0] plane_up,

    // Cells written into the egress buffer
    input logic        egress_reseq_cell_valid,
    input reseq_cell_t egress_reseq_cell,

    // Cells in context order
    output logic           reseq_egress_release_valid,
    input  logic           reseq_egress_release_ready,
    output reseq_release_t reseq_egress_release,

    // Credit ends of cells declared lost
    output logic        reseq_egress_loss_valid,
    input  logic        reseq_egress_loss_ready,
    output credit_end_t reseq_egress_loss,

    // Source reports from the credit scheduler
    input logic            credit_reseq_status_valid,
    input source_status_t  credit_reseq_status,
    input logic            credit_reseq_discard_valid,
    input source_discard_t credit_reseq_discard,

    // Multicast segments cut at a dead plane of their source
    input logic       hub_reseq_cut_valid,
    input mcast_cut_t hub_reseq_cut,

    // Flush of one source's flows, taken while no flush runs
    input  logic                   flush_valid,
    input  logic [FI_ID_WIDTH-1:0] flush_source,
    output logic                   flush_ready,
    output logic                   flush_active,
    output logic [FI_ID_WIDTH-1:0] flush_active_source,

    output logic init_done,
    output logic discard_outside,
    output logic loss_declared,
    output logic stale_drop,
    output logic epoch_drop,
    output logic mcast_timeout
);

  localparam int NUM_FLOWS = NUM_FI * NUM_CLASSES;
  localparam int FLOW_INDEX_WIDTH = $clog2(NUM_FLOWS);
  localparam int PLANE_INDEX_WIDTH = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;
  localparam int LIST_WIDTH = FLOW_INDEX_WIDTH + PLANE_INDEX_WIDTH;

  if (NUM_FI < 1 || NUM_FI > 64) begin : gen_fi_check
    $error("ats_fi_reseq: NUM_FI must be 1 to 64");
  end
  if (NUM_PLANES != 4 && NUM_PLANES != 8) begin : gen_plane_check
    $error("ats_fi_reseq: NUM_PLANES must be 4 or 8");
  end

  // Initialization sweep over the flows
  logic                        init_active_q;
  logic [FLOW_INDEX_WIDTH-1:0] init_flow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_flow_q   <= '0;
    end else begin
      if (init_active_q) begin
        init_flow_q <= init_flow_q + 1'b1;
        if (init_flow_q == FLOW_INDEX_WIDTH'(NUM_FLOWS - 1)) init_active_q <= 1'b0;
      end
    end
  end

  assign init_done = !init_active_q;

  // -------------------------------------------------------------------------
  // Flush of a source. The cells of the source stop at the write once the
  // flush is taken, and the settle time lets those already past it reach
  // their lists. Then each of the source's flows is flushed by the release
  // engine, and the flush ends once all eight are closed, the sweep has
  // cleared their state and no multicast segment of the source is open.
  // -------------------------------------------------------------------------
  localparam int FLUSH_SETTLE = 8;
  localparam int SETTLE_WIDTH = $clog2(FLUSH_SETTLE + 1);

  logic                     flush_take;
  logic                     flush_active_q;
  logic [  FI_ID_WIDTH-1:0] flush_source_q;
  logic [ SETTLE_WIDTH-1:0] flush_settle_q;
  logic [CLASS_WIDTH:0]     flush_issued_q;
  logic [CLASS_WIDTH:0]     flush_closed_q;
  logic                     flush_swept_q;
  logic                     flush_req_valid;
  logic                     flush_req_ready;
  logic                     flush_close_valid;
  logic [FLOW_INDEX_WIDTH-1:0] flush_close_flow;
  logic                     flush_swept;
  logic                     flush_mcast_open;
  logic                     flush_done;
  logic [FLOW_INDEX_WIDTH-1:0] flushed_rd_flow;
  logic                     flushed_rd;

  assign flush_ready = init_done && !flush_active_q;
  assign flush_take = flush_valid && flush_ready;
  assign flush_req_valid = flush_active_q && flush_settle_q == '0 &&
      flush_issued_q != (CLASS_WIDTH + 1)'(NUM_CLASSES);
  assign flush_done = flush_active_q && flush_closed_q == (CLASS_WIDTH + 1)'(NUM_CLASSES) &&
      flush_swept_q && !flush_mcast_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_active_q <= 1'b0;
      flush_source_q <= '0;
      flush_settle_q <= '0;
      flush_issued_q <= '0;
      flush_closed_q <= '0;
      flush_swept_q  <= 1'b0;
    end else begin
      if (flush_take) begin
        flush_active_q <= 1'b1;
        flush_source_q <= flush_source;
        flush_settle_q <= SETTLE_WIDTH'(FLUSH_SETTLE);
        flush_issued_q <= '0;
        flush_closed_q <= '0;
        flush_swept_q  <= 1'b0;
      end else if (flush_active_q) begin
        if (flush_settle_q != '0) flush_settle_q <= flush_settle_q - 1'b1;
        if (flush_req_valid && flush_req_ready) flush_issued_q <= flush_issued_q + 1'b1;
        if (flush_close_valid) flush_closed_q <= flush_closed_q + 1'b1;
        if (flush_swept) flush_swept_q <= 1'b1;
        if (flush_done) flush_active_q <= 1'b0;
      end
    end
  end

  assign flush_active = flush_active_q;
  assign flush_active_source = flush_source_q;

  // Cells split by type
  logic unicast_valid;
  logic mcast_valid;

  reseq_cell_t mcast_cell_q;

  assign unicast_valid = egress_reseq_cell_valid && !egress_reseq_cell.mcast;

  // Multicast cells are checked a cycle after they are written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcast_valid  <= 1'b0;
      mcast_cell_q <= '0;
    end else begin
      if (egress_reseq_cell_valid || mcast_valid) begin
        mcast_valid <= egress_reseq_cell_valid && egress_reseq_cell.mcast;
      end
      if (egress_reseq_cell_valid && egress_reseq_cell.mcast) mcast_cell_q <= egress_reseq_cell;
    end
  end

  // Store and pipeline wiring
  logic                                                         tail_rd_en;
  logic           [      LIST_WIDTH-1:0]                        tail_rd_list;
  logic           [   CELL_ID_WIDTH-1:0]                        tail_rd_cell;
  logic                                                         tail_wr_en;
  logic           [      LIST_WIDTH-1:0]                        tail_wr_list;
  logic           [   CELL_ID_WIDTH-1:0]                        tail_wr_cell;
  logic                                                         node_wr_en;
  logic           [   CELL_ID_WIDTH-1:0]                        node_wr_cell;
  logic           [   CELL_ID_WIDTH-1:0]                        link_note_tail;
  logic           [   CELL_ID_WIDTH-1:0]                        node_wr_next;
  logic           [       SEQ_WIDTH-1:0]                        node_wr_seq;
  logic                                                         link_clear_en;
  logic           [   CELL_ID_WIDTH-1:0]                        link_clear_cell;
  logic           [                 1:0]                        head_set_en;
  logic           [                 1:0][ FLOW_INDEX_WIDTH-1:0] head_set_flow;
  logic           [                 1:0][PLANE_INDEX_WIDTH-1:0] head_set_plane;
  logic           [                 1:0][       NUM_PLANES-1:0] head_set_onehot;
  logic           [                 1:0][    CELL_ID_WIDTH-1:0] head_set_cell;
  logic           [                 1:0][        SEQ_WIDTH-1:0] head_set_seq;
  logic           [FLOW_INDEX_WIDTH-1:0]                        busy_rd_flow;
  logic           [      NUM_PLANES-1:0]                        busy_rd;
  logic           [FLOW_INDEX_WIDTH-1:0]                        sweep_flow;
  logic           [      NUM_PLANES-1:0]                        sweep_busy;
  logic                                                         head_rd_en;
  logic           [FLOW_INDEX_WIDTH-1:0]                        head_rd_flow;
  logic           [      NUM_PLANES-1:0]                        head_rd_valid;
  logic           [      NUM_PLANES-1:0][    CELL_ID_WIDTH-1:0] head_rd_cell;
  logic           [      NUM_PLANES-1:0][        SEQ_WIDTH-1:0] head_rd_seq;
  logic                                                         head_wb_en;
  logic           [      NUM_PLANES-1:0]                        head_wb_keep;
  logic           [FLOW_INDEX_WIDTH-1:0]                        head_wb_flow;
  logic           [      NUM_PLANES-1:0][    CELL_ID_WIDTH-1:0] head_wb_cell;
  logic           [      NUM_PLANES-1:0][        SEQ_WIDTH-1:0] head_wb_seq;
  logic                                                         chain_rd_en;
  logic                                                         chain_pop;
  logic                                                         pick_rd_en;
  logic           [   CELL_ID_WIDTH-1:0]                        pick_rd_cell;
  logic           [   CELL_ID_WIDTH-1:0]                        node_rd_next;
  logic           [       SEQ_WIDTH-1:0]                        node_rd_seq;
  logic           [      NUM_PLANES-1:0]                        head_late_linked;
  logic           [   CELL_ID_WIDTH-1:0]                        refill_cell;
  logic                                                         refill_linked;
  logic                                                         refill_keep;
  logic                                                         refill_late_linked;
  logic                                                         busy_clear_en;
  logic           [      LIST_WIDTH-1:0]                        busy_clear_list;
  logic                                                         pop_last_q;
  logic           [   CELL_ID_WIDTH-1:0]                        pop_last_cell_q;
  logic                                                         append_expect_rd_en;
  logic           [FLOW_INDEX_WIDTH-1:0]                        append_expect_rd_flow;
  logic                                                         sweep_expect_rd_en;
  logic           [FLOW_INDEX_WIDTH-1:0]                        sweep_expect_rd_flow;
  logic           [       SEQ_WIDTH-1:0]                        sweep_expect_rd_seq;
  logic                                                         skip_valid;
  logic                                                         skip_ready;
  logic           [FLOW_INDEX_WIDTH-1:0]                        skip_flow;
  logic           [       SEQ_WIDTH-1:0]                        skip_seq;
  logic                                                         release_allow;
  logic                                                         release_valid;
  reseq_release_t                                               release_cell;
  logic                                                         flush_drop;
  logic                                                         release_stale_drop;
  logic                                                         release_loss_declared;
  // The released number is watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [       SEQ_WIDTH-1:0]                        release_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                         event_valid;
  logic                                                         event_ready;
  reseq_release_t                                               event_cell;

  ats_fi_reseq_store #(
      .NUM_FLOWS   (NUM_FLOWS),
      .NUM_PLANES  (NUM_PLANES),
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .tail_rd_en     (tail_rd_en),
      .tail_rd_list   (tail_rd_list),
      .tail_rd_cell   (tail_rd_cell),
      .tail_wr_en     (tail_wr_en),
      .tail_wr_list   (tail_wr_list),
      .tail_wr_cell   (tail_wr_cell),
      .node_wr_en     (node_wr_en),
      .node_wr_cell   (node_wr_cell),
      .node_wr_next   (node_wr_next),
      .node_wr_seq    (node_wr_seq),
      .link_clear_en  (link_clear_en),
      .link_clear_cell(link_clear_cell),
      .head_set_en    (head_set_en),
      .head_set_flow  (head_set_flow),
      .head_set_plane (head_set_plane),
      .head_set_cell  (head_set_cell),
      .head_set_seq   (head_set_seq),
      .busy_rd_flow   (busy_rd_flow),
      .busy_rd        (busy_rd),
      .sweep_flow     (sweep_flow),
      .sweep_busy     (sweep_busy),
      .head_rd_en     (head_rd_en),
      .head_rd_flow   (head_rd_flow),
      .head_rd_valid  (head_rd_valid),
      .head_rd_cell   (head_rd_cell),
      .head_rd_seq    (head_rd_seq),
      .head_late_linked(head_late_linked),
      .head_wb_en     (head_wb_en),
      .head_wb_flow   (head_wb_flow),
      .head_wb_cell   (head_wb_cell),
      .head_wb_seq    (head_wb_seq),
      .head_wb_keep   (head_wb_keep),
      .chain_rd_en    (chain_rd_en),
      .chain_pop      (chain_pop),
      .pick_rd_en     (pick_rd_en),
      .pick_rd_cell   (pick_rd_cell),
      .node_rd_next   (node_rd_next),
      .node_rd_seq    (node_rd_seq),
      .refill_cell    (refill_cell),
      .refill_linked  (refill_linked),
      .refill_keep    (refill_keep),
      .refill_late_linked(refill_late_linked),
      .busy_clear_en  (busy_clear_en),
      .busy_clear_list(busy_clear_list)
  );

  ats_fi_reseq_append #(
      .NUM_FLOWS (NUM_FLOWS),
      .NUM_PLANES(NUM_PLANES)
  ) u_append (
      .clk             (clk),
      .rst_n           (rst_n),
      .cell_valid      (unicast_valid),
      .in_cell         (egress_reseq_cell),
      .expect_rd_en    (append_expect_rd_en),
      .expect_rd_flow  (append_expect_rd_flow),
      .tail_rd_en      (tail_rd_en),
      .tail_rd_list    (tail_rd_list),
      .tail_rd_cell    (tail_rd_cell),
      .tail_wr_en      (tail_wr_en),
      .tail_wr_list    (tail_wr_list),
      .tail_wr_cell    (tail_wr_cell),
      .node_wr_en      (node_wr_en),
      .node_wr_cell    (node_wr_cell),
      .link_note_tail  (link_note_tail),
      .node_wr_next    (node_wr_next),
      .node_wr_seq     (node_wr_seq),
      .link_clear_en   (link_clear_en),
      .link_clear_cell (link_clear_cell),
      .busy_rd_flow    (busy_rd_flow),
      .busy_rd         (busy_rd),
      .busy_clear_en   (busy_clear_en),
      .busy_clear_list (busy_clear_list),
      .head_set_en     (head_set_en),
      .head_set_flow   (head_set_flow),
      .head_set_plane  (head_set_plane),
      .head_set_onehot (head_set_onehot),
      .head_set_cell   (head_set_cell),
      .head_set_seq    (head_set_seq),
      .pop_last_q      (pop_last_q),
      .pop_last_cell_q (pop_last_cell_q)
  );

  ats_fi_reseq_release #(
      .NUM_FLOWS (NUM_FLOWS),
      .NUM_PLANES(NUM_PLANES)
  ) u_release (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_active          (init_active_q),
      .init_flow            (init_flow_q),
      .head_set_en          (head_set_en),
      .head_set_flow        (head_set_flow),
      .head_set_onehot      (head_set_onehot),
      .head_set_cell        (head_set_cell),
      .head_set_seq         (head_set_seq),
      .head_rd_en           (head_rd_en),
      .head_rd_flow         (head_rd_flow),
      .head_rd_valid        (head_rd_valid),
      .head_rd_cell         (head_rd_cell),
      .head_rd_seq          (head_rd_seq),
      .head_wb_en           (head_wb_en),
      .head_wb_flow         (head_wb_flow),
      .head_wb_cell         (head_wb_cell),
      .head_wb_seq          (head_wb_seq),
      .head_wb_keep         (head_wb_keep),
      .chain_rd_en          (chain_rd_en),
      .chain_pop            (chain_pop),
      .pick_rd_en           (pick_rd_en),
      .pick_rd_cell         (pick_rd_cell),
      .node_rd_next         (node_rd_next),
      .node_rd_seq          (node_rd_seq),
      .head_late_linked     (head_late_linked),
      .refill_cell          (refill_cell),
      .refill_linked        (refill_linked),
      .refill_keep          (refill_keep),
      .refill_late_linked   (refill_late_linked),
      .busy_clear_en        (busy_clear_en),
      .busy_clear_list      (busy_clear_list),
      .link_now_en          (node_wr_en),
      .link_now_tail        (link_note_tail),
      .pop_last_q           (pop_last_q),
      .pop_last_cell_q      (pop_last_cell_q),
      .append_expect_rd_en  (append_expect_rd_en),
      .append_expect_rd_flow(append_expect_rd_flow),
      .sweep_expect_rd_en   (sweep_expect_rd_en),
      .sweep_expect_rd_flow (sweep_expect_rd_flow),
      .sweep_expect_rd_seq  (sweep_expect_rd_seq),
      .skip_valid           (skip_valid),
      .skip_ready           (skip_ready),
      .skip_flow            (skip_flow),
      .skip_seq             (skip_seq),
      .flush_req_valid      (flush_req_valid),
      .flush_req_flow       (FLOW_INDEX_WIDTH'({flush_source_q, flush_issued_q[CLASS_WIDTH-1:0]})),
      .flush_req_ready      (flush_req_ready),
      .flushed_rd_flow      (flushed_rd_flow),
      .flushed_rd           (flushed_rd),
      .flush_close_valid    (flush_close_valid),
      .flush_close_flow     (flush_close_flow),
      .flush_drop           (flush_drop),
      .release_allow        (release_allow),
      .release_valid        (release_valid),
      .release_cell         (release_cell),
      .release_seq          (release_seq),
      .loss_valid           (reseq_egress_loss_valid),
      .loss_ready           (reseq_egress_loss_ready),
      .loss                 (reseq_egress_loss),
      .stale_drop           (release_stale_drop),
      .loss_declared        (release_loss_declared)
  );

  // Register the event outputs, which come late from the pick. Cells dropped
  // by a flush are not stale.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_drop    <= 1'b0;
      loss_declared <= 1'b0;
    end else begin
      if (release_valid || stale_drop) stale_drop <= release_stale_drop && !flush_drop;
      if (release_loss_declared || loss_declared) loss_declared <= release_loss_declared;
    end
  end

  ats_fi_reseq_sweep #(
      .NUM_FLOWS (NUM_FLOWS),
      .NUM_PLANES(NUM_PLANES)
  ) u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .loss_timeout  (cfg.loss_timeout),
      .total_limit   (cfg.total_limit),
      .plane_enable  (cfg.plane_enable[NUM_PLANES-1:0]),
      .plane_up      (plane_up),
      .init_active   (init_active_q),
      .init_flow     (init_flow_q),
      .status_valid  (credit_reseq_status_valid),
      .status        (credit_reseq_status),
      .discard_valid (credit_reseq_discard_valid),
      .discard       (credit_reseq_discard),
      .expect_rd_en  (sweep_expect_rd_en),
      .expect_rd_flow(sweep_expect_rd_flow),
      .expect_rd_seq (sweep_expect_rd_seq),
      .busy_flow     (sweep_flow),
      .busy          (sweep_busy),
      .skip_valid    (skip_valid),
      .skip_ready    (skip_ready),
      .skip_flow     (skip_flow),
      .skip_seq      (skip_seq),
      .flush_start   (flush_take),
      .flush_active  (flush_active_q),
      .flush_source  (flush_take ? flush_source : flush_source_q),
      .flush_swept   (flush_swept),
      .flushed_rd_flow(flushed_rd_flow),
      .flushed_rd    (flushed_rd),
      .discard_outside(discard_outside)
  );

  ats_fi_reseq_mcast #(
      .NUM_FI      (NUM_FI),
      .NUM_PLANES  (NUM_PLANES),
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_mcast (
      .clk            (clk),
      .rst_n          (rst_n),
      .mcast_timeout  (cfg.mcast_timeout),
      .cell_valid     (mcast_valid),
      .in_cell        (mcast_cell_q),
      .event_valid    (event_valid),
      .event_ready    (event_ready),
      .event_cell     (event_cell),
      .cut_valid      (hub_reseq_cut_valid),
      .cut            (hub_reseq_cut),
      .flush_active   (flush_active_q),
      .flush_done     (flush_done),
      .flush_source   (flush_source_q),
      .flush_open     (flush_mcast_open),
      .epoch_drop     (epoch_drop),
      .segment_timeout(mcast_timeout)
  );

  // Output: a release is registered before the output FIFO, and a pop is
  // allowed only while the FIFO can take it in the next cycle. Unicast
  // releases and multicast events take turns when both wait.
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_WIDTH = $clog2(OUT_DEPTH + 1);

  logic                              prefer_event_q;
  logic                              release_q;
  reseq_release_t                    release_cell_q;
  logic                              out_in_valid;
  reseq_release_t                    out_in_data;
  logic [OUT_COUNT_WIDTH-1:0]        out_count;
  // The FIFO takes every push that the count allowed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // The turn flag runs on every cycle, so it has no enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_event_q <= 1'b0;
    end else begin
      prefer_event_q <= !prefer_event_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q      <= 1'b0;
      release_cell_q <= '0;
    end else begin
      if (release_valid || flush_close_valid || release_q) begin
        release_q <= release_valid || flush_close_valid;
      end
      if (release_valid) release_cell_q <= release_cell;
      if (flush_close_valid) begin
        release_cell_q <= '{
            has_cell: 1'b0,
            cell_id: '0,
            mcast: 1'b0,
            index: FLOW_WIDTH'(flush_close_flow),
            gap: 1'b1,
            drop: 1'b0
        };
      end
    end
  end

  assign release_allow = out_count <= OUT_COUNT_WIDTH'(OUT_DEPTH - 2) &&
      !(event_valid && prefer_event_q);
  assign event_ready = !release_q && out_count != OUT_COUNT_WIDTH'(OUT_DEPTH);
  assign out_in_valid = release_q || (event_valid && event_ready);
  assign out_in_data = release_q ? release_cell_q : event_cell;

  ats_fifo_flop #(
      .WIDTH($bits(reseq_release_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_in_valid),
      .in_ready (out_in_ready),
      .in_data  (out_in_data),
      .out_valid(reseq_egress_release_valid),
      .out_ready(reseq_egress_release_ready),
      .out_data (reseq_egress_release),
      .count    (out_count)
  );

endmodule
