// Checker binds for the two tops

bind ats_fi_top ats_top_fi_chk #(
    .NUM_PLANES(NUM_PLANES)
) u_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_fi_tvalid(host_fi_tvalid),
    .host_fi_tready(host_fi_tready),
    .host_fi_tdata (host_fi_tdata),
    .host_fi_tkeep (host_fi_tkeep),
    .host_fi_tlast (host_fi_tlast),
    .host_fi_tuser (host_fi_tuser),
    .fi_host_tvalid(fi_host_tvalid),
    .fi_host_tready(fi_host_tready),
    .fi_host_tdata (fi_host_tdata),
    .fi_host_tkeep (fi_host_tkeep),
    .fi_host_tlast (fi_host_tlast),
    .fi_host_tuser (fi_host_tuser),
    .fi_pcs_tx     (fi_pcs_tx),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_pstrb     (apb_pstrb),
    .apb_prdata    (apb_prdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .irq           (irq)
);

bind ats_pe_top ats_top_pe_chk #(
    .NUM_LINKS($bits(pe_pcs_tx) / $bits(ats_pkg::pcs_beat_t))
) u_top_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .pe_pcs_tx  (pe_pcs_tx),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pstrb  (apb_pstrb),
    .apb_prdata (apb_prdata),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq        (irq)
);
