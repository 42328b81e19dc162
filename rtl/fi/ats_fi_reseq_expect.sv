// Resequencer expected numbers

module ats_fi_reseq_expect
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FLOWS = 512,
    parameter int FLOW_INDEX_WIDTH = $clog2(NUM_FLOWS)
) (
    input logic clk,
    input logic rst_n,

    input logic                        init_active,
    input logic [FLOW_INDEX_WIDTH-1:0] init_flow,

    // Write-back of a flow that left the active slot: the load and append
    // copies two cycles after it left, the sweep copy three
    input reseq_flow_ref_t     wb_flow,
    input reseq_expect_write_t expect_write,
    input reseq_expect_write_t sweep_write,

    // Load of an issued flow
    input  reseq_flow_ref_t load_read,
    output reseq_expect_t   load_expect,

    // Append pipeline, and the sweep one cycle after its request
    input  logic                        append_expect_rd_en,
    input  logic [FLOW_INDEX_WIDTH-1:0] append_expect_rd_flow,
    output logic [       SEQ_WIDTH-1:0] append_expect_rd_seq,
    input  logic                        sweep_expect_rd_en,
    input  logic [FLOW_INDEX_WIDTH-1:0] sweep_expect_rd_flow,
    output logic [       SEQ_WIDTH-1:0] sweep_expect_rd_seq
);

  localparam int EXPECT_WIDTH = SEQ_WIDTH + 1;

  logic                        expect_wr_en;
  logic [FLOW_INDEX_WIDTH-1:0] expect_wr_flow;
  logic [    EXPECT_WIDTH-1:0] expect_wr_data;
  logic                        sweep_wr_en;
  logic [FLOW_INDEX_WIDTH-1:0] sweep_wr_flow;
  logic [       SEQ_WIDTH-1:0] sweep_wr_seq;
  logic                        append_rd_q;
  logic [FLOW_INDEX_WIDTH-1:0] append_rd_flow_q;
  logic                        append_hit_q;
  logic [    EXPECT_WIDTH-1:0] load_expect_rd;
  logic [       SEQ_WIDTH-1:0] append_expect_ram;
  logic [       SEQ_WIDTH-1:0] sweep_expect_ram;
  logic                        append_bypass_q;
  logic                        sweep_bypass_q;
  logic [       SEQ_WIDTH-1:0] bypass_append_seq_q;
  logic [       SEQ_WIDTH-1:0] bypass_sweep_seq_q;
  logic                        append_hit;
  logic                        sweep_hit;

  // One copy per reader. Each write address comes from its own register,
  // which spares the pick logic the load of the RAM pins.
  assign expect_wr_en   = init_active || expect_write.valid;
  assign expect_wr_flow = init_active ? init_flow : FLOW_INDEX_WIDTH'(expect_write.flow);
  assign expect_wr_data = init_active ? '0 : {expect_write.expected.gap, expect_write.expected.seq};
  assign sweep_wr_en    = init_active || sweep_write.valid;
  assign sweep_wr_flow  = init_active ? init_flow : FLOW_INDEX_WIDTH'(sweep_write.flow);
  assign sweep_wr_seq   = init_active ? '0 : sweep_write.expected.seq;

  // Loads never read a flow being written back
  ats_ram_1r1w #(
      .DATA_WIDTH(EXPECT_WIDTH),
      .DEPTH     (NUM_FLOWS)
  ) u_expect_load_ram (
      .clk    (clk),
      .rd_en  (load_read.valid),
      .rd_addr(FLOW_INDEX_WIDTH'(load_read.flow)),
      .rd_data(load_expect_rd),
      .wr_en  (expect_wr_en),
      .wr_addr(expect_wr_flow),
      .wr_data(expect_wr_data)
  );

  assign load_expect = '{gap: load_expect_rd[SEQ_WIDTH], seq: load_expect_rd[SEQ_WIDTH-1:0]};

  // The append read is made a cycle after its request, and its match with
  // the write of that cycle is known a cycle ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_rd_q      <= 1'b0;
      append_rd_flow_q <= '0;
      append_hit_q     <= 1'b0;
    end else begin
      if (append_expect_rd_en || append_rd_q) append_rd_q <= append_expect_rd_en;
      if (append_expect_rd_en) begin
        append_rd_flow_q <= append_expect_rd_flow;
        append_hit_q     <= wb_flow.valid && FLOW_INDEX_WIDTH'(wb_flow.flow) == append_expect_rd_flow;
      end
    end
  end

  assign append_hit = append_rd_q && append_hit_q;
  assign sweep_hit  = sweep_expect_rd_en && sweep_wr_en && sweep_expect_rd_flow == sweep_wr_flow;

  ats_ram_1r1w #(
      .DATA_WIDTH(SEQ_WIDTH),
      .DEPTH     (NUM_FLOWS)
  ) u_expect_append_ram (
      .clk    (clk),
      .rd_en  (append_rd_q && !append_hit_q),
      .rd_addr(append_rd_flow_q),
      .rd_data(append_expect_ram),
      .wr_en  (expect_wr_en),
      .wr_addr(expect_wr_flow),
      .wr_data(expect_wr_data[SEQ_WIDTH-1:0])
  );

  ats_ram_1r1w #(
      .DATA_WIDTH(SEQ_WIDTH),
      .DEPTH     (NUM_FLOWS)
  ) u_expect_sweep_ram (
      .clk    (clk),
      .rd_en  (sweep_expect_rd_en && !sweep_hit),
      .rd_addr(sweep_expect_rd_flow),
      .rd_data(sweep_expect_ram),
      .wr_en  (sweep_wr_en),
      .wr_addr(sweep_wr_flow),
      .wr_data(sweep_wr_seq)
  );

  // Bypass a write to the address read in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_bypass_q     <= 1'b0;
      sweep_bypass_q      <= 1'b0;
      bypass_append_seq_q <= '0;
      bypass_sweep_seq_q  <= '0;
    end else begin
      if (append_rd_q) begin
        append_bypass_q     <= append_hit;
        bypass_append_seq_q <= expect_wr_data[SEQ_WIDTH-1:0];
      end
      if (sweep_expect_rd_en) begin
        sweep_bypass_q     <= sweep_hit;
        bypass_sweep_seq_q <= sweep_wr_seq;
      end
    end
  end

  assign append_expect_rd_seq = append_bypass_q ? bypass_append_seq_q : append_expect_ram;
  assign sweep_expect_rd_seq  = sweep_bypass_q ? bypass_sweep_seq_q : sweep_expect_ram;

endmodule
