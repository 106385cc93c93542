rtl/asd_pkg.sv
rtl/asd_qr_pkg.sv
syn/shell/asd_shell_fold.sv
syn/shell/asd_qr_norm.sv
syn/shell/asd_qr_rank.sv
rtl/asd_qr_sort.sv
