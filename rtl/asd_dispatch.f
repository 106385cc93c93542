rtl/asd_pkg.sv
rtl/asd_ram_1p.sv
rtl/asd_ram_1r1w.sv
rtl/asd_dispatch_queue.sv
rtl/asd_dispatch.sv
