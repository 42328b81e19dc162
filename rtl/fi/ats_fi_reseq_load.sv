// Resequencer release load stage

module ats_fi_reseq_load
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FLOWS = 512,
    parameter int FLOW_INDEX_WIDTH = $clog2(NUM_FLOWS)
) (
    input logic clk,
    input logic rst_n,

    input logic init_active,

    // New list heads from the append pipeline, and the expected number read
    // for them
    input logic [1:0]                       head_set_en,
    input logic [1:0][FLOW_INDEX_WIDTH-1:0] head_set_flow,
    input logic [1:0][       SEQ_WIDTH-1:0] head_set_seq,
    input logic [       SEQ_WIDTH-1:0]      append_expect_rd_seq,

    // Loss declarations from the sweep
    input  logic                        skip_valid,
    output logic                        skip_ready,
    input  logic [FLOW_INDEX_WIDTH-1:0] skip_flow,
    input  logic [       SEQ_WIDTH-1:0] skip_seq,

    // Flush of one flow at a time
    input  logic                        flush_req_valid,
    input  logic [FLOW_INDEX_WIDTH-1:0] flush_req_flow,
    output logic                        flush_req_ready,
    output logic [FLOW_INDEX_WIDTH-1:0] flushed_rd_flow,
    input  logic                        flushed_rd,

    // Flows the engine holds, and those leaving it
    input reseq_held_t    held,
    input reseq_leaving_t leaving,

    // Issued flow, its load a cycle later, and skips merged into held flows
    output reseq_flow_ref_t   request,
    output reseq_load_t       load,
    output reseq_skip_merge_t skip_merge,
    output logic              blocked_q
);

  // Wake requests
  logic [NUM_FLOWS-1:0]                       wake_q;
  logic [NUM_FLOWS-1:0]                       wake_set;
  logic [NUM_FLOWS-1:0]                       wake_clear;
  logic                                       wake_gnt_valid;
  logic [FLOW_INDEX_WIDTH-1:0]                wake_gnt_index;
  logic                                       wake_take;
  logic                                       wake_advance;
  logic                                       wake_take_q;
  logic [FLOW_INDEX_WIDTH-1:0]                wake_taken_q;
  logic [1:0]                                 wake_req_q;
  logic [1:0][FLOW_INDEX_WIDTH-1:0]           wake_req_flow_q;

  // Skip requests
  logic                                       skip_fifo_valid;
  logic                                       skip_fifo_pop;
  logic [FLOW_INDEX_WIDTH-1:0]                skip_fifo_flow;
  logic [       SEQ_WIDTH-1:0]                skip_fifo_seq;

  // Candidate and issue
  logic                                       offer_valid;
  logic                                       cand_done;
  logic                                       cand_preempt;
  logic                                       cand_open;
  logic                                       cand_blocked;
  logic                                       offer_skip;
  logic                                       cand_valid;
  logic                                       cand_skip;
  logic                                       cand_flush;
  logic                                       cand_dead;
  logic                                       offer_flush;
  logic [FLOW_INDEX_WIDTH-1:0]                cand_flow;
  logic [       SEQ_WIDTH-1:0]                cand_skip_seq;
  logic                                       cand_busy;
  logic                                       cand_wb;
  logic                                       skip_merge_valid;
  logic                                       skip_merge_hit;
  logic                                       issue;
  logic                                       request_q;
  logic [FLOW_INDEX_WIDTH-1:0]                request_flow_q;
  logic                                       request_skip_q;
  logic                                       request_flush_q;
  logic [       SEQ_WIDTH-1:0]                request_skip_seq_q;
  logic                                       loading_q;
  logic [FLOW_INDEX_WIDTH-1:0]                load_flow_q;
  logic                                       load_skip_q;
  logic                                       load_flush_q;
  logic [       SEQ_WIDTH-1:0]                load_skip_seq_q;

  // Held and leaving flows at the engine's index width
  logic                                       act_valid;
  logic                                       act_exit;
  logic [FLOW_INDEX_WIDTH-1:0]                act_flow;
  logic [1:0]                                 queue_count;
  logic [RESEQ_QUEUE_DEPTH-1:0][FLOW_INDEX_WIDTH-1:0] queue_flow;
  logic [FLOW_INDEX_WIDTH-1:0]                wb_flow;
  logic [FLOW_INDEX_WIDTH-1:0]                pending2_flow;
  logic [FLOW_INDEX_WIDTH-1:0]                pending3_flow;

  // The fill level is only watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0]                                 skip_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign act_valid   = held.active_valid;
  assign act_exit    = held.active_exit;
  assign act_flow    = FLOW_INDEX_WIDTH'(held.active_flow);
  assign queue_count = held.queue_count;
  for (genvar entry = 0; entry < RESEQ_QUEUE_DEPTH; entry++) begin : gen_queue_flow
    assign queue_flow[entry] = FLOW_INDEX_WIDTH'(held.queue_flow[entry]);
  end
  assign wb_flow       = FLOW_INDEX_WIDTH'(leaving.wb.flow);
  assign pending2_flow = FLOW_INDEX_WIDTH'(leaving.pending2.flow);
  assign pending3_flow = FLOW_INDEX_WIDTH'(leaving.pending3.flow);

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
        for (int entry = 0; entry < RESEQ_QUEUE_DEPTH; entry++) begin
          taken = taken || (2'(entry) < queue_count && queue_flow[entry] == head_set_flow[port]);
        end
        // A repair always wakes, and so does a head whose expected number was
        // read before a write-back of the flow had reached the RAM
        worth = (port == 1) || (act_valid && act_flow == head_set_flow[port]) ||
            (leaving.wb.valid && wb_flow == head_set_flow[port]) ||
            (leaving.pending2.valid && pending2_flow == head_set_flow[port]) ||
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
    if (leaving.yield_wake.valid) wake_set[FLOW_INDEX_WIDTH'(leaving.yield_wake.flow)] = 1'b1;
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
  assign cand_wb = (leaving.wb.valid && wb_flow == cand_flow) ||
      (leaving.pending2.valid && pending2_flow == cand_flow) ||
      (leaving.pending3.valid && pending3_flow == cand_flow);

  always_comb begin
    cand_busy = (act_valid && act_flow == cand_flow) || (loading_q && load_flow_q == cand_flow) ||
        (request_q && request_flow_q == cand_flow) || cand_wb;
    for (int entry = 0; entry < RESEQ_QUEUE_DEPTH; entry++) begin
      cand_busy = cand_busy || (2'(entry) < queue_count && queue_flow[entry] == cand_flow);
    end
  end
  // A wake takes no queue room while a skip or a flush waits, so a declared
  // loss is applied at the first room and its flow's wait stays bounded
  assign issue = cand_valid && !cand_busy && !cand_dead &&
      !(!cand_skip && !cand_flush && (skip_fifo_valid || flush_req_valid)) &&
      ({1'b0, queue_count} + {2'b0, loading_q} + {2'b0, request_q} < 3'(RESEQ_QUEUE_DEPTH));

  // A skip of the active flow, while it stays, or of a queued flow is merged
  // into that flow's state, which applies it once the flow has no head to
  // release. A skip of a flow that is being loaded or written back waits for
  // it, because the sweep does not send a skip again before its next visit.
  always_comb begin
    skip_merge_hit = act_valid && !act_exit && act_flow == cand_flow;
    for (int entry = 0; entry < RESEQ_QUEUE_DEPTH; entry++) begin
      skip_merge_hit = skip_merge_hit ||
          (2'(entry) < queue_count && queue_flow[entry] == cand_flow);
    end
  end

  assign skip_merge_valid = cand_valid && cand_skip && !cand_dead && skip_merge_hit;
  assign skip_merge = '{
          valid: skip_merge_valid,
          flow: FLOW_WIDTH'(cand_flow),
          skip_seq: cand_skip_seq
      };

  // A held flow already has every head, so its wake is dropped. A flush of a
  // held flow waits until the flow has left. A wake of a flow being written
  // back, or any request that finds the queue full, stays in the candidate
  // register.
  assign skip_fifo_pop = cand_valid && cand_skip && (issue || cand_dead || skip_merge_valid);
  assign flush_req_ready = cand_valid && cand_flush && issue;
  assign wake_take = cand_valid && !cand_skip && !cand_flush && (issue || (cand_busy && !cand_wb));

  assign wake_advance = offer_valid && !offer_skip && !offer_flush;

  // A flush that could not be taken, or a skip that found the queue full,
  // makes the active flow give up its slot from the next cycle
  assign cand_blocked = cand_valid && !cand_dead && !issue &&
      (cand_flush || (cand_skip && !skip_merge_valid && !cand_busy));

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

  // The heads and the expected number of an issued flow are read in the
  // next cycle, and its state is captured in the one after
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

  assign request = '{valid: request_q, flow: FLOW_WIDTH'(request_flow_q)};
  assign load = '{
          valid: loading_q,
          flow: FLOW_WIDTH'(load_flow_q),
          skip: load_skip_q,
          flush: load_flush_q,
          skip_seq: load_skip_seq_q
      };

endmodule
