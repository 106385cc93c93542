dv/tb/tb_asd_top.vlt
dv/tb/asd_tb_pkg.sv
dv/tb/asd_tb_re_source.sv
dv/tb/asd_tb_llr_sink.sv
dv/tb/asd_tb_axi_mem.sv
dv/tb/asd_tb_apb_master.sv
dv/tb/asd_tb_strobe.sv
dv/tb/asd_tb_top_chk.sv
dv/tb/asd_tb_reset_out_chk.sv
dv/tb/asd_tb_desc_pop_chk.sv
dv/tb/asd_tb_deadline_miss_chk.sv
dv/tb/asd_tb_top_bind.sv
dv/tb/tb_asd_top.sv
