bind asd_pe_array asd_pe_array_chk #(
    .NUM_PE(NUM_PE)
) u_asd_pe_array_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tim_now(tim_now),
    .disp_pe_start_valid(disp_pe_start_valid),
    .disp_pe_ctx(disp_pe_ctx),
    .disp_pe_start(disp_pe_start),
    .pe_disp_ctx_free(pe_disp_ctx_free),
    .tim_abort(tim_abort),
    .tim_flush_valid(tim_flush_valid),
    .tim_flush_tag(tim_flush_tag),
    .tim_flush_k(tim_flush_k),
    .result_valid(result_valid),
    .result_ready(result_ready),
    .result(result),
    .group_valid(group_valid),
    .output_valid(output_valid_q),
    .output_entry(output_q),
    .output_grant(output_grant_q),
    .pe_llr_result_valid(pe_llr_result_valid),
    .pe_llr_result_ready(pe_llr_result_ready),
    .pe_llr_result(pe_llr_result)
);
