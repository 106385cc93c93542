rtl/asd_pkg.sv
rtl/asd_ram_1p.sv
rtl/asd_dispatch_queue.sv
