rtl/asd_pkg.sv
rtl/asd_pe_pkg.sv
syn/shell/asd_pe.sv
rtl/asd_pe_array.sv
