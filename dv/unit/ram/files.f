rtl/asd_pkg.sv
rtl/asd_ram_1p.sv
rtl/asd_ram_1r1w.sv
dv/unit/ram/ram_1p_traffic.sv
dv/unit/ram/ram_1r1w_traffic.sv
dv/unit/ram/tb_ram.sv
