rtl/asd_pkg.sv
rtl/asd_fifo.sv
rtl/chk/asd_fifo_chk.sv
dv/bind/asd_fifo_bind.sv
