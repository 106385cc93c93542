bind asd_llr asd_llr_chk u_asd_llr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pe_llr_result_valid(pe_llr_result_valid),
    .pe_llr_result_ready(pe_llr_result_ready),
    .pe_llr_result(pe_llr_result),
    .llr_egr_word_valid(llr_egr_word_valid),
    .llr_egr_word(llr_egr_word)
);
