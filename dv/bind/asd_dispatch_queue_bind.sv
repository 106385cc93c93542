bind asd_dispatch_queue asd_dispatch_queue_chk #(
    .DEPTH(DEPTH),
    .MAP_W(MAP_W)
) u_asd_dispatch_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .in_job(in_job),
    .out_valid(out_valid),
    .out_job(out_job),
    .out_pop(out_pop),
    .count(count),
    .cut_valid(cut_valid),
    .cut_seq(cut_seq),
    .pass_through(pass_through),
    .cut_live(cut_live),
    .map_q(map_q),
    .ram_count_q(ram_count_q),
    .read_pending_q(read_pending_q),
    .prefetch_count_q(prefetch_count_q),
    .ram_read(ram_read),
    .read_ptr_bank(read_ptr_q[0]),
    .write_buffer_valid_q(write_buffer_valid_q),
    .write_buffer_bank_q(write_buffer_bank_q),
    .bank_read(bank_read),
    .bank_write(bank_write)
);
