// Scheduler control entries

module ats_fi_voq_sched_entry
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int DISCARD_DEPTH = 512,
    parameter int NUM_UNICAST = NUM_FI * NUM_CLASSES,
    parameter int UNICAST_WIDTH = $clog2(NUM_UNICAST)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic          [       FI_ID_WIDTH-1:0] node_id,
    input  logic          [       TIMER_WIDTH-1:0] refresh_interval,
    // Changes
    input  logic                                   request_changed_valid,
    input  logic                                   status_changed_valid,
    input  logic          [     UNICAST_WIDTH-1:0] changed_voq,
    input  logic                                   exhaust_valid,
    input  logic          [     UNICAST_WIDTH-1:0] exhaust_voq,
    // Reported totals
    input  logic                                   report_write_valid,
    input  logic          [     UNICAST_WIDTH-1:0] report_write_voq,
    input  logic          [CREDIT_COUNT_WIDTH-1:0] report_req_total,
    input  logic          [CREDIT_COUNT_WIDTH-1:0] report_seg_end,
    input  logic          [CREDIT_COUNT_WIDTH-1:0] report_ret_total,
    input  logic          [       NUM_UNICAST-1:0] report_valid,
    input  logic                                   seq_write_valid,
    input  logic          [     UNICAST_WIDTH-1:0] seq_write_voq,
    input  logic          [         SEQ_WIDTH-1:0] seq_write_next,
    input  logic          [       NUM_UNICAST-1:0] seq_valid,
    // Discarded cells
    input  logic                                   discard_valid,
    input  discard_note_t                          discard,
    // Entries out
    output logic                                   entry_valid,
    output ctrl_entry_t                            entry,
    input  logic                                   entry_ready
);

  localparam int CNT = CREDIT_COUNT_WIDTH;
  localparam int SWEEP_DEST_WIDTH = (NUM_FI > 1) ? $clog2(NUM_FI) : 1;
  localparam int ITEM_WIDTH = SWEEP_DEST_WIDTH + CLASS_WIDTH + 1;
  localparam int REPORT_WIDTH = 3 * CNT;
  localparam int OUT_DEPTH = 4;
  localparam int PAIR_WAIT = 16;

  typedef enum logic [1:0] {
    PICK_NONE    = 2'd0,
    PICK_DISCARD = 2'd1,
    PICK_REQUEST = 2'd2,
    PICK_STATUS  = 2'd3
  } pick_e;

  typedef struct packed {
    logic [FI_ID_WIDTH-1:0] dst_fi;
    logic [CLASS_WIDTH-1:0] traffic_class;
    logic                   b_valid;
    logic [SEQ_WIDTH-1:0]   seq_b;
    logic [SEQ_WIDTH-1:0]   seq_a;
  } discard_entry_t;

  localparam int DISCARD_WIDTH = $bits(discard_entry_t);

  // ---------------------------------------------------------------------------
  // Discards, two numbers per entry when consecutive notes share a flow
  // ---------------------------------------------------------------------------
  logic                                         held_valid_q;
  discard_note_t                                held_q;
  logic           [    $clog2(PAIR_WAIT+1)-1:0] held_age_q;
  logic                                         pair_push;
  discard_entry_t                               pair_data;
  // The discard and output queues are sized so that they never fill, which
  // the bound checker asserts on these readies
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         discard_in_ready;
  logic                                         out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         discard_out_valid;
  logic           [          DISCARD_WIDTH-1:0] discard_out_data;
  discard_entry_t                               discard_head;
  logic                                         discard_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [$clog2(DISCARD_DEPTH+1)-1:0] discard_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         same_flow;

  assign same_flow = (held_q.dst_fi == discard.dst_fi) &&
      (held_q.traffic_class == discard.traffic_class);

  always_comb begin
    pair_push = 1'b0;
    pair_data.dst_fi = held_q.dst_fi;
    pair_data.traffic_class = held_q.traffic_class;
    pair_data.seq_a = held_q.seq;
    pair_data.seq_b = discard.seq;
    pair_data.b_valid = 1'b0;
    if (discard_valid && held_valid_q) begin
      pair_push = 1'b1;
      pair_data.b_valid = same_flow;
    end else if (!discard_valid && held_valid_q && held_age_q == ($clog2(
            PAIR_WAIT + 1
        ))'(PAIR_WAIT)) begin
      pair_push = 1'b1;
    end
    if (!pair_data.b_valid) pair_data.seq_b = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      held_age_q   <= '0;
    end else begin
      if (discard_valid) begin
        held_valid_q <= !(held_valid_q && same_flow);
        held_age_q   <= '0;
      end else if (pair_push) begin
        held_valid_q <= 1'b0;
      end else if (held_valid_q) begin
        held_age_q <= held_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (discard_valid) held_q <= discard;
  end

  ats_fifo_ram #(
      .WIDTH(DISCARD_WIDTH),
      .DEPTH(DISCARD_DEPTH)
  ) u_discards (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pair_push),
      .in_ready (discard_in_ready),
      .in_data  (pair_data),
      .out_valid(discard_out_valid),
      .out_ready(discard_pop),
      .out_data (discard_out_data),
      .count    (discard_count)
  );

  assign discard_head = discard_entry_t'(discard_out_data);

  // ---------------------------------------------------------------------------
  // Changed sets and the refresh sweep
  // ---------------------------------------------------------------------------
  logic                     request_pick_valid;
  logic [UNICAST_WIDTH-1:0] request_pick_voq;
  logic                     request_take;
  logic                     status_pick_valid;
  logic [UNICAST_WIDTH-1:0] status_pick_voq;
  logic                     status_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  NUM_UNICAST-1:0] request_flags;
  logic [  NUM_UNICAST-1:0] status_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  ats_fi_voq_sched_set #(
      .N   (NUM_UNICAST),
      .SETS(1)
  ) u_request_changed (
      .clk       (clk),
      .rst_n     (rst_n),
      .set_valid (request_changed_valid),
      .set_index (changed_voq),
      .pick_valid(request_pick_valid),
      .pick_index(request_pick_voq),
      .pick_take (request_take),
      .flags     (request_flags)
  );

  ats_fi_voq_sched_set #(
      .N   (NUM_UNICAST),
      .SETS(2)
  ) u_status_changed (
      .clk       (clk),
      .rst_n     (rst_n),
      .set_valid ({exhaust_valid, status_changed_valid}),
      .set_index ({exhaust_voq, changed_voq}),
      .pick_valid(status_pick_valid),
      .pick_index(status_pick_voq),
      .pick_take (status_take),
      .flags     (status_flags)
  );

  // The sweep visits every REQUEST and STATUS item at the paced rate, with
  // the destination in the low bits and counted from the next node, so the
  // sweeps of all FIs address different destinations at any one time
  logic [ITEM_WIDTH-1:0] sweep_q;
  logic [ITEM_WIDTH-1:0] sweep_next;
  logic [UNICAST_WIDTH-1:0] sweep_item_voq;
  logic sweep_item_status;
  logic sweep_item_in_range;
  logic [UNICAST_WIDTH-1:0] sweep_voq_q;
  logic sweep_status_q;
  logic sweep_in_range_q;
  logic sweep_turn_q;
  logic sweep_used;
  logic sweep_advance;
  logic sweep_due;
  logic sweep_behind;

  always_comb begin
    logic [SWEEP_DEST_WIDTH-1:0] dest;
    logic [CLASS_WIDTH-1:0] item_class;
    sweep_next = sweep_advance ? sweep_q + 1'b1 : sweep_q;
    dest = sweep_next[SWEEP_DEST_WIDTH-1:0] + node_id[SWEEP_DEST_WIDTH-1:0] + 1'b1;
    item_class = sweep_next[ITEM_WIDTH-1-:CLASS_WIDTH];
    sweep_item_voq = UNICAST_WIDTH'({dest, item_class});
    sweep_item_status = sweep_next[SWEEP_DEST_WIDTH];
    sweep_item_in_range = (32'(dest) < NUM_FI);
  end

  assign sweep_used = sweep_in_range_q && (report_valid[sweep_voq_q] || seq_valid[sweep_voq_q]);

  ats_fi_refresh_pace #(
      .STEP_WIDTH(ITEM_WIDTH)
  ) u_pace (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (1'b1),
      .refresh_interval(refresh_interval),
      .step            (sweep_advance),
      .due             (sweep_due),
      .behind          (sweep_behind)
  );

  // ---------------------------------------------------------------------------
  // Choice (B0) and build (B1)
  // ---------------------------------------------------------------------------
  logic                                     out_valid;
  logic           [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic                                     room;
  pick_e                                    pick;
  logic           [      UNICAST_WIDTH-1:0] pick_voq;
  logic                                     sweep_report_hit;
  logic                                     sweep_seq_hit;
  logic                                     request_report_hit;
  logic                                     request_seq_hit;
  logic                                     status_report_hit;
  logic                                     status_seq_hit;
  logic                                     pick_report_hit;
  logic                                     pick_seq_hit;
  logic                                     build_valid_q;
  pick_e                                    build_pick_q;
  logic           [      UNICAST_WIDTH-1:0] build_voq_q;
  discard_entry_t                           build_discard_q;
  logic                                     build_report_known;
  logic                                     build_seq_known;
  logic                                     report_bypass_q;
  logic           [       REPORT_WIDTH-1:0] report_bypass_data_q;
  logic                                     seq_bypass_q;
  logic           [          SEQ_WIDTH-1:0] seq_bypass_data_q;
  logic           [       REPORT_WIDTH-1:0] report_rdata;
  logic           [          SEQ_WIDTH-1:0] seq_rdata;
  logic           [       REPORT_WIDTH-1:0] report;
  logic           [          SEQ_WIDTH-1:0] next_seq;
  addr_entry_t                              body;
  ctrl_entry_t                              built;

  assign room = (int'(out_count) + int'(build_valid_q)) < OUT_DEPTH;

  // Compare this cycle's writes with every candidate before the choice, so
  // that the read enables do not wait for the chosen VOQ, whose net drives
  // the address pins of both tables
  assign sweep_report_hit = report_write_valid && report_write_voq == sweep_voq_q;
  assign sweep_seq_hit = seq_write_valid && seq_write_voq == sweep_voq_q;
  assign request_report_hit = report_write_valid && report_write_voq == request_pick_voq;
  assign request_seq_hit = seq_write_valid && seq_write_voq == request_pick_voq;
  assign status_report_hit = report_write_valid && report_write_voq == status_pick_voq;
  assign status_seq_hit = seq_write_valid && seq_write_voq == status_pick_voq;

  // Discards first, then changed entries, with the sweep taking every other
  // slot while a step is due and every slot while it lags its pace
  always_comb begin
    pick            = PICK_NONE;
    pick_voq        = sweep_voq_q;
    pick_report_hit = sweep_report_hit;
    pick_seq_hit    = sweep_seq_hit;
    discard_pop     = 1'b0;
    request_take  = 1'b0;
    status_take   = 1'b0;
    sweep_advance = 1'b0;
    if (room) begin
      if (discard_out_valid) begin
        pick        = PICK_DISCARD;
        discard_pop = 1'b1;
      end else if (sweep_due &&
                   (sweep_turn_q || sweep_behind || !(request_pick_valid || status_pick_valid))) begin
        sweep_advance = 1'b1;
        if (sweep_used) pick = sweep_status_q ? PICK_STATUS : PICK_REQUEST;
      end else if (request_pick_valid) begin
        pick            = PICK_REQUEST;
        pick_voq        = request_pick_voq;
        pick_report_hit = request_report_hit;
        pick_seq_hit    = request_seq_hit;
        request_take    = 1'b1;
      end else if (status_pick_valid) begin
        pick            = PICK_STATUS;
        pick_voq        = status_pick_voq;
        pick_report_hit = status_report_hit;
        pick_seq_hit    = status_seq_hit;
        status_take     = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q          <= '0;
      sweep_voq_q      <= '0;
      sweep_status_q   <= 1'b0;
      sweep_in_range_q <= 1'b0;
      sweep_turn_q     <= 1'b0;
    end else begin
      sweep_q          <= sweep_next;
      sweep_voq_q      <= sweep_item_voq;
      sweep_status_q   <= sweep_item_status;
      sweep_in_range_q <= sweep_item_in_range;
      if (room) sweep_turn_q <= !sweep_advance;
    end
  end

  // Totals as last written, read with a bypass of this cycle's write
  ats_ram_1r1w #(
      .DATA_WIDTH(REPORT_WIDTH),
      .DEPTH     (NUM_UNICAST)
  ) u_report (
      .clk    (clk),
      .rd_en  (pick != PICK_NONE && !pick_report_hit),
      .rd_addr(pick_voq),
      .rd_data(report_rdata),
      .wr_en  (report_write_valid),
      .wr_addr(report_write_voq),
      .wr_data({report_req_total, report_seg_end, report_ret_total})
  );

  ats_ram_1r1w #(
      .DATA_WIDTH(SEQ_WIDTH),
      .DEPTH     (NUM_UNICAST)
  ) u_next_seq (
      .clk    (clk),
      .rd_en  (pick != PICK_NONE && !pick_seq_hit),
      .rd_addr(pick_voq),
      .rd_data(seq_rdata),
      .wr_en  (seq_write_valid),
      .wr_addr(seq_write_voq),
      .wr_data(seq_write_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid_q <= 1'b0;
    end else begin
      build_valid_q <= (pick != PICK_NONE);
    end
  end

  always_ff @(posedge clk) begin
    if (pick != PICK_NONE) begin
      build_pick_q <= pick;
      build_voq_q <= pick_voq;
      build_discard_q <= discard_head;
      report_bypass_q <= pick_report_hit;
      report_bypass_data_q <= {report_req_total, report_seg_end, report_ret_total};
      seq_bypass_q <= pick_seq_hit;
      seq_bypass_data_q <= seq_write_next;
    end
  end

  // A total written since the choice has set its flag by now, so the flags are
  // looked up here rather than at the choice
  assign build_report_known = report_valid[build_voq_q] || report_bypass_q;
  assign build_seq_known = seq_valid[build_voq_q] || seq_bypass_q;
  assign report = !build_report_known ? '0 : report_bypass_q ? report_bypass_data_q : report_rdata;
  assign next_seq = !build_seq_known ? '0 : seq_bypass_q ? seq_bypass_data_q : seq_rdata;

  // The three flag bits are kept for the session restart and sent as zero
  always_comb begin
    body               = '0;
    body.src_fi        = node_id;
    body.dst_fi        = FI_ID_WIDTH'(build_voq_q >> CLASS_WIDTH);
    body.traffic_class = build_voq_q[CLASS_WIDTH-1:0];
    body.flags         = '0;
    built              = '0;
    case (build_pick_q)
      PICK_DISCARD: begin
        discard_payload_t payload;
        payload            = '0;
        payload.seq_a      = build_discard_q.seq_a;
        payload.seq_b      = build_discard_q.seq_b;
        payload.b_valid    = build_discard_q.b_valid;
        body.dst_fi        = build_discard_q.dst_fi;
        body.traffic_class = build_discard_q.traffic_class;
        body.payload       = payload;
        built.entry_type   = ENTRY_DISCARD;
      end
      PICK_REQUEST: begin
        request_payload_t payload;
        payload           = '0;
        payload.req_total = report[3*CNT-1:2*CNT];
        payload.seg_end   = report[2*CNT-1:CNT];
        body.payload      = payload;
        built.entry_type  = ENTRY_REQUEST;
      end
      default: begin
        status_payload_t payload;
        payload           = '0;
        payload.ret_total = report[CNT-1:0];
        payload.next_seq  = next_seq;
        body.payload      = payload;
        built.entry_type  = ENTRY_STATUS;
      end
    endcase
    built.body = body;
  end

  ats_fifo_flop #(
      .WIDTH(ENTRY_WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (build_valid_q),
      .in_ready (out_in_ready),
      .in_data  (built),
      .out_valid(out_valid),
      .out_ready(entry_ready),
      .out_data (entry),
      .count    (out_count)
  );

  assign entry_valid = out_valid;

endmodule
