// Queue checker bound into every queue

bind vt_cdc_fifo vt_cdc_check #(
    .Width(Width),
    .Depth(Depth)
) u_cdc_check (
    .*,
    .wr_rst_n_i      (wr_rst_n),
    .rd_rst_n_i      (rd_rst_n),
    .full_i          (full),
    .mark_i          (mark),
    .slot_write_i    (slot_write),
    .wr_bin_i        (wr_bin),
    .wr_gray_i       (wr_gray_q),
    .rd_gray_synced_i(rd_gray_synced),
    .rd_bin_i        (rd_bin_q),
    .rd_gray_i       (rd_gray_q),
    .wr_gray_synced_i(wr_gray_synced)
);
