rtl/asd_pkg.sv
rtl/asd_pe_pkg.sv
rtl/asd_pe_gray_mult.sv
rtl/asd_pe_points.sv
rtl/asd_pe_psum.sv
rtl/asd_pe_s2.sv
