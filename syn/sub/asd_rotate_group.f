rtl/asd_pkg.sv
rtl/asd_const_table.sv
rtl/asd_rotate_group.sv
