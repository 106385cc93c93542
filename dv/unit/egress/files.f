rtl/asd_pkg.sv
rtl/asd_ram_1r1w.sv
rtl/asd_egress_fifo.sv
rtl/asd_egress.sv
rtl/chk/asd_egress_chk.sv
rtl/chk/asd_egress_fifo_chk.sv
dv/bind/asd_egress_bind.sv
dv/bind/asd_egress_fifo_bind.sv
dv/unit/egress/read_first.vlt
dv/unit/egress/tb_egress.sv
