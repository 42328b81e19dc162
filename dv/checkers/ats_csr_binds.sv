// Checker binds for the CSR block

bind ats_csr ats_csr_chk u_csr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_pready (apb_pready)
);

bind ats_csr_counters ats_csr_counters_chk #(
    .ENTRIES     (ENTRIES),
    .FIELDS      (FIELDS),
    .PRE_WIDTH   (PRE_WIDTH),
    .AMOUNT_WIDTH(AMOUNT_WIDTH),
    .INDEX_WIDTH (INDEX_WIDTH)
) u_csr_counters_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pre_count_q (pre_count_q),
    .event_amount(event_amount),
    .read_valid  (read_valid_q),
    .read_r1_q   (read_r1_q),
    .read_r2_q   (read_r2_q),
    .flush_read  (flush_read),
    .flush_index (flush_index_q),
    .write_valid (write_valid_q),
    .write_index (write_index_q)
);

bind ats_csr_count_bank ats_csr_count_bank_chk #(
    .DEPTH      (DEPTH),
    .INDEX_WIDTH(INDEX_WIDTH)
) u_csr_count_bank_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .event_valid(event_valid),
    .event_index(event_index),
    .read_valid (read_valid),
    .read_index (read_index)
);
