bind asd_chan_store asd_chan_store_chk u_asd_chan_store_chk (
    .clk(clk),
    .rst_n(rst_n),
    .delayed_rst_n(delayed_rst_n_q),
    .qr_store_valid(qr_store_valid),
    .write_buffer_valid_q(write_buffer_valid_q),
    .write_drain(write_drain),
    .write_conflict(write_conflict),
    .write_commit(write_commit),
    .claim_valid(claim_q.valid),
    .fetch_store_claim_valid(fetch_store_claim_valid),
    .fetch_store_claim_bank(fetch_store_claim_bank),
    .store_fetch_bank_busy(store_fetch_bank_busy),
    .bank_busy_now(bank_busy_now),
    .rot_store_rd_valid(rot_store_rd_valid),
    .write_buffer_bank(write_buffer_q.bank)
);
