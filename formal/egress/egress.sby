[tasks]
prove
reach
unbounded

[options]
prove: mode bmc
prove: depth 20
reach: mode cover
reach: depth 30
unbounded: mode prove
unbounded: timeout 300
multiclock off

[engines]
prove: smtbmc bitwuzla
reach: smtbmc bitwuzla
unbounded: abc pdr

[script]
read_slang --top asd_egress_formal asd_pkg.sv asd_ram_1p.sv asd_ram_1r1w.sv asd_egress_fifo.sv asd_egress.sv asd_egress_formal.sv
prep -top asd_egress_formal
# The small RAMs become registers, which the solvers take far faster than arrays.
memory_map
opt_clean
unbounded: chformal -assert -remove c:* c:p_drop_only_when_full %d c:p_word_was_read %d c:p_word_on_its_slot %d c:p_no_hit_on_stale %d

[files]
../../rtl/asd_pkg.sv
../../rtl/asd_ram_1p.sv
../../rtl/asd_ram_1r1w.sv
../../rtl/asd_egress_fifo.sv
../../rtl/asd_egress.sv
asd_egress_formal.sv
