rtl/asd_pkg.sv
rtl/asd_ram_1p.sv
rtl/asd_dispatch_queue.sv
rtl/chk/asd_dispatch_queue_chk.sv
dv/bind/asd_dispatch_queue_bind.sv
dv/unit/dispatch_queue/tb_dispatch_queue.sv
