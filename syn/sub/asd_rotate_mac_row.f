rtl/asd_pkg.sv
rtl/asd_rotate_mac_row.sv
