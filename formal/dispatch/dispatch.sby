[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 16
reach: mode cover
reach: depth 20
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top asd_dispatch_formal asd_pkg.sv asd_ram_1r1w.sv asd_dispatch_queue.sv asd_dispatch.sv asd_dispatch_formal.sv
prep -top asd_dispatch_formal

[files]
../../rtl/asd_pkg.sv
../../rtl/asd_ram_1r1w.sv
../../rtl/asd_dispatch_queue.sv
../../rtl/asd_dispatch.sv
asd_dispatch_formal.sv
