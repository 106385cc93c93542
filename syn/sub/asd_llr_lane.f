rtl/asd_pkg.sv
rtl/asd_llr_lane.sv
