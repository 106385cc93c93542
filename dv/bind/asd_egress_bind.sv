bind asd_egress asd_egress_chk #(
    .ROB_ENTRIES(ROB_ENTRIES),
    .FIFO_DEPTH (FIFO_DEPTH)
) u_asd_egress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tim_sym_table(tim_sym_table),
    .tim_abort(tim_abort),
    .tim_egr_slot_valid(tim_egr_slot_valid),
    .tim_egr_slot(tim_egr_slot),
    .llr_egr_word_valid(llr_egr_word_valid),
    .llr_egr_word(llr_egr_word),
    .rot_egr_erase_valid(rot_egr_erase_valid),
    .rot_egr_erase(rot_egr_erase),
    .disp_egr_erase_valid(disp_egr_erase_valid),
    .disp_egr_erase(disp_egr_erase),
    .bank_read(bank_read),
    .bank_write(bank_write),
    .push_valid(push_valid),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .m_axis_llr_tdata(m_axis_llr_tdata),
    .m_axis_llr_tkeep(m_axis_llr_tkeep),
    .m_axis_llr_tuser(m_axis_llr_tuser),
    .m_axis_llr_tlast(m_axis_llr_tlast),
    .egr_tim_fatal(egr_tim_fatal),
    .egr_regs_drop(egr_regs_drop)
);
