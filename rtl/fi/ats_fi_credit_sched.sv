// FI egress credit scheduler

module ats_fi_credit_sched
  import ats_pkg::*;
  import ats_fi_credit_sched_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  fi_cfg_t                                                 cfg,
    // plane links of this FI that are UP
    input  logic            [ NUM_PLANES-1:0]                       link_up,
    // request, status and discard entries
    input  logic                                                    hub_credit_entry_valid,
    input  ctrl_entry_t                                             hub_credit_entry,
    // credit ends and unicast occupancy of the egress
    input  logic                                                    egress_credit_end_valid,
    input  credit_end_t                                             egress_credit_end,
    input  logic            [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] egress_credit_occupancy,
    // grant entries
    output logic                                                    credit_hub_entry_valid,
    output ctrl_entry_t                                             credit_hub_entry,
    input  logic                                                    credit_hub_entry_ready,
    // source reports for the resequencer
    output logic                                                    credit_reseq_status_valid,
    output source_status_t                                          credit_reseq_status,
    output logic                                                    credit_reseq_discard_valid,
    output source_discard_t                                         credit_reseq_discard,
    // source weight table
    input  logic                                                    table_req_valid,
    input  table_req_t                                              table_req,
    output logic                                                    table_req_ready,
    output logic                                                    table_rsp_valid,
    output table_rsp_t                                              table_rsp,
    // drop the flows of one source and reclaim its credit
    input  logic                                                    flush_valid,
    input  logic            [FI_ID_WIDTH-1:0]                       flush_source,
    output logic                                                    flush_ready,
    // status
    output logic                                                    init_done,
    output logic                                                    entry_dropped,
    output logic                                                    conservation_error
);

  localparam int NUM_FLOWS = NUM_FI * NUM_CLASSES;
  localparam int FLOW_WIDTH = $clog2(NUM_FLOWS);
  localparam int SOURCE_WIDTH = (NUM_FI > 1) ? $clog2(NUM_FI) : 1;
  localparam logic [FLOW_WIDTH-1:0] LAST_FLOW = FLOW_WIDTH'(NUM_FLOWS - 1);
  // Cycles for a check already past the pick to leave the grant path
  localparam logic [3:0] FLUSH_DRAIN = 4'd5;

  typedef enum logic [1:0] {
    FLUSH_IDLE = 2'd0,
    FLUSH_DRAIN_ST = 2'd1,
    FLUSH_CLEAR = 2'd2,
    FLUSH_END = 2'd3
  } flush_state_e;

  logic                                             init_active_q;
  logic          [  FLOW_WIDTH-1:0]                 init_flow_q;
  logic                                             enable;

  flush_state_e                                     flush_state_q;
  logic          [SOURCE_WIDTH-1:0]                 flush_source_q;
  logic          [             3:0]                 flush_count_q;
  logic          [      NUM_FI-1:0]                 frozen_q;
  logic                                             flush_op_valid;
  logic          [  FLOW_WIDTH-1:0]                 flush_op_flow;
  logic                                             flush_select;
  logic          [      NUM_FI-1:0]                 flush_sources;

  logic                                             table_take;
  logic                                             table_hit;
  logic                                             table_op_q;
  logic                                             table_write_q;
  logic                                             table_hit_q;
  logic          [  FLOW_WIDTH-1:0]                 table_flow_q;
  logic          [WEIGHT_WIDTH-1:0]                 table_wdata_q;
  logic                                             table_rsp_valid_q;
  logic                                             table_rsp_write_q;
  logic                                             table_rsp_hit_q;
  logic          [WEIGHT_WIDTH-1:0]                 table_rsp_wdata_q;

  logic                                             weight_rd_en;
  logic          [  FLOW_WIDTH-1:0]                 weight_rd_flow_q;
  logic          [WEIGHT_WIDTH-1:0]                 weight_rd_data;

  // Entry path to the others
  logic                                             grant_taken_rd_en;
  logic          [  FLOW_WIDTH-1:0]                 grant_taken_rd_flow;
  credit_taken_t                                    grant_taken_rd_data;
  logic                                             taken_wr_valid;
  logic          [  FLOW_WIDTH-1:0]                 taken_wr_flow;
  credit_taken_t                                    taken_wr_data;
  logic                                             request_update_valid;
  logic          [  FLOW_WIDTH-1:0]                 request_update_flow;
  logic                                             return_valid;
  logic          [ CLASS_WIDTH-1:0]                 return_class;
  logic          [  FLOW_WIDTH-1:0]                 return_flow;
  logic          [         CNT-1:0]                 return_amount;

  // End path to the grant path
  logic                                             grant_ended_rd_en;
  logic          [  FLOW_WIDTH-1:0]                 grant_ended_rd_flow;
  logic          [         CNT-1:0]                 grant_ended_rd_data;
  logic                                             ended_wr_valid;
  logic          [  FLOW_WIDTH-1:0]                 ended_wr_flow;
  logic                                             ended_next_valid;
  logic          [  FLOW_WIDTH-1:0]                 ended_next_flow;
  logic          [         CNT-1:0]                 ended_wr_data;
  logic                                             release_valid;
  logic          [ CLASS_WIDTH-1:0]                 release_class;
  logic          [  FLOW_WIDTH-1:0]                 release_flow;

  // Selection and grant path
  logic                                             pick_valid;
  logic          [  FLOW_WIDTH-1:0]                 pick_flow;
  logic                                             pick_take;
  logic          [  FLOW_WIDTH-1:0]                 check_flow;
  logic                                             check_eligible;
  logic                                             decide_next_valid;
  logic          [  FLOW_WIDTH-1:0]                 decide_next_flow;
  logic                                             decide_fresh;
  logic                                             update_valid;
  logic          [  FLOW_WIDTH-1:0]                 update_flow;
  logic                                             update_clear_pending;
  logic                                             update_clear_active;
  logic                                             update_clear_fresh;
  logic                                             update_set_active;
  logic                                             update_park;
  logic                                             dest_hold_valid;
  logic          [  FLOW_WIDTH-1:0]                 dest_hold_flow;
  logic          [ NUM_CLASSES-1:0]                 class_hold_valid;
  logic          [ NUM_CLASSES-1:0][FLOW_WIDTH-1:0] class_hold_flow;
  logic          [ NUM_CLASSES-1:0]                 class_wake;
  logic                                             limit_wake;
  logic                                             update_granted;
  logic                                             round_start;
  logic                                             grant_wr_valid;
  logic          [  FLOW_WIDTH-1:0]                 grant_wr_flow;
  logic          [         CNT-1:0]                 grant_wr_total;
  logic                                             grant_wr_flush;

  // Initialization sweep over every flow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_flow_q   <= '0;
    end else begin
      if (init_active_q) begin
        init_flow_q <= init_flow_q + 1'b1;
        if (init_flow_q == LAST_FLOW) init_active_q <= 1'b0;
      end
    end
  end

  assign enable = !init_active_q;
  assign init_done = enable;

  // Source weight table. An accepted command holds the pick for one cycle,
  // so the weight read of the grant path never meets it.
  assign table_req_ready = enable && flush_state_q == FLUSH_IDLE;
  assign table_take = table_req_valid && table_req_ready;
  assign table_hit = table_req.table_id == TABLE_SOURCE_WEIGHT && table_req.index < 16'(NUM_FLOWS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_op_q        <= 1'b0;
      table_rsp_valid_q <= 1'b0;
    end else begin
      table_op_q        <= table_take;
      table_rsp_valid_q <= table_op_q;
    end
  end

  always_ff @(posedge clk) begin
    if (table_take) begin
      table_write_q <= table_req.write;
      table_hit_q   <= table_hit;
      table_flow_q  <= FLOW_WIDTH'(table_req.index);
      table_wdata_q <= table_req.wdata[WEIGHT_WIDTH-1:0];
    end
    if (table_op_q) begin
      table_rsp_write_q <= table_write_q;
      table_rsp_hit_q   <= table_hit_q;
      table_rsp_wdata_q <= table_wdata_q;
    end
  end

  // Register the weight read address here, with the table ahead of a pick,
  // because the grant path's own flow register fans out too widely to also
  // address the weight read in one cycle
  always_ff @(posedge clk) begin
    if (table_take) begin
      weight_rd_flow_q <= FLOW_WIDTH'(table_req.index);
    end else if (flush_op_valid || pick_take) begin
      weight_rd_flow_q <= flush_op_valid ? flush_op_flow : pick_flow;
    end
  end

  ats_ram_1r1w #(
      .DATA_WIDTH(WEIGHT_WIDTH),
      .DEPTH     (NUM_FLOWS)
  ) u_weight (
      .clk    (clk),
      .rd_en  (table_op_q ? (table_hit_q && !table_write_q) : weight_rd_en),
      .rd_addr(weight_rd_flow_q),
      .rd_data(weight_rd_data),
      .wr_en  (init_active_q || (table_op_q && table_hit_q && table_write_q)),
      .wr_addr(init_active_q ? init_flow_q : table_flow_q),
      .wr_data(init_active_q ? WEIGHT_WIDTH'(1) : table_wdata_q)
  );

  assign table_rsp_valid = table_rsp_valid_q;
  always_comb begin
    table_rsp = '0;
    if (table_rsp_hit_q) begin
      table_rsp.rdata[WEIGHT_WIDTH-1:0] = table_rsp_write_q ? table_rsp_wdata_q : weight_rd_data;
    end
  end

  // Flush: freeze the source, let its checks drain, then clear its flows
  assign flush_ready = enable && flush_state_q == FLUSH_IDLE && !table_op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state_q  <= FLUSH_IDLE;
      flush_source_q <= '0;
      flush_count_q  <= '0;
      frozen_q       <= '0;
    end else begin
      case (flush_state_q)
        FLUSH_IDLE: begin
          if (flush_valid && flush_ready && 32'(flush_source) < NUM_FI) begin
            flush_state_q <= FLUSH_DRAIN_ST;
            flush_source_q <= SOURCE_WIDTH'(flush_source);
            flush_count_q <= '0;
            frozen_q[SOURCE_WIDTH'(flush_source)] <= 1'b1;
          end
        end
        FLUSH_DRAIN_ST: begin
          flush_count_q <= flush_count_q + 1'b1;
          if (flush_count_q == FLUSH_DRAIN) begin
            flush_state_q <= FLUSH_CLEAR;
            flush_count_q <= '0;
          end
        end
        FLUSH_CLEAR: begin
          flush_count_q <= flush_count_q + 1'b1;
          if (flush_count_q == 4'(NUM_CLASSES - 1)) begin
            flush_state_q <= FLUSH_END;
            flush_count_q <= '0;
          end
        end
        FLUSH_END: begin
          flush_count_q <= flush_count_q + 1'b1;
          if (flush_count_q == FLUSH_DRAIN) begin
            flush_state_q <= FLUSH_IDLE;
            frozen_q[flush_source_q] <= 1'b0;
          end
        end
        default: flush_state_q <= FLUSH_IDLE;
      endcase
    end
  end

  assign flush_op_valid = flush_state_q == FLUSH_CLEAR;
  assign flush_op_flow  = FLOW_WIDTH'({flush_source_q, flush_count_q[CLASS_WIDTH-1:0]});
  assign flush_select   = flush_state_q == FLUSH_END && flush_count_q == '0;
  always_comb begin
    flush_sources = '0;
    flush_sources[flush_source_q] = 1'b1;
  end

  ats_fi_credit_sched_entry #(
      .NUM_FI(NUM_FI)
  ) u_entry (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .enable                    (enable),
      .frozen                    (frozen_q),
      .clear_valid               (init_active_q || flush_op_valid),
      .clear_flow                (init_active_q ? init_flow_q : flush_op_flow),
      .hub_credit_entry_valid    (hub_credit_entry_valid),
      .hub_credit_entry          (hub_credit_entry),
      .grant_taken_rd_en         (grant_taken_rd_en),
      .grant_taken_rd_flow       (grant_taken_rd_flow),
      .grant_taken_rd_data       (grant_taken_rd_data),
      .taken_wr_valid            (taken_wr_valid),
      .taken_wr_flow             (taken_wr_flow),
      .taken_wr_data             (taken_wr_data),
      .request_update_valid      (request_update_valid),
      .request_update_flow       (request_update_flow),
      .return_valid              (return_valid),
      .return_class              (return_class),
      .return_flow               (return_flow),
      .return_amount             (return_amount),
      .credit_reseq_status_valid (credit_reseq_status_valid),
      .credit_reseq_status       (credit_reseq_status),
      .credit_reseq_discard_valid(credit_reseq_discard_valid),
      .credit_reseq_discard      (credit_reseq_discard),
      .entry_dropped             (entry_dropped)
  );

  ats_fi_credit_sched_end #(
      .NUM_FI(NUM_FI)
  ) u_end (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .enable                 (enable),
      .clear_valid            (init_active_q),
      .clear_flow             (init_flow_q),
      .egress_credit_end_valid(egress_credit_end_valid),
      .egress_credit_end      (egress_credit_end),
      .grant_ended_rd_en      (grant_ended_rd_en),
      .grant_ended_rd_flow    (grant_ended_rd_flow),
      .grant_ended_rd_data    (grant_ended_rd_data),
      .ended_wr_valid         (ended_wr_valid),
      .ended_wr_flow          (ended_wr_flow),
      .ended_next_valid       (ended_next_valid),
      .ended_next_flow        (ended_next_flow),
      .ended_wr_data          (ended_wr_data),
      .release_valid          (release_valid),
      .release_class          (release_class),
      .release_flow           (release_flow)
  );

  ats_fi_credit_sched_select #(
      .NUM_FI(NUM_FI)
  ) u_select (
      .clk                 (clk),
      .rst_n               (rst_n),
      .frozen              (frozen_q),
      .request_update_valid(request_update_valid),
      .request_update_flow (request_update_flow),
      .update_valid        (update_valid),
      .update_flow         (update_flow),
      .update_clear_pending(update_clear_pending),
      .update_clear_active (update_clear_active),
      .update_clear_fresh  (update_clear_fresh),
      .update_set_active   (update_set_active),
      .update_park         (update_park),
      .dest_hold_valid     (dest_hold_valid),
      .dest_hold_flow      (dest_hold_flow),
      .class_hold_valid    (class_hold_valid),
      .class_hold_flow     (class_hold_flow),
      .class_wake          (class_wake),
      .limit_wake          (limit_wake),
      .end_wake_valid      (release_valid),
      .end_wake_flow       (release_flow),
      .return_wake_valid   (return_valid),
      .return_wake_flow    (return_flow),
      .flush_valid         (flush_select),
      .flush_sources       (flush_sources),
      .pick_valid          (pick_valid),
      .pick_flow           (pick_flow),
      .pick_take           (pick_take),
      .check_flow          (check_flow),
      .check_eligible      (check_eligible),
      .decide_next_valid   (decide_next_valid),
      .decide_next_flow    (decide_next_flow),
      .decide_fresh        (decide_fresh),
      .round_start         (round_start)
  );

  ats_fi_credit_sched_grant #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_grant (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .enable                 (enable),
      .link_up                (link_up),
      .init_valid             (init_active_q),
      .init_flow              (init_flow_q),
      .pick_valid             (pick_valid),
      .pick_flow              (pick_flow),
      .pick_take              (pick_take),
      .bubble                 (table_take),
      .flush_op_valid         (flush_op_valid),
      .flush_op_flow          (flush_op_flow),
      .check_flow             (check_flow),
      .check_eligible         (check_eligible),
      .decide_next_valid      (decide_next_valid),
      .decide_next_flow       (decide_next_flow),
      .decide_fresh           (decide_fresh),
      .update_valid           (update_valid),
      .update_flow            (update_flow),
      .update_clear_pending   (update_clear_pending),
      .update_clear_active    (update_clear_active),
      .update_clear_fresh     (update_clear_fresh),
      .update_set_active      (update_set_active),
      .update_park            (update_park),
      .update_granted         (update_granted),
      .dest_hold_valid        (dest_hold_valid),
      .dest_hold_flow         (dest_hold_flow),
      .class_hold_valid       (class_hold_valid),
      .class_hold_flow        (class_hold_flow),
      .class_wake             (class_wake),
      .limit_wake             (limit_wake),
      .taken_rd_en            (grant_taken_rd_en),
      .taken_rd_flow          (grant_taken_rd_flow),
      .taken_rd_data          (grant_taken_rd_data),
      .taken_wr_valid         (taken_wr_valid),
      .taken_wr_flow          (taken_wr_flow),
      .taken_wr_data          (taken_wr_data),
      .ended_rd_en            (grant_ended_rd_en),
      .ended_rd_flow          (grant_ended_rd_flow),
      .ended_rd_data          (grant_ended_rd_data),
      .ended_wr_valid         (ended_wr_valid),
      .ended_wr_flow          (ended_wr_flow),
      .ended_next_valid       (ended_next_valid),
      .ended_next_flow        (ended_next_flow),
      .ended_wr_data          (ended_wr_data),
      .weight_rd_en           (weight_rd_en),
      .weight_rd_data         (weight_rd_data),
      .return_valid           (return_valid),
      .return_class           (return_class),
      .return_amount          (return_amount),
      .release_valid          (release_valid),
      .release_class          (release_class),
      .egress_credit_occupancy(egress_credit_occupancy),
      .grant_wr_valid         (grant_wr_valid),
      .grant_wr_flow          (grant_wr_flow),
      .grant_wr_total         (grant_wr_total),
      .grant_wr_flush         (grant_wr_flush),
      .count_underflow        (conservation_error)
  );

  ats_fi_credit_sched_report #(
      .NUM_FI(NUM_FI)
  ) u_report (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .enable                (enable),
      .init_valid            (init_active_q),
      .init_flow             (init_flow_q),
      .decide_next_valid     (decide_next_valid),
      .decide_next_flow      (decide_next_flow),
      .grant_wr_valid        (grant_wr_valid),
      .grant_wr_flush        (grant_wr_flush),
      .grant_wr_flow         (grant_wr_flow),
      .grant_wr_total        (grant_wr_total),
      .credit_hub_entry_valid(credit_hub_entry_valid),
      .credit_hub_entry      (credit_hub_entry),
      .credit_hub_entry_ready(credit_hub_entry_ready)
  );

  // Debug-only tap, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_taps;
  assign unused_taps = ^{round_start, update_granted};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
