bind asd_rotate asd_rotate_chk u_asd_rotate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tim_rot_slot_valid(tim_rot_slot_valid),
    .rot_store_rd_valid(rot_store_rd_valid),
    .rot_disp_job_valid(rot_disp_job_valid),
    .rot_egr_erase_valid(rot_egr_erase_valid),
    .rot_regs_late_channel(rot_regs_late_channel),
    .valid_s8(valid_s8),
    .live_s8(live_s8),
    .set_load(set_load),
    .layers_s3(layers_s3),
    .ports_s3(ports_s3),
    .store_rot_rd_layers(store_rot_rd_layers),
    .store_rot_rd_ports(store_rot_rd_ports)
);
