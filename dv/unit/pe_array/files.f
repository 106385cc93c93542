rtl/asd_pkg.sv
rtl/asd_pe_pkg.sv
dv/unit/pe_array/asd_pe.sv
rtl/asd_pe_array.sv
rtl/chk/asd_pe_array_chk.sv
dv/bind/asd_pe_array_bind.sv
dv/unit/pe_array/pe_array_harness.sv
dv/unit/pe_array/tb_pe_array.sv
