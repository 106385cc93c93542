rtl/asd_pkg.sv
rtl/asd_ram_1r1w.sv
rtl/asd_egress_fifo.sv
rtl/asd_egress.sv
