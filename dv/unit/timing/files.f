rtl/asd_pkg.sv
rtl/asd_timing_slot.sv
rtl/asd_timing_cut.sv
rtl/asd_timing.sv
dv/unit/timing/tb_timing.sv
