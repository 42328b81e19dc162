// Resequencer release write-back

module ats_fi_reseq_writeback
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FLOWS = 512,
    parameter int NUM_PLANES = 8,
    parameter int FLOW_INDEX_WIDTH = $clog2(NUM_FLOWS)
) (
    input logic clk,
    input logic rst_n,

    // Flow leaving the active slot, with its heads
    input reseq_expect_write_t                                    exit_flow,
    input logic                [NUM_PLANES-1:0][CELL_ID_WIDTH-1:0] exit_head_cell,
    input logic                [NUM_PLANES-1:0][    SEQ_WIDTH-1:0] exit_head_seq,

    // New list heads from the append pipeline
    input logic [1:0]                       head_set_en,
    input logic [1:0][FLOW_INDEX_WIDTH-1:0] head_set_flow,
    input logic [1:0][      NUM_PLANES-1:0] head_set_onehot,

    // Flow that gave up its slot with heads left
    input reseq_flow_ref_t yield_wake,

    // Head write-back
    output logic                                           head_wb_en,
    output logic [FLOW_INDEX_WIDTH-1:0]                    head_wb_flow,
    output logic [      NUM_PLANES-1:0][CELL_ID_WIDTH-1:0] head_wb_cell,
    output logic [      NUM_PLANES-1:0][    SEQ_WIDTH-1:0] head_wb_seq,
    output logic [      NUM_PLANES-1:0]                    head_wb_keep,

    // Expected numbers, and the flows still leaving
    output reseq_expect_write_t expect_write,
    output reseq_expect_write_t sweep_write,
    output reseq_leaving_t      leaving
);

  localparam int EXPECT_WIDTH = SEQ_WIDTH + 1;

  logic                                           wb_valid_q;
  logic [FLOW_INDEX_WIDTH-1:0]                    wb_flow_q;
  logic [    EXPECT_WIDTH-1:0]                    wb_expect_q;
  logic [      NUM_PLANES-1:0][CELL_ID_WIDTH-1:0] wb_cell_q;
  logic [      NUM_PLANES-1:0][    SEQ_WIDTH-1:0] wb_seq_q;
  logic                                           wb2_valid_q;
  logic [FLOW_INDEX_WIDTH-1:0]                    wb2_flow_q;
  logic [    EXPECT_WIDTH-1:0]                    wb2_expect_q;
  logic [      NUM_PLANES-1:0][CELL_ID_WIDTH-1:0] wb2_cell_q;
  logic [      NUM_PLANES-1:0][    SEQ_WIDTH-1:0] wb2_seq_q;
  logic [      NUM_PLANES-1:0]                    wb2_keep_q;
  logic                                           wb3_valid_q;
  logic [FLOW_INDEX_WIDTH-1:0]                    wb3_flow_q;
  logic [       SEQ_WIDTH-1:0]                    wb3_seq_q;
  logic                                           pending2_q;
  logic [FLOW_INDEX_WIDTH-1:0]                    pending2_flow_q;
  logic                                           pending3_q;
  logic [FLOW_INDEX_WIDTH-1:0]                    pending3_flow_q;

  // Planes of a flow that get a new head in this cycle
  function automatic logic [NUM_PLANES-1:0] set_planes(
      input logic [1:0] set_en, input logic [1:0][FLOW_INDEX_WIDTH-1:0] set_flow,
      input logic [1:0][NUM_PLANES-1:0] set_onehot, input logic [FLOW_INDEX_WIDTH-1:0] flow);
    logic [NUM_PLANES-1:0] planes;
    planes = '0;
    for (int port = 0; port < 2; port++) begin
      if (set_en[port] && set_flow[port] == flow) planes = planes | set_onehot[port];
    end
    return planes;
  endfunction

  // The leaving state is held one cycle, written to the heads and to two
  // expected-number copies in the next, and to the sweep copy and the fresh
  // flags in the one after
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
      if (exit_flow.valid || wb_valid_q) wb_valid_q <= exit_flow.valid;
      if (exit_flow.valid) begin
        wb_flow_q   <= FLOW_INDEX_WIDTH'(exit_flow.flow);
        wb_expect_q <= {exit_flow.expected.gap, exit_flow.expected.seq};
        wb_cell_q   <= exit_head_cell;
        wb_seq_q    <= exit_head_seq;
      end
      if (wb_valid_q || wb2_valid_q) wb2_valid_q <= wb_valid_q;
      if (wb_valid_q) begin
        wb2_flow_q   <= wb_flow_q;
        wb2_expect_q <= wb_expect_q;
        wb2_cell_q   <= wb_cell_q;
        wb2_seq_q    <= wb_seq_q;
        wb2_keep_q   <= set_planes(head_set_en, head_set_flow, head_set_onehot, wb_flow_q);
      end
      if (wb2_valid_q || wb3_valid_q) wb3_valid_q <= wb2_valid_q;
      if (wb2_valid_q) begin
        wb3_flow_q <= wb2_flow_q;
        wb3_seq_q  <= wb2_expect_q[SEQ_WIDTH-1:0];
      end
    end
  end

  // Lists that got a new head since the flow left keep their fresh flags
  assign head_wb_keep = wb2_keep_q |
      set_planes(head_set_en, head_set_flow, head_set_onehot, pending2_flow_q);
  assign head_wb_en   = wb2_valid_q;
  assign head_wb_flow = wb2_flow_q;
  assign head_wb_cell = wb2_cell_q;
  assign head_wb_seq  = wb2_seq_q;

  assign expect_write = '{
          valid: wb2_valid_q,
          flow: FLOW_WIDTH'(wb2_flow_q),
          expected: '{gap: wb2_expect_q[SEQ_WIDTH], seq: wb2_expect_q[SEQ_WIDTH-1:0]}
      };
  assign sweep_write = '{
          valid: wb3_valid_q,
          flow: FLOW_WIDTH'(wb3_flow_q),
          expected: '{gap: 1'b0, seq: wb3_seq_q}
      };
  assign leaving = '{
          wb: '{valid: wb_valid_q, flow: FLOW_WIDTH'(wb_flow_q)},
          pending2: '{valid: pending2_q, flow: FLOW_WIDTH'(pending2_flow_q)},
          pending3: '{valid: pending3_q, flow: FLOW_WIDTH'(pending3_flow_q)},
          yield_wake: yield_wake
      };

endmodule
