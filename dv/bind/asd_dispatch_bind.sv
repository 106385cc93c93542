bind asd_dispatch asd_dispatch_chk #(
    .NUM_PE(NUM_PE),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_asd_dispatch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tim_now(tim_now),
    .tim_abort(tim_abort),
    .rot_disp_job_valid(rot_disp_job_valid),
    .pe_disp_ctx_free(pe_disp_ctx_free),
    .disp_pe_start_valid(disp_pe_start_valid),
    .disp_pe_ctx(disp_pe_ctx),
    .disp_pe_start_budget(disp_pe_start.budget),
    .disp_pe_start_deadline(disp_pe_start.job.deadline),
    .disp_egr_erase_valid(disp_egr_erase_valid),
    .queue_count(queue_count),
    .head_valid_q(head_valid_q),
    .head_dispatch(head_dispatch),
    .head_erase(head_erase),
    .budget(budget),
    .head_allowance_q(head_allowance_q),
    .credit_amount(credit_amount),
    .pool_q(pool_q),
    .pool_cap_next(pool_cap_next),
    .pool_next(pool_next)
);
