rtl/asd_pkg.sv
rtl/asd_timing_slot.sv
rtl/asd_timing_cut.sv
rtl/asd_timing_strobe.sv
rtl/asd_timing_channel.sv
rtl/asd_timing_table.sv
rtl/asd_timing.sv
rtl/chk/asd_timing_chk.sv
dv/bind/asd_timing_bind.sv
dv/unit/timing/tb_timing.sv
