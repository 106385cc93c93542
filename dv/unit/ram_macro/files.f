+define+ASD_SYN_FAKERAM
rtl/asd_pkg.sv
rtl/sim_models/fakeram7_256x256.sv
rtl/sim_models/fakeram7_64x256.sv
rtl/sim_models/fakeram7_2048x39.sv
rtl/sim_models/fakeram7_128x64.sv
rtl/sim_models/fakeregfile_128x64.sv
rtl/sim_models/fakeregfile_64x64.sv
rtl/sim_models/fakeregfile_32x46.sv
rtl/asd_ram_1p.sv
rtl/asd_ram_1r1w.sv
dv/unit/ram/ram_1p_traffic.sv
dv/unit/ram/ram_1r1w_traffic.sv
dv/unit/ram/tb_ram.sv
dv/unit/ram_macro/tb_ram_macro.sv
