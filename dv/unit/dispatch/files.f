rtl/asd_pkg.sv
rtl/asd_ram_1p.sv
rtl/asd_ram_1r1w.sv
rtl/asd_dispatch_queue.sv
rtl/asd_dispatch.sv
rtl/chk/asd_dispatch_chk.sv
rtl/chk/asd_dispatch_queue_chk.sv
dv/bind/asd_dispatch_bind.sv
dv/bind/asd_dispatch_queue_bind.sv
dv/unit/dispatch/tb_dispatch.sv
