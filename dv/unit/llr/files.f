rtl/asd_pkg.sv
rtl/asd_llr_lane.sv
rtl/asd_llr.sv
rtl/chk/asd_llr_chk.sv
dv/bind/asd_llr_bind.sv
dv/unit/llr/tb_llr.sv
