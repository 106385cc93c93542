rtl/asd_pkg.sv
rtl/asd_const_table.sv
rtl/asd_rotate_mac_row.sv
rtl/asd_rotate_mac.sv
rtl/asd_rotate_group.sv
rtl/asd_rotate.sv
rtl/chk/asd_rotate_chk.sv
dv/bind/asd_rotate_bind.sv
dv/unit/rotate/tb_rotate.sv
