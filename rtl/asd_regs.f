rtl/asd_pkg.sv
rtl/asd_regs.sv
rtl/chk/asd_regs_chk.sv
dv/bind/asd_regs_bind.sv
