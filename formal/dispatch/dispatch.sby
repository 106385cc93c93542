[tasks]
prove
reach
unbounded

[options]
prove: mode bmc
prove: depth 16
reach: mode cover
reach: depth 20
unbounded: mode prove
unbounded: timeout 300
multiclock off

[engines]
prove: smtbmc bitwuzla
reach: smtbmc bitwuzla
unbounded: abc pdr

[script]
read_slang --top asd_dispatch_formal asd_pkg.sv asd_ram_1p.sv asd_ram_1r1w.sv asd_dispatch_queue.sv asd_dispatch.sv asd_dispatch_formal.sv
prep -top asd_dispatch_formal
unbounded: chformal -assert -remove c:* c:p_one_outcome %d c:p_quiet_after_abort %d c:p_context_of_turn %d

[files]
../../rtl/asd_pkg.sv
../../rtl/asd_ram_1p.sv
../../rtl/asd_ram_1r1w.sv
../../rtl/asd_dispatch_queue.sv
../../rtl/asd_dispatch.sv
asd_dispatch_formal.sv
