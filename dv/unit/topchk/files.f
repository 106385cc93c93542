dv/tb/asd_tb_pkg.sv
dv/tb/asd_tb_top_chk.sv
dv/unit/topchk/tb_topchk.sv
