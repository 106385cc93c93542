dv/tb/asd_tb_pkg.sv
dv/tb/asd_tb_re_source.sv
dv/tb/asd_tb_llr_sink.sv
dv/tb/asd_tb_axi_mem.sv
dv/tb/asd_tb_apb_master.sv
dv/tb/asd_tb_strobe.sv
dv/unit/bfm/bfm_loopback.sv
dv/unit/bfm/bfm_apb_slave.sv
dv/unit/bfm/bfm_axi_master.sv
dv/unit/bfm/tb_bfm.sv
