rtl/asd_pkg.sv
rtl/asd_regs.sv
rtl/chk/asd_regs_chk.sv
dv/bind/asd_regs_bind.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs_saturate/tb_regs_saturate.sv
