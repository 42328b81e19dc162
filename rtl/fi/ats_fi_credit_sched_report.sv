// Credit scheduler grant entries

module ats_fi_credit_sched_report
  import ats_pkg::*;
  import ats_fi_credit_sched_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_FLOWS = NUM_FI * NUM_CLASSES,
    parameter int FLOW_WIDTH = $clog2(NUM_FLOWS)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Only the node number and refresh interval are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fi_cfg_t                      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         enable,
    input  logic                         init_valid,
    input  logic        [FLOW_WIDTH-1:0] init_flow,
    // flow that reaches the decision next
    input  logic                         decide_next_valid,
    input  logic        [FLOW_WIDTH-1:0] decide_next_flow,
    // new grant totals
    input  logic                         grant_wr_valid,
    input  logic                         grant_wr_flush,
    input  logic        [FLOW_WIDTH-1:0] grant_wr_flow,
    input  logic        [       CNT-1:0] grant_wr_total,
    // grant entries to the hub
    output logic                         credit_hub_entry_valid,
    output ctrl_entry_t                  credit_hub_entry,
    input  logic                         credit_hub_entry_ready
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_WIDTH = $clog2(OUT_DEPTH + 1);
  localparam int CHANGED_COUNT_WIDTH = $clog2(NUM_FLOWS + 1);
  localparam int SOURCE_WIDTH = (NUM_FI > 1) ? $clog2(NUM_FI) : 1;
  localparam int SWEEP_WIDTH = SOURCE_WIDTH + CLASS_WIDTH;

  logic        [          NUM_FLOWS-1:0] live_q;
  logic        [          NUM_FLOWS-1:0] queued_q;

  logic                                  changed_valid;
  logic        [         FLOW_WIDTH-1:0] changed_flow;
  logic                                  changed_pop;
  logic                                  changed_push;
  logic                                  changed_in_ready;
  logic        [CHANGED_COUNT_WIDTH-1:0] changed_count;
  logic                                  direct_valid_q;
  logic        [         FLOW_WIDTH-1:0] direct_flow_q;
  logic                                  direct_load;
  logic                                  direct_pop;
  logic                                  fifo_push;
  logic                                  fifo_valid;
  logic        [         FLOW_WIDTH-1:0] fifo_flow;
  logic                                  fifo_pop;

  logic        [        SWEEP_WIDTH-1:0] sweep_q;
  logic        [        SWEEP_WIDTH-1:0] sweep_next;
  logic        [         FLOW_WIDTH-1:0] sweep_item_flow;
  logic                                  sweep_item_in_range;
  logic        [         FLOW_WIDTH-1:0] sweep_flow_q;
  logic                                  sweep_in_range_q;
  logic                                  sweep_turn_q;
  logic                                  sweep_due;
  logic                                  sweep_behind;
  logic                                  sweep_step;
  logic                                  sweep_send;

  logic                                  space;
  logic                                  issue;
  logic        [         FLOW_WIDTH-1:0] issue_flow;
  logic                                  issue_collides;
  logic                                  rd_valid_q;
  logic                                  rd_bypass_q;
  logic        [         FLOW_WIDTH-1:0] rd_flow_q;
  logic        [                CNT-1:0] rd_bypass_total_q;
  logic        [                CNT-1:0] ram_rd_data;
  logic        [                CNT-1:0] rd_total;

  ctrl_entry_t                           out_entry;
  logic                                  out_in_ready;
  logic        [    OUT_COUNT_WIDTH-1:0] out_count;

  // Flows with a grant to repeat, and flows changed since they were last sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q   <= '0;
      queued_q <= '0;
    end else begin
      logic [NUM_FLOWS-1:0] live;
      logic [NUM_FLOWS-1:0] queued;
      live   = live_q;
      queued = queued_q;
      if (changed_pop) queued[changed_flow] = 1'b0;
      if (changed_push) queued[grant_wr_flow] = 1'b1;
      if (grant_wr_valid) live[grant_wr_flow] = !grant_wr_flush;
      if (live != live_q) live_q <= live;
      if (queued != queued_q) queued_q <= queued;
    end
  end

  // A flow is queued once however often it changes before it is sent. Whether
  // the flow that reaches the decision next is queued is looked up a cycle
  // early, as its bit will stand after this cycle, because a lookup by the
  // decided flow sat ahead of the set's write and missed the clock.
  logic decide_queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_queued_q <= 1'b0;
    end else if (decide_next_valid) begin
      decide_queued_q <= (queued_q[decide_next_flow] &&
          !(changed_pop && changed_flow == decide_next_flow)) ||
          (changed_push && grant_wr_flow == decide_next_flow);
    end
  end

  assign changed_push = grant_wr_valid && !decide_queued_q;

  // Hold a changed flow in a register of its own while the FIFO is empty, so
  // that it can be sent in the next cycle. The FIFO takes three cycles to
  // pass a flow. The register is always older than the FIFO's contents.
  assign direct_pop = changed_pop && direct_valid_q;
  assign direct_load = changed_push && changed_count == '0 && (!direct_valid_q || direct_pop);
  assign fifo_push = changed_push && !direct_load;
  assign fifo_pop = changed_pop && !direct_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_valid_q <= 1'b0;
    end else begin
      if (direct_load || direct_pop) direct_valid_q <= direct_load;
    end
  end

  always_ff @(posedge clk) begin
    if (direct_load) direct_flow_q <= grant_wr_flow;
  end

  ats_fifo_ram #(
      .WIDTH(FLOW_WIDTH),
      .DEPTH(NUM_FLOWS)
  ) u_changed (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_push),
      .in_ready (changed_in_ready),
      .in_data  (grant_wr_flow),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_flow),
      .count    (changed_count)
  );

  assign changed_valid = direct_valid_q || fifo_valid;
  assign changed_flow = direct_valid_q ? direct_flow_q : fifo_flow;

  // The sweep visits every flow at the paced rate, sources in the low bits
  // and counted from the next node, so that the sweeps of all FIs address
  // different sources at any one time
  always_comb begin
    logic [SOURCE_WIDTH-1:0] source;
    sweep_next = sweep_step ? sweep_q + 1'b1 : sweep_q;
    source = sweep_next[SOURCE_WIDTH-1:0] + cfg.node_id[SOURCE_WIDTH-1:0] + 1'b1;
    sweep_item_flow = FLOW_WIDTH'({source, sweep_next[SWEEP_WIDTH-1-:CLASS_WIDTH]});
    sweep_item_in_range = (32'(source) < NUM_FI);
  end

  ats_fi_refresh_pace #(
      .STEP_WIDTH(SWEEP_WIDTH)
  ) u_pace (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .refresh_interval(cfg.refresh_interval),
      .step            (sweep_step),
      .due             (sweep_due),
      .behind          (sweep_behind)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q          <= '0;
      sweep_flow_q     <= '0;
      sweep_in_range_q <= 1'b0;
      sweep_turn_q     <= 1'b0;
    end else begin
      sweep_q          <= sweep_next;
      sweep_flow_q     <= sweep_item_flow;
      sweep_in_range_q <= sweep_item_in_range;
      if (sweep_step || changed_pop) sweep_turn_q <= changed_pop;
    end
  end

  // Changed flows first, but a due step takes every other slot, and every
  // slot while the sweep lags its pace
  assign space = (32'(out_count) + 32'(rd_valid_q)) < OUT_DEPTH;
  assign sweep_step = enable && space && sweep_due && (!changed_valid || sweep_turn_q || sweep_behind);
  assign sweep_send = sweep_step && sweep_in_range_q && live_q[sweep_flow_q];
  assign changed_pop = enable && space && changed_valid && !sweep_step;
  assign issue = changed_pop || sweep_send;
  assign issue_flow = changed_pop ? changed_flow : sweep_flow_q;

  // Read the grant total, or take the one written in the same cycle
  assign issue_collides = grant_wr_valid && grant_wr_flow == issue_flow;

  ats_ram_1r1w #(
      .DATA_WIDTH(CNT),
      .DEPTH     (NUM_FLOWS)
  ) u_grant_total (
      .clk    (clk),
      .rd_en  (issue && !issue_collides),
      .rd_addr(issue_flow),
      .rd_data(ram_rd_data),
      .wr_en  (init_valid || grant_wr_valid),
      .wr_addr(init_valid ? init_flow : grant_wr_flow),
      .wr_data(init_valid ? '0 : grant_wr_total)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      rd_flow_q         <= issue_flow;
      rd_bypass_q       <= issue_collides;
      rd_bypass_total_q <= grant_wr_total;
    end
  end

  // Build the entry
  assign rd_total = rd_bypass_q ? rd_bypass_total_q : ram_rd_data;

  always_comb begin
    addr_entry_t    body;
    grant_payload_t payload;
    payload = '{reserved: '0, grant_total: rd_total};
    body = '{
        dst_fi: FI_ID_WIDTH'(rd_flow_q[FLOW_WIDTH-1:CLASS_WIDTH]),
        src_fi: cfg.node_id,
        traffic_class: rd_flow_q[CLASS_WIDTH-1:0],
        flags: '0,
        payload: ENTRY_PAYLOAD_WIDTH'(payload)
    };
    out_entry = '{entry_type: ENTRY_GRANT, body: ENTRY_BODY_WIDTH'(body)};
  end

  ats_fifo_flop #(
      .WIDTH($bits(ctrl_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_valid_q),
      .in_ready (out_in_ready),
      .in_data  (out_entry),
      .out_valid(credit_hub_entry_valid),
      .out_ready(credit_hub_entry_ready),
      .out_data (credit_hub_entry),
      .count    (out_count)
  );

  // Space is reserved at the issue and the queue never refuses
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  assign unused_ready = out_in_ready ^ changed_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
