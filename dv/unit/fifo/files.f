rtl/asd_pkg.sv
rtl/asd_fifo.sv
rtl/chk/asd_fifo_chk.sv
dv/bind/asd_fifo_bind.sv
dv/unit/fifo/fifo_traffic.sv
dv/unit/fifo/tb_fifo.sv
