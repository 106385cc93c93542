+define+ASD_SYN_FAKERAM
rtl/sim_models/fakeregfile_128x64.sv
rtl/asd_re_records.sv
rtl/chk/asd_re_records_chk.sv
dv/bind/asd_re_records_bind.sv
dv/unit/re_records/re_records_traffic.sv
dv/unit/re_records/tb_re_records.sv
dv/unit/re_records_macro/tb_re_records_macro.sv
