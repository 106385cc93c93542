bind asd_re_records asd_re_records_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .ROW_ADDR_W(ROW_ADDR_W)
) u_asd_re_records_chk (
    .clk(clk),
    .rst_n(rst_n),
    .write_valid(write_valid),
    .write_addr(write_addr),
    .write_data(write_data),
    .read_valid(read_valid),
    .read_addr(read_addr),
    .read_data(read_data),
    .ram_write(ram_write),
    .ram_write_row(ram_write_row),
    .pending_kept(pending_kept),
    .write_direct(write_direct)
);
