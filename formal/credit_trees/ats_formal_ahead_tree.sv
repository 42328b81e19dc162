// Compare tree against the modular compares

module ats_formal_ahead_tree
  import ats_pkg::*;
  import ats_fi_credit_sched_pkg::*;
(
    input request_payload_t       request,
    input status_payload_t        status,
    input credit_taken_t          taken_ram,
    input credit_taken_t          taken_last,
    input logic             [1:0] req_ahead,
    input logic             [1:0] end_ahead,
    input logic             [1:0] ret_ahead,
    input logic             [1:0] seq_ahead
);

  credit_taken_t taken[2];

  assign taken[0] = taken_ram;
  assign taken[1] = taken_last;

  // Match each tree output with the package functions
  for (genvar source = 0; source < 2; source++) begin : g_source
    always_comb begin
      a_req : assert (req_ahead[source] == count_ahead(request.req_total, taken[source].req_total));
      a_end : assert (end_ahead[source] == count_ahead(request.seg_end, taken[source].seg_end));
      a_ret : assert (ret_ahead[source] == count_ahead(status.ret_total, taken[source].ret_total));
      a_seq : assert (seq_ahead[source] == seq_after(status.next_seq, taken[source].next_seq));
    end
  end

endmodule

bind ats_fi_credit_sched_entry ats_formal_ahead_tree u_formal_ahead_tree (
    .request   (request),
    .status    (status),
    .taken_ram (compare_taken[0]),
    .taken_last(compare_taken[1]),
    .req_ahead (req_ahead),
    .end_ahead (end_ahead),
    .ret_ahead (ret_ahead),
    .seq_ahead (seq_ahead)
);
