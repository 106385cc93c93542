rtl/asd_pkg.sv
rtl/asd_pe_pkg.sv
rtl/asd_pe_slicer.sv
rtl/asd_pe_s1.sv
