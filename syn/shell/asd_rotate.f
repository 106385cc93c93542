rtl/asd_pkg.sv
rtl/asd_const_table.sv
syn/shell/asd_shell_fold.sv
syn/shell/asd_rotate_mac_row.sv
rtl/asd_rotate_mac.sv
syn/shell/asd_rotate_group.sv
rtl/asd_rotate.sv
