rtl/asd_pkg.sv
rtl/asd_pe_pkg.sv
rtl/asd_pe_square.sv
rtl/asd_pe_radius.sv
rtl/asd_pe_s3.sv
