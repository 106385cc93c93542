rtl/asd_pkg.sv
rtl/asd_fifo.sv
rtl/asd_ram_1r1w.sv
rtl/asd_egress_fifo.sv
rtl/chk/asd_fifo_chk.sv
rtl/chk/asd_egress_fifo_chk.sv
dv/bind/asd_fifo_bind.sv
dv/bind/asd_egress_fifo_bind.sv
dv/unit/fifo/fifo_traffic.sv
dv/unit/fifo/egress_fifo_traffic.sv
dv/unit/fifo/tb_fifo.sv
