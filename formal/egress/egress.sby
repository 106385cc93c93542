[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 20
reach: mode cover
reach: depth 30
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top asd_egress_formal asd_pkg.sv asd_ram_1p.sv asd_ram_1r1w.sv asd_egress_fifo.sv asd_egress.sv asd_egress_formal.sv
prep -top asd_egress_formal

[files]
../../rtl/asd_pkg.sv
../../rtl/asd_ram_1p.sv
../../rtl/asd_ram_1r1w.sv
../../rtl/asd_egress_fifo.sv
../../rtl/asd_egress.sv
asd_egress_formal.sv
