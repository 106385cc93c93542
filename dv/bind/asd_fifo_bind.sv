bind asd_fifo asd_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_asd_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);
