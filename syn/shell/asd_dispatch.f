rtl/asd_pkg.sv
rtl/asd_ram_1r1w.sv
syn/shell/asd_shell_fold.sv
syn/shell/asd_dispatch_queue.sv
rtl/asd_dispatch.sv
