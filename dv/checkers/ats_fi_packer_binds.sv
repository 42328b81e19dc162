// Checker binds for the packer

bind ats_fi_packer_lane ats_fi_packer_chk #(
    .RING_DEPTH       (RING_DEPTH),
    .RING_PTR_WIDTH   (RING_COUNT_WIDTH),
    .CLOSE_DEPTH      (8),
    .CLOSE_COUNT_WIDTH(4)
) u_packer_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .host_tready     (host_tready),
    .write_valid     (write.valid),
    .write_ready     (write_ready),
    .pool_valid      (pool_valid),
    .pool_pop        (pool_pop),
    .splice_valid    (splice_valid),
    .splice_ready    (splice_ready),
    .splice_cells    (splice.cells),
    .w_clear         (w_clear),
    .c_done          (c_done),
    .alloc           (alloc),
    .spare_valid     (spare_valid),
    .table_write     (table_write),
    .entry_active    (table_data.active),
    .entry_fill      (table_data.fill),
    .entry_ends      (table_data.num_ends),
    .close_push      (close_push),
    .close_count     (u_write.u_close_fifo.count_q),
    .ring_spare_head (u_ring.spare_head_q),
    .ring_packet_head(u_ring.packet_head_q),
    .ring_tail       (u_ring.tail_q)
);
