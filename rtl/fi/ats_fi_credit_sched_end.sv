// Credit scheduler credit-end counts

module ats_fi_credit_sched_end
  import ats_pkg::*;
  import ats_fi_credit_sched_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_FLOWS = NUM_FI * NUM_CLASSES,
    parameter int FLOW_WIDTH = $clog2(NUM_FLOWS)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 enable,
    input  logic                                 clear_valid,
    input  logic        [        FLOW_WIDTH-1:0] clear_flow,
    // credit ends from the egress
    input  logic                                 egress_credit_end_valid,
    input  credit_end_t                          egress_credit_end,
    // copy of the end counts for the grant path
    input  logic                                 grant_ended_rd_en,
    input  logic        [        FLOW_WIDTH-1:0] grant_ended_rd_flow,
    output logic        [CREDIT_COUNT_WIDTH-1:0] grant_ended_rd_data,
    output logic                                 ended_wr_valid,
    output logic        [        FLOW_WIDTH-1:0] ended_wr_flow,
    output logic        [CREDIT_COUNT_WIDTH-1:0] ended_wr_data,
    // the write of the next cycle, already known
    output logic                                 ended_next_valid,
    output logic        [        FLOW_WIDTH-1:0] ended_next_flow,
    // credit released to the limits, in step with the egress occupancy
    output logic                                 release_valid,
    output logic        [       CLASS_WIDTH-1:0] release_class,
    output logic        [        FLOW_WIDTH-1:0] release_flow
);

  localparam int SOURCE_WIDTH = (NUM_FI > 1) ? $clog2(NUM_FI) : 1;

  logic                   s0_valid_q;
  logic                   s0_clear_q;
  logic [ FLOW_WIDTH-1:0] s0_flow_q;
  logic [CLASS_WIDTH-1:0] s0_class_q;
  logic                   s1_valid_q;
  logic                   s1_clear_q;
  logic                   s1_release_q;
  logic [ FLOW_WIDTH-1:0] s1_flow_q;
  logic [CLASS_WIDTH-1:0] s1_class_q;

  logic                   last_valid_q;
  logic [ FLOW_WIDTH-1:0] last_flow_q;
  logic [        CNT-1:0] last_data_q;

  logic                   end_take;
  logic [        CNT-1:0] ram_rd_data;
  logic [        CNT-1:0] old_count;
  logic [        CNT-1:0] new_count;

  assign end_take = enable && egress_credit_end_valid && (32'(egress_credit_end.src_fi) < NUM_FI);

  // Register the end, then read its count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      s0_clear_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s1_clear_q <= 1'b0;
      s1_release_q <= 1'b0;
    end else begin
      s0_valid_q <= end_take || clear_valid;
      s0_clear_q <= clear_valid;
      s1_valid_q <= s0_valid_q;
      s1_clear_q <= s0_clear_q;
      s1_release_q <= s0_valid_q && !s0_clear_q;
    end
  end

  always_ff @(posedge clk) begin
    if (end_take || clear_valid) begin
      s0_flow_q <= clear_valid ? clear_flow :
          FLOW_WIDTH'({egress_credit_end.src_fi[SOURCE_WIDTH-1:0], egress_credit_end.traffic_class});
      s0_class_q <= egress_credit_end.traffic_class;
    end
    if (s0_valid_q) begin
      s1_flow_q  <= s0_flow_q;
      s1_class_q <= s0_class_q;
    end
  end

  // A read that meets the write of the same flow takes the last write instead
  ats_ram_1r1w #(
      .DATA_WIDTH(CNT),
      .DEPTH     (NUM_FLOWS)
  ) u_ended (
      .clk    (clk),
      .rd_en  (s0_valid_q && !(ended_wr_valid && ended_wr_flow == s0_flow_q)),
      .rd_addr(s0_flow_q),
      .rd_data(ram_rd_data),
      .wr_en  (ended_wr_valid),
      .wr_addr(ended_wr_flow),
      .wr_data(new_count)
  );

  ats_ram_1r1w #(
      .DATA_WIDTH(CNT),
      .DEPTH     (NUM_FLOWS)
  ) u_ended_copy (
      .clk    (clk),
      .rd_en  (grant_ended_rd_en),
      .rd_addr(grant_ended_rd_flow),
      .rd_data(grant_ended_rd_data),
      .wr_en  (ended_wr_valid),
      .wr_addr(ended_wr_flow),
      .wr_data(new_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= ended_wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ended_wr_valid) begin
      last_flow_q <= ended_wr_flow;
      last_data_q <= new_count;
    end
  end

  // Count the end
  assign old_count = (last_valid_q && last_flow_q == s1_flow_q) ? last_data_q : ram_rd_data;
  assign new_count = s1_clear_q ? '0 : old_count + 1'b1;
  assign ended_wr_valid = s1_valid_q;
  assign ended_wr_flow = s1_flow_q;
  assign ended_wr_data = new_count;
  assign ended_next_valid = s0_valid_q;
  assign ended_next_flow = s0_flow_q;

  // Release with the count's write. The release reaches the total room in
  // the cycle in which the egress occupancy shows the cell, never before it.
  assign release_valid = s1_release_q;
  assign release_class = s1_class_q;
  assign release_flow = s1_flow_q;

endmodule
