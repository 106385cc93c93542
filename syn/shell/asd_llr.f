rtl/asd_pkg.sv
syn/shell/asd_shell_fold.sv
syn/shell/asd_llr_lane.sv
rtl/asd_llr.sv
