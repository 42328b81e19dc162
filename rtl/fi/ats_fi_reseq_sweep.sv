// Resequencer loss sweep

module ats_fi_reseq_sweep
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FLOWS = 512,
    parameter int NUM_PLANES = 8,
    parameter int FLOW_INDEX_WIDTH = $clog2(NUM_FLOWS)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [       TIMER_WIDTH-1:0] loss_timeout,
    input logic [CREDIT_COUNT_WIDTH-1:0] total_limit,

    // Plane links in use and those that are up
    input logic [NUM_PLANES-1:0] plane_enable,
    input logic [NUM_PLANES-1:0] plane_up,

    input logic                        init_active,
    input logic [FLOW_INDEX_WIDTH-1:0] init_flow,

    // Next sequence numbers reported by the sources, and cells they discarded
    input logic            status_valid,
    input source_status_t  status,
    input logic            discard_valid,
    input source_discard_t discard,

    // Flow state of the visited flow
    output logic                        expect_rd_en,
    output logic [FLOW_INDEX_WIDTH-1:0] expect_rd_flow,
    input  logic [       SEQ_WIDTH-1:0] expect_rd_seq,
    output logic [FLOW_INDEX_WIDTH-1:0] busy_flow,
    input  logic [      NUM_PLANES-1:0] busy,

    // Loss declarations
    output logic                        skip_valid,
    input  logic                        skip_ready,
    output logic [FLOW_INDEX_WIDTH-1:0] skip_flow,
    output logic [       SEQ_WIDTH-1:0] skip_seq,

    // Flush of one source: its flows are marked at the start, their reports
    // and discard entries are ignored while it runs, and the sweep clears
    // their block and discard state at its next pass
    input  logic                        flush_start,
    input  logic                        flush_active,
    input  logic [     FI_ID_WIDTH-1:0] flush_source,
    output logic                        flush_swept,
    input  logic [FLOW_INDEX_WIDTH-1:0] flushed_rd_flow,
    output logic                        flushed_rd,

    // A discard number outside the window ahead of the expected number
    output logic discard_outside
);

  typedef struct packed {
    logic                   blocked;
    logic                   aged;
    logic [SEQ_WIDTH-1:0]   seq;
    logic [TIMER_WIDTH-1:0] since;
  } block_t;

  typedef struct packed {
    logic                 valid;
    logic [SEQ_WIDTH-1:0] next_seq;
  } report_t;

  typedef struct packed {
    logic                 valid;
    logic [SEQ_WIDTH-1:0] seq;
  } slot_t;

  typedef struct packed {
    slot_t b;
    slot_t a;
  } discards_t;

  logic    [     TIMER_WIDTH-1:0] now_q;
  logic    [FLOW_INDEX_WIDTH-1:0] visit_q;
  logic                           check_q;
  logic    [FLOW_INDEX_WIDTH-1:0] check_flow_q;
  logic                           report_wr_en;
  logic    [FLOW_INDEX_WIDTH-1:0] report_wr_flow;
  report_t                        report_wr_data;
  report_t                        report_ram;
  report_t                        report;
  logic                           report_hit;
  logic                           report_bypass_q;
  report_t                        report_bypass_q_data;
  block_t                         block_rd;
  block_t                         block_next;
  logic                           block_wr_en;
  logic    [FLOW_INDEX_WIDTH-1:0] block_wr_flow;
  block_t                         block_wr_data;
  logic    [     TIMER_WIDTH-1:0] age;
  logic                           same_block;
  logic                           due;
  logic                           declare;
  logic                           skip_push;
  logic                           skip_room;
  logic                           stall;
  // The fill level is only watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [                 1:0] skip_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [       NUM_FLOWS-1:0] flushed_q;
  logic    [       NUM_FLOWS-1:0] flushed_set;
  logic    [       NUM_FLOWS-1:0] flushed_clear;
  logic                           flushed_visit_q;
  logic                           flush_seen_q;
  logic                           status_taken;
  logic                           discard_taken;
  logic                           a_outside;
  logic    [FLOW_INDEX_WIDTH-1:0] first_flow;
  logic    [FLOW_INDEX_WIDTH-1:0] last_flow;
  logic                           b_outside;
  logic                           any_busy;
  logic    [      NUM_PLANES-1:0] healthy_q;
  logic    [      NUM_PLANES-1:0][TIMER_WIDTH-1:0] up_time_q;
  logic                           lists_rule;
  logic                           lists_past;
  logic                           discard_wr_en;
  logic    [FLOW_INDEX_WIDTH-1:0] discard_wr_flow;
  discards_t                      discard_wr_data;
  discards_t                      discard_entry;
  logic                           discard_q;
  logic    [FLOW_INDEX_WIDTH-1:0] discard_flow_q;
  discards_t                      discard_ram;
  discards_t                      discards;
  discards_t                      discards_next;
  logic                           discard_hit;
  logic                           discard_bypass_q;
  discards_t                      discard_bypass_data_q;
  logic                           discard_named;
  logic                           discard_clean;
  logic                           clean_q;
  logic    [FLOW_INDEX_WIDTH-1:0] clean_flow_q;
  discards_t                      clean_data_q;
  logic                           clean_hit;
  logic                           entry_wr;

  // Time and visit order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q        <= '0;
      visit_q      <= '0;
      check_q      <= 1'b0;
      check_flow_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (stall) begin
        visit_q <= check_flow_q;
      end else if (!init_active) begin
        visit_q <= (visit_q == FLOW_INDEX_WIDTH'(NUM_FLOWS - 1)) ? '0 : visit_q + 1'b1;
      end
      if (check_q || !init_active) check_q <= !init_active && !stall;
      if (!init_active) check_flow_q <= visit_q;
    end
  end

  assign first_flow = FLOW_INDEX_WIDTH'({flush_source, CLASS_WIDTH'(0)});
  assign last_flow  = FLOW_INDEX_WIDTH'({flush_source, CLASS_WIDTH'(NUM_CLASSES - 1)});

  // Flushed flows: set for the source's eight flows when its flush starts,
  // and cleared by the flow's next report. A visit of a flushed flow sees no
  // report, so it declares nothing, and clears the flow's block and discard
  // state.
  always_comb begin
    flushed_set   = '0;
    flushed_clear = '0;
    if (flush_start) flushed_set[first_flow+:NUM_CLASSES] = '1;
    if (status_taken) flushed_clear[FLOW_INDEX_WIDTH'({status.src_fi, status.traffic_class})] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q       <= '0;
      flushed_visit_q <= 1'b0;
    end else begin
      if ((flushed_set | flushed_clear) != '0) flushed_q <= (flushed_q & ~flushed_clear) | flushed_set;
      if (!init_active) flushed_visit_q <= flushed_q[visit_q];
    end
  end

  assign flushed_rd = flushed_q[flushed_rd_flow];

  // The sweep has passed the flushed source once its first flow was seen
  // flushed and its last flow checked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_seen_q <= 1'b0;
    end else begin
      if (flush_start) begin
        flush_seen_q <= 1'b0;
      end else if (check_q && flushed_visit_q && check_flow_q == first_flow) begin
        flush_seen_q <= 1'b1;
      end
    end
  end

  assign flush_swept = flush_active && check_q && flush_seen_q &&
      check_flow_q == last_flow;

  // Reports, kept per flow. A report of a source being flushed is ignored.
  assign status_taken = status_valid && !((flush_start || flush_active) && status.src_fi == flush_source);
  assign report_wr_en = init_active || status_taken;
  assign report_wr_flow = init_active ? init_flow :
      FLOW_INDEX_WIDTH'({status.src_fi, status.traffic_class});
  assign report_wr_data = init_active ? '0 : '{valid: 1'b1, next_seq: status.next_seq};
  assign report_hit = report_wr_en && report_wr_flow == visit_q;

  ats_ram_1r1w #(
      .DATA_WIDTH($bits(report_t)),
      .DEPTH     (NUM_FLOWS)
  ) u_report_ram (
      .clk    (clk),
      .rd_en  (!init_active && !report_hit),
      .rd_addr(visit_q),
      .rd_data(report_ram),
      .wr_en  (report_wr_en),
      .wr_addr(report_wr_flow),
      .wr_data(report_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_bypass_q      <= 1'b0;
      report_bypass_q_data <= '0;
    end else begin
      if (!init_active) begin
        report_bypass_q      <= report_hit;
        report_bypass_q_data <= report_wr_data;
      end
    end
  end

  assign report = report_bypass_q ? report_bypass_q_data : report_ram;

  // Discard notes, up to two per flow, the latest entry replacing the last.
  // The visit removes numbers that the flow has passed, and its write goes
  // first, so an entry that meets it is dropped and its loss waits for the
  // timeout.
  assign discard_taken = discard_valid &&
      !((flush_start || flush_active) && discard.src_fi == flush_source);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
      discard_flow_q <= '0;
      discard_entry <= '0;
    end else begin
      if (discard_taken || discard_q) discard_q <= discard_taken;
      if (discard_taken) begin
        discard_flow_q <= FLOW_INDEX_WIDTH'({discard.src_fi, discard.traffic_class});
        discard_entry <= '{
            b: '{valid: discard.b_valid, seq: discard.seq_b},
            a: '{valid: 1'b1, seq: discard.seq_a}
        };
      end
    end
  end

  // Register the cleaning write, so the note update ends in a flop and not at
  // the RAM. It lands a cycle after the check, when only a second visit of the
  // same flow after a stall can read it, and that read takes it by bypass.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_q      <= 1'b0;
      clean_flow_q <= '0;
      clean_data_q <= '0;
    end else begin
      if (discard_clean || clean_q) clean_q <= discard_clean;
      if (discard_clean) begin
        clean_flow_q <= check_flow_q;
        clean_data_q <= discards_next;
      end
    end
  end

  assign entry_wr = discard_q && !clean_q && !init_active;
  assign discard_wr_en = init_active || clean_q || discard_q;
  assign discard_wr_flow = init_active ? init_flow : clean_q ? clean_flow_q : discard_flow_q;
  assign discard_wr_data = init_active ? '0 : clean_q ? clean_data_q : discard_entry;
  assign discard_hit = entry_wr && discard_flow_q == visit_q;
  assign clean_hit = clean_q && clean_flow_q == visit_q;

  // Both sweep RAMs are read for the check in the next cycle only
  ats_ram_1r1w #(
      .DATA_WIDTH($bits(discards_t)),
      .DEPTH     (NUM_FLOWS),
      .HOLD_READ (1'b0)
  ) u_discard_ram (
      .clk    (clk),
      .rd_en  (!init_active && !discard_hit && !clean_hit),
      .rd_addr(visit_q),
      .rd_data(discard_ram),
      .wr_en  (discard_wr_en),
      .wr_addr(discard_wr_flow),
      .wr_data(discard_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_bypass_q      <= 1'b0;
      discard_bypass_data_q <= '0;
    end else begin
      if (!init_active) begin
        discard_bypass_q      <= discard_hit || clean_hit;
        discard_bypass_data_q <= clean_hit ? clean_data_q : discard_entry;
      end
    end
  end

  // A write in the visit's second cycle replaces what was read
  always_comb begin
    discards = discard_bypass_q ? discard_bypass_data_q : discard_ram;
    if (entry_wr && discard_flow_q == check_flow_q) discards = discard_entry;
  end

  // A number the flow has passed is forgotten. One that lies TOTAL_LIMIT or
  // more ahead of the expected number is outside the window, and is dropped
  // and counted.
  function automatic logic outside_window(input logic [SEQ_WIDTH-1:0] seq,
                                          input logic [SEQ_WIDTH-1:0] expected,
                                          input logic [CREDIT_COUNT_WIDTH-1:0] limit);
    logic [SEQ_WIDTH-1:0] ahead;
    ahead = seq - expected;
    return !seq_after(expected, seq) && 32'(ahead) >= 32'(limit);
  endfunction

  assign a_outside = discards.a.valid &&
      outside_window(discards.a.seq, expect_rd_seq, total_limit);
  assign b_outside = discards.b.valid &&
      outside_window(discards.b.seq, expect_rd_seq, total_limit);

  always_comb begin
    discards_next = discards;
    if (discards.a.valid && (seq_after(expect_rd_seq, discards.a.seq) || a_outside)) begin
      discards_next.a.valid = 1'b0;
    end
    if (discards.b.valid && (seq_after(expect_rd_seq, discards.b.seq) || b_outside)) begin
      discards_next.b.valid = 1'b0;
    end
    if (flushed_visit_q) discards_next = '0;
  end

  assign discard_clean = check_q && discards_next != discards;
  assign discard_outside = check_q && !flushed_visit_q && (a_outside || b_outside);
  assign discard_named = (discards.a.valid && discards.a.seq == expect_rd_seq && !a_outside) ||
      (discards.b.valid && discards.b.seq == expect_rd_seq && !b_outside);

  // Plane links that have been up for the loss timeout. The list rule holds
  // only while every enabled plane is such a link.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_time_q <= '0;
      healthy_q <= '0;
    end else begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (!plane_up[plane]) begin
          up_time_q[plane] <= '0;
        end else if (up_time_q[plane] != '1) begin
          up_time_q[plane] <= up_time_q[plane] + 1'b1;
        end
        healthy_q[plane] <= plane_up[plane] && up_time_q[plane] >= loss_timeout;
      end
    end
  end

  assign lists_rule = plane_enable != '0 && (plane_enable & ~healthy_q) == '0;
  assign lists_past = lists_rule && (plane_enable & ~busy) == '0;

  // Block state of the visited flow
  ats_ram_1r1w #(
      .DATA_WIDTH($bits(block_t)),
      .DEPTH     (NUM_FLOWS),
      .HOLD_READ (1'b0)
  ) u_block_ram (
      .clk    (clk),
      .rd_en  (!init_active),
      .rd_addr(visit_q),
      .rd_data(block_rd),
      .wr_en  (block_wr_en),
      .wr_addr(block_wr_flow),
      .wr_data(block_wr_data)
  );

  assign expect_rd_en = !init_active;
  assign expect_rd_flow = visit_q;
  assign busy_flow = check_flow_q;

  // Timer difference and compare, as prefix networks, because the block time
  // comes late from its RAM and a ripple carry would not meet the clock
  function automatic logic [TIMER_WIDTH:0] prefix_carries(input logic [TIMER_WIDTH-1:0] a,
                                                          input logic [TIMER_WIDTH-1:0] b);
    logic [TIMER_WIDTH:0] generate_bits;
    logic [TIMER_WIDTH:0] propagate_bits;
    generate_bits  = {a & ~b, 1'b1};
    propagate_bits = {a ^ ~b, 1'b0};
    for (int distance = 1; distance <= TIMER_WIDTH; distance = distance * 2) begin
      for (int index = TIMER_WIDTH; index >= distance; index--) begin
        generate_bits[index] = generate_bits[index] |
            (propagate_bits[index] & generate_bits[index-distance]);
        propagate_bits[index] = propagate_bits[index] & propagate_bits[index-distance];
      end
    end
    return generate_bits;
  endfunction

  function automatic logic [TIMER_WIDTH-1:0] difference(input logic [TIMER_WIDTH-1:0] a,
                                                        input logic [TIMER_WIDTH-1:0] b);
    logic [TIMER_WIDTH-1:0] carries;
    carries = TIMER_WIDTH'(prefix_carries(a, b));
    return (a ^ ~b) ^ carries;
  endfunction

  function automatic logic borrow(input logic [TIMER_WIDTH-1:0] a,
                                  input logic [TIMER_WIDTH-1:0] b);
    logic [TIMER_WIDTH:0] carries;
    carries = prefix_carries(a, b);
    return !carries[TIMER_WIDTH];
  endfunction

  // A flow with waiting cells is blocked on its expected number. The block
  // time is the first visit that saw it, so a declaration never comes early.
  assign any_busy = busy != '0;
  assign age = difference(now_q, block_rd.since);
  assign same_block = any_busy && block_rd.blocked && block_rd.seq == expect_rd_seq;
  assign due = same_block && loss_timeout != '0 && (block_rd.aged || !borrow(age, loss_timeout));

  always_comb begin
    block_next = '0;
    if (same_block) begin
      block_next = block_rd;
      block_next.aged = due;
    end else if (any_busy) begin
      block_next = '{blocked: 1'b1, aged: 1'b0, seq: expect_rd_seq, since: now_q};
    end
    if (flushed_visit_q) block_next = '0;
  end

  assign block_wr_en = init_active || check_q;
  assign block_wr_flow = init_active ? init_flow : check_flow_q;
  assign block_wr_data = init_active ? '0 : block_next;

  // Declare a number that a discard note names, that every plane's list has
  // passed, or that has been waited on for the timeout, and only below the
  // source's reported next number. A flushed flow has no report.
  assign declare = check_q && loss_timeout != '0 && !flushed_visit_q &&
      (due || discard_named || (any_busy && lists_past)) &&
      report.valid && seq_after(report.next_seq, expect_rd_seq);

  // A declaration that finds the skip FIFO full stalls the sweep, which
  // visits the flow again, so no declaration is dropped. The visit's own
  // writes stand, because the second visit decides the same way on them.
  assign skip_push = declare && skip_room;
  assign stall = declare && !skip_room;

  ats_fifo_flop #(
      .WIDTH(FLOW_INDEX_WIDTH + SEQ_WIDTH),
      .DEPTH(2),
      .WRITE_WHILE_ROOM(1'b1)
  ) u_skip_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skip_push),
      .in_ready (skip_room),
      .in_data  ({check_flow_q, expect_rd_seq}),
      .out_valid(skip_valid),
      .out_ready(skip_ready),
      .out_data ({skip_flow, skip_seq}),
      .count    (skip_count)
  );

endmodule
