// Resequencer loss sweep

module ats_fi_reseq_sweep
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FLOWS = 512,
    parameter int FLOW_INDEX_WIDTH = $clog2(NUM_FLOWS)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [TIMER_WIDTH-1:0] loss_timeout,

    input logic                        init_active,
    input logic [FLOW_INDEX_WIDTH-1:0] init_flow,

    // Next sequence numbers reported by the sources
    input logic           status_valid,
    input source_status_t status,

    // Flow state of the visited flow
    output logic                        expect_rd_en,
    output logic [FLOW_INDEX_WIDTH-1:0] expect_rd_flow,
    input  logic [       SEQ_WIDTH-1:0] expect_rd_seq,
    output logic [FLOW_INDEX_WIDTH-1:0] busy_flow,
    input  logic                        busy,

    // Loss declarations
    output logic                        skip_valid,
    input  logic                        skip_ready,
    output logic [FLOW_INDEX_WIDTH-1:0] skip_flow,
    output logic [       SEQ_WIDTH-1:0] skip_seq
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
  logic                           skip_valid_q;
  logic    [FLOW_INDEX_WIDTH-1:0] skip_flow_q;
  logic    [       SEQ_WIDTH-1:0] skip_seq_q;

  // Time and visit order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q        <= '0;
      visit_q      <= '0;
      check_q      <= 1'b0;
      check_flow_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (!init_active) begin
        visit_q <= (visit_q == FLOW_INDEX_WIDTH'(NUM_FLOWS - 1)) ? '0 : visit_q + 1'b1;
      end
      if (check_q || !init_active) check_q <= !init_active;
      if (!init_active) check_flow_q <= visit_q;
    end
  end

  // Reports, kept per flow
  assign report_wr_en = init_active || status_valid;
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

  // Block state of the visited flow
  ats_ram_1r1w #(
      .DATA_WIDTH($bits(block_t)),
      .DEPTH     (NUM_FLOWS)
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

  // A flow with waiting cells is blocked on its expected number. The block
  // time is the first visit that saw it, so a declaration never comes early.
  assign age = now_q - block_rd.since;
  assign same_block = busy && block_rd.blocked && block_rd.seq == expect_rd_seq;
  assign due = same_block && loss_timeout != '0 && (block_rd.aged || age >= loss_timeout);

  always_comb begin
    block_next = '0;
    if (same_block) begin
      block_next = block_rd;
      block_next.aged = due;
    end else if (busy) begin
      block_next = '{blocked: 1'b1, aged: 1'b0, seq: expect_rd_seq, since: now_q};
    end
  end

  assign block_wr_en = init_active || check_q;
  assign block_wr_flow = init_active ? init_flow : check_flow_q;
  assign block_wr_data = init_active ? '0 : block_next;

  // Declare only below the source's reported next number. A declaration that
  // finds the previous one still waiting is made again at the next visit.
  assign declare = check_q && due && report.valid && seq_after(report.next_seq, expect_rd_seq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_valid_q <= 1'b0;
      skip_flow_q  <= '0;
      skip_seq_q   <= '0;
    end else begin
      if (skip_valid_q && skip_ready) skip_valid_q <= 1'b0;
      if (declare && !skip_valid_q) begin
        skip_valid_q <= 1'b1;
        skip_flow_q  <= check_flow_q;
        skip_seq_q   <= expect_rd_seq;
      end
    end
  end

  assign skip_valid = skip_valid_q;
  assign skip_flow  = skip_flow_q;
  assign skip_seq   = skip_seq_q;

endmodule
