bind asd_qr asd_qr_chk u_asd_qr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .take            (take),
    .qr_fetch_ready  (qr_fetch_ready),
    .qr_store_valid  (qr_store_valid),
    .store_diag      (qr_store_group.r.diag),
    .occupancy_q     (occupancy_q),
    .start_now       (start_now),
    .release_entry   (release_entry),
    .feed_valid      (feed_valid),
    .grid_q          (grid_q),
    .level_valid     (level_valid),
    .level_push_ready(level_push_ready),
    .level_head_valid(level_head_valid),
    .meta_push_ready (meta_push_ready),
    .out_meta_valid  (out_meta_valid)
);
