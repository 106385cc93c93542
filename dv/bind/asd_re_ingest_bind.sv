bind asd_re_ingest asd_re_ingest_chk u_asd_re_ingest_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_re_tready(s_axis_re_tready),
    .tim_sym_table(tim_sym_table),
    .rot_ing_rd_valid(rot_ing_rd_valid),
    .rot_ing_rd_tag(rot_ing_rd_tag),
    .rot_ing_rd_k(rot_ing_rd_k),
    .ing_rot_rd_hit(ing_rot_rd_hit),
    .ing_rot_rd_sample(ing_rot_rd_sample),
    .write_fire(write_fire),
    .write_tag(hold_q.tag),
    .write_k(hold_q.k),
    .write_sample(hold_sample_q),
    .entry_valid_q(entry_valid_q),
    .entry_tag_q(entry_tag_q),
    .entry_clear(entry_clear)
);
