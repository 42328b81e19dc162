// Credit entry path as its readers see it

module ats_mutant_credit_entry_view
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
    input  logic                                     clear_valid,
    input  logic            [        FLOW_WIDTH-1:0] clear_flow,
    input  logic                                     hub_credit_entry_valid,
    input  ctrl_entry_t                              hub_credit_entry,
    input  logic                                     grant_taken_rd_en,
    input  logic            [        FLOW_WIDTH-1:0] grant_taken_rd_flow,
    output credit_taken_t                            grant_taken_rd_data,
    output logic                                     taken_wr_valid,
    output logic            [        FLOW_WIDTH-1:0] taken_wr_flow,
    output credit_taken_t                            taken_wr_data,
    output logic                                     request_update_valid,
    output logic            [        FLOW_WIDTH-1:0] request_update_flow,
    output logic                                     return_valid,
    output logic            [       CLASS_WIDTH-1:0] return_class,
    output logic            [        FLOW_WIDTH-1:0] return_flow,
    output logic            [CREDIT_COUNT_WIDTH-1:0] return_amount,
    output logic                                     credit_reseq_status_valid,
    output source_status_t                           credit_reseq_status,
    output logic                                     credit_reseq_discard_valid,
    output source_discard_t                          credit_reseq_discard,
    output logic                                     entry_dropped
);

  credit_taken_t entry_taken_wr_data;

  ats_fi_credit_sched_entry #(
      .NUM_FI(NUM_FI)
  ) u_entry (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .enable                    (enable),
      .frozen                    (frozen),
      .clear_valid               (clear_valid),
      .clear_flow                (clear_flow),
      .hub_credit_entry_valid    (hub_credit_entry_valid),
      .hub_credit_entry          (hub_credit_entry),
      .grant_taken_rd_en         (grant_taken_rd_en),
      .grant_taken_rd_flow       (grant_taken_rd_flow),
      .grant_taken_rd_data       (grant_taken_rd_data),
      .taken_wr_valid            (taken_wr_valid),
      .taken_wr_flow             (taken_wr_flow),
      .taken_wr_data             (entry_taken_wr_data),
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

  // Show the written counts only with their valid, because the grant path
  // reads them only then and the idle value carries the bypass flag
  assign taken_wr_data = taken_wr_valid ? entry_taken_wr_data : '0;

endmodule
