bind asd_egress_fifo asd_egress_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_asd_egress_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .push_data(push_data),
    .push_drop(push_drop),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);
