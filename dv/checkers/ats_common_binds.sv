// Checker binds for the common library

// FIFOs
bind ats_fifo_flop ats_common_fifo_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .COUNT_WIDTH (COUNT_WIDTH),
    .FALL_THROUGH(1'b1)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind ats_fifo_ram ats_common_fifo_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .COUNT_WIDTH (COUNT_WIDTH),
    .FALL_THROUGH(1'b0)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind ats_fifo_ram ats_common_fifo_ram_chk u_fifo_ram_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .read_pending     (read_pending_q),
    .prefetch_in_ready(prefetch_in_ready)
);

// Register slice output
bind ats_skid_buffer ats_common_handshake_chk #(
    .WIDTH(WIDTH)
) u_out_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data (out_data)
);

// RAM wrappers have no reset, and their enables come from logic that is
// reset, so they are checked on every cycle
bind ats_ram_1r1w ats_common_ram_chk #(
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_ram_chk (
    .clk    (clk),
    .rst_n  (1'b1),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);

bind ats_ram_1rw ats_common_ram_chk #(
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_ram_chk (
    .clk    (clk),
    .rst_n  (1'b1),
    .rd_en  (en && !we),
    .rd_addr(addr),
    .wr_en  (en && we),
    .wr_addr(addr)
);

// Arbiters
bind ats_arb_rr ats_common_arb_chk #(
    .N          (N),
    .INDEX_WIDTH(INDEX_WIDTH)
) u_arb_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (req),
    .gnt      (gnt),
    .gnt_index(gnt_index),
    .gnt_valid(gnt_valid)
);

bind ats_arb_wrr ats_common_arb_chk #(
    .N          (N),
    .INDEX_WIDTH(INDEX_WIDTH)
) u_arb_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (req),
    .gnt      (gnt),
    .gnt_index(gnt_index),
    .gnt_valid(gnt_valid)
);

bind ats_arb_rr_tree ats_common_arb_tree_chk #(
    .N          (N),
    .INDEX_WIDTH(INDEX_WIDTH)
) u_arb_tree_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (req),
    .advance  (advance),
    .stall    (stall),
    // The root's own valid, which CHECK_HELD narrows to a standing request
    .gnt_valid(root_valid),
    .gnt_index(gnt_index)
);

// Frame timer
bind ats_frame_timer ats_common_frame_timer_chk u_frame_timer_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .frame_cycle    (frame_cycle),
    .control_slot   (control_slot),
    .data_slot      (data_slot),
    .data_slot_index(data_slot_index)
);
