rtl/asd_pkg.sv
rtl/asd_qr_pkg.sv
syn/shell/asd_shell_fold.sv
syn/shell/asd_qr_bank.sv
rtl/asd_qr_buffer.sv
