rtl/asd_pkg.sv
rtl/asd_pe_pkg.sv
rtl/asd_pe_enum.sv
rtl/asd_pe_step.sv
rtl/asd_pe_s4.sv
