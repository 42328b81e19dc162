// Credit scheduler entry path

module ats_fi_credit_sched_entry
  import ats_pkg::*;
  import ats_fi_credit_sched_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_FLOWS = NUM_FI * NUM_CLASSES,
    parameter int FLOW_WIDTH = $clog2(NUM_FLOWS)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     enable,
    input  logic            [            NUM_FI-1:0] frozen,
    // zero one flow (initialization and flush), taking the slot of an entry
    input  logic                                     clear_valid,
    input  logic            [        FLOW_WIDTH-1:0] clear_flow,
    // entries from the hub
    input  logic                                     hub_credit_entry_valid,
    input  ctrl_entry_t                              hub_credit_entry,
    // copy of the taken counts for the grant path
    input  logic                                     grant_taken_rd_en,
    input  logic            [        FLOW_WIDTH-1:0] grant_taken_rd_flow,
    output credit_taken_t                            grant_taken_rd_data,
    output logic                                     taken_wr_valid,
    output logic            [        FLOW_WIDTH-1:0] taken_wr_flow,
    output credit_taken_t                            taken_wr_data,
    // request totals moved, returned credit
    output logic                                     request_update_valid,
    output logic            [        FLOW_WIDTH-1:0] request_update_flow,
    output logic                                     return_valid,
    output logic            [       CLASS_WIDTH-1:0] return_class,
    output logic            [        FLOW_WIDTH-1:0] return_flow,
    output logic            [CREDIT_COUNT_WIDTH-1:0] return_amount,
    // reports for the resequencer
    output logic                                     credit_reseq_status_valid,
    output source_status_t                           credit_reseq_status,
    output logic                                     credit_reseq_discard_valid,
    output source_discard_t                          credit_reseq_discard,
    // an entry lost to a clear
    output logic                                     entry_dropped
);

  // The hub has already matched the destination, and no flag is defined for
  // these entries yet
  /* verilator lint_off UNUSEDSIGNAL */
  addr_entry_t                                in_body;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       in_source_ok;
  logic                                       in_take;
  logic             [         FLOW_WIDTH-1:0] in_flow;

  logic                                       s1_valid_q;
  entry_type_e                                s1_type_q;
  logic                                       s1_clear_q;
  logic             [         FLOW_WIDTH-1:0] s1_flow_q;
  logic             [        FI_ID_WIDTH-1:0] s1_source_q;
  logic             [        CLASS_WIDTH-1:0] s1_class_q;
  logic             [ENTRY_PAYLOAD_WIDTH-1:0] s1_payload_q;
  logic                                       s1_bypass_q;

  credit_taken_t                              last_data_q;

  credit_taken_t                              ram_rd_data;
  credit_taken_t                              old_taken;
  credit_taken_t                              new_taken;
  logic                                       read_collides;
  logic                                       wr_valid;

  // Reserved payload bits
  /* verilator lint_off UNUSEDSIGNAL */
  request_payload_t                           request;
  status_payload_t                            status;
  discard_payload_t                           discard;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       req_moved;
  logic                                       end_moved;
  logic                                       ret_moved;
  logic                                       seq_moved;

  // Decode the incoming entry
  assign in_body = addr_entry_t'(hub_credit_entry.body);
  assign in_source_ok = (32'(in_body.src_fi) < NUM_FI);
  assign in_flow = FLOW_WIDTH'({in_body.src_fi, in_body.traffic_class});
  assign in_take = enable && hub_credit_entry_valid && in_source_ok && !clear_valid &&
      !frozen[in_body.src_fi[$clog2(
      NUM_FI
  )-1:0]] && (hub_credit_entry.entry_type == ENTRY_REQUEST || hub_credit_entry.entry_type ==
              ENTRY_STATUS || hub_credit_entry.entry_type == ENTRY_DISCARD);
  assign entry_dropped = enable && hub_credit_entry_valid && clear_valid;

  // Read the flow, unless the write of this cycle hits it
  assign read_collides = wr_valid && (taken_wr_flow == in_flow);

  ats_ram_1r1w #(
      .DATA_WIDTH($bits(credit_taken_t)),
      .DEPTH     (NUM_FLOWS)
  ) u_taken (
      .clk    (clk),
      .rd_en  (in_take && !read_collides),
      .rd_addr(in_flow),
      .rd_data(ram_rd_data),
      .wr_en  (wr_valid),
      .wr_addr(taken_wr_flow),
      .wr_data(new_taken)
  );

  // Copy read by the grant path, written together with the first
  ats_ram_1r1w #(
      .DATA_WIDTH($bits(credit_taken_t)),
      .DEPTH     (NUM_FLOWS)
  ) u_taken_copy (
      .clk    (clk),
      .rd_en  (grant_taken_rd_en),
      .rd_addr(grant_taken_rd_flow),
      .rd_data(grant_taken_rd_data),
      .wr_en  (wr_valid),
      .wr_addr(taken_wr_flow),
      .wr_data(new_taken)
  );

  // Stage 1 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_clear_q <= 1'b0;
    end else begin
      s1_valid_q <= in_take || clear_valid;
      s1_clear_q <= clear_valid;
    end
  end

  // Match the write of this cycle here, not the last write in stage 1, because
  // that compare sat ahead of the count checks and missed the clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_bypass_q <= 1'b0;
    end else begin
      if (in_take || clear_valid) begin
        s1_bypass_q <= wr_valid && taken_wr_flow == (clear_valid ? clear_flow : in_flow);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_take || clear_valid) begin
      s1_flow_q    <= clear_valid ? clear_flow : in_flow;
      s1_type_q    <= hub_credit_entry.entry_type;
      s1_source_q  <= in_body.src_fi;
      s1_class_q   <= in_body.traffic_class;
      s1_payload_q <= in_body.payload;
    end
  end

  // Last write, for a read that met it
  always_ff @(posedge clk) begin
    if (wr_valid) last_data_q <= new_taken;
  end

  // Take whatever is ahead of the counts already taken
  assign old_taken = s1_bypass_q ? last_data_q : ram_rd_data;
  assign request = request_payload_t'(s1_payload_q);
  assign status = status_payload_t'(s1_payload_q);
  assign discard = discard_payload_t'(s1_payload_q);

  // Modular "a is ahead of b" over the low width bits, equal to count_ahead
  // and seq_after. It is written as a compare tree, because their subtract
  // synthesized to a ripple chain on this path.
  localparam int TREE_WIDTH = 16;

  function automatic logic ahead_tree(input logic [TREE_WIDTH-1:0] a,
                                      input logic [TREE_WIDTH-1:0] b, input int width);
    logic [TREE_WIDTH-1:0] less;
    logic [TREE_WIDTH-1:0] equal;
    logic different;
    different = 1'b0;
    for (int i = 0; i < TREE_WIDTH; i++) begin
      less[i]   = (i < width - 1) && !a[i] && b[i];
      equal[i]  = (i >= width - 1) || (a[i] == b[i]);
      different = different || ((i < width) && (a[i] != b[i]));
    end
    for (int step = 1; step < TREE_WIDTH; step *= 2) begin
      for (int i = 0; i + step < TREE_WIDTH; i += 2 * step) begin
        less[i]  = less[i+step] || (equal[i+step] && less[i]);
        equal[i] = equal[i+step] && equal[i];
      end
    end
    return different && ((a[width-1] ^ b[width-1]) == less[0]);
  endfunction

  // Compare against the RAM and the last write alike, and pick the result
  // late, because the RAM data arrives late through the macro output hold
  credit_taken_t compare_taken[2];
  logic [1:0] req_ahead;
  logic [1:0] end_ahead;
  logic [1:0] ret_ahead;
  logic [1:0] seq_ahead;

  assign compare_taken[0] = ram_rd_data;
  assign compare_taken[1] = last_data_q;

  always_comb begin
    for (int source = 0; source < 2; source++) begin
      req_ahead[source] = ahead_tree(TREE_WIDTH'(request.req_total),
                                     TREE_WIDTH'(compare_taken[source].req_total), CNT);
      end_ahead[source] =
          ahead_tree(TREE_WIDTH'(request.seg_end), TREE_WIDTH'(compare_taken[source].seg_end), CNT);
      ret_ahead[source] = ahead_tree(TREE_WIDTH'(status.ret_total),
                                     TREE_WIDTH'(compare_taken[source].ret_total), CNT);
      seq_ahead[source] = ahead_tree(TREE_WIDTH'(status.next_seq),
                                     TREE_WIDTH'(compare_taken[source].next_seq), SEQ_WIDTH);
    end
  end

  always_comb begin
    req_moved = 1'b0;
    end_moved = 1'b0;
    ret_moved = 1'b0;
    seq_moved = 1'b0;
    new_taken = old_taken;
    if (s1_clear_q) begin
      new_taken = '0;
    end else if (s1_type_q == ENTRY_REQUEST) begin
      req_moved = req_ahead[s1_bypass_q];
      end_moved = end_ahead[s1_bypass_q];
      if (req_moved) new_taken.req_total = request.req_total;
      if (end_moved) new_taken.seg_end = request.seg_end;
    end else if (s1_type_q == ENTRY_STATUS) begin
      ret_moved = ret_ahead[s1_bypass_q];
      seq_moved = seq_ahead[s1_bypass_q];
      if (ret_moved) new_taken.ret_total = status.ret_total;
      if (seq_moved) new_taken.next_seq = status.next_seq;
    end
  end

  assign wr_valid = s1_valid_q && (s1_clear_q || s1_type_q != ENTRY_DISCARD);
  assign taken_wr_valid = wr_valid;
  assign taken_wr_flow = s1_flow_q;
  assign taken_wr_data = new_taken;

  // Events, registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_update_valid       <= 1'b0;
      return_valid               <= 1'b0;
      credit_reseq_status_valid  <= 1'b0;
      credit_reseq_discard_valid <= 1'b0;
    end else begin
      request_update_valid       <= s1_valid_q && (req_moved || end_moved);
      return_valid               <= s1_valid_q && ret_moved;
      credit_reseq_status_valid  <= s1_valid_q && seq_moved;
      credit_reseq_discard_valid <= s1_valid_q && !s1_clear_q && s1_type_q == ENTRY_DISCARD;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      request_update_flow <= s1_flow_q;
      return_flow <= s1_flow_q;
      return_class <= s1_class_q;
      return_amount <= status.ret_total - old_taken.ret_total;
      credit_reseq_status <= '{
          src_fi: s1_source_q,
          traffic_class: s1_class_q,
          next_seq: status.next_seq
      };
      credit_reseq_discard <= '{
          src_fi: s1_source_q,
          traffic_class: s1_class_q,
          b_valid: discard.b_valid,
          seq_b: discard.seq_b,
          seq_a: discard.seq_a
      };
    end
  end

endmodule
