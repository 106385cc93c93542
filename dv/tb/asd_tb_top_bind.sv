// The design's flops behind its reset synchronizer get no falling reset edge in simulation
// when the synchronizer starts at 0, so its ports can hold random values on the first edge.
bind asd_top asd_tb_top_chk #(
    .JUDGE_FIRST_EDGE(1'b0)
) u_tb_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pstrb(s_apb_pstrb),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .s_axis_re_tvalid(s_axis_re_tvalid),
    .s_axis_re_tready(s_axis_re_tready),
    .s_axis_re_tdata(s_axis_re_tdata),
    .s_axis_re_tuser(s_axis_re_tuser),
    .m_axi_ch_arvalid(m_axi_ch_arvalid),
    .m_axi_ch_arready(m_axi_ch_arready),
    .m_axi_ch_araddr(m_axi_ch_araddr),
    .m_axi_ch_arlen(m_axi_ch_arlen),
    .m_axi_ch_arsize(m_axi_ch_arsize),
    .m_axi_ch_arburst(m_axi_ch_arburst),
    .m_axi_ch_arid(m_axi_ch_arid),
    .m_axi_ch_arcache(m_axi_ch_arcache),
    .m_axi_ch_arprot(m_axi_ch_arprot),
    .m_axi_ch_rvalid(m_axi_ch_rvalid),
    .m_axi_ch_rready(m_axi_ch_rready),
    .m_axi_ch_rdata(m_axi_ch_rdata),
    .m_axi_ch_rresp(m_axi_ch_rresp),
    .m_axi_ch_rlast(m_axi_ch_rlast),
    .m_axi_ch_rid(m_axi_ch_rid),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .m_axis_llr_tdata(m_axis_llr_tdata),
    .m_axis_llr_tkeep(m_axis_llr_tkeep),
    .m_axis_llr_tuser(m_axis_llr_tuser),
    .m_axis_llr_tlast(m_axis_llr_tlast)
);

bind asd_chan_fetch asd_tb_desc_pop_chk u_tb_desc_pop_chk (
    .clk(clk),
    .fetch_regs_desc_pop(fetch_regs_desc_pop)
);

bind asd_regs asd_tb_deadline_miss_chk u_tb_deadline_miss_chk (
    .clk(clk),
    .disp_regs_deadline_miss(disp_regs_deadline_miss)
);
