[tasks]
prove
window
reach
unbounded

[options]
prove: mode bmc
prove: depth 16
window: mode bmc
window: depth 12
reach: mode cover
reach: depth 20
unbounded: mode prove
unbounded: timeout 300
multiclock off

[engines]
prove: smtbmc bitwuzla
window: smtbmc bitwuzla
reach: smtbmc bitwuzla
unbounded: abc pdr

[script]
read_slang --top asd_dispatch_formal asd_pkg.sv asd_ram_1p.sv asd_ram_1r1w.sv asd_dispatch_queue.sv asd_dispatch.sv asd_dispatch_formal.sv
prep -top asd_dispatch_formal
# The window properties take a shorter bound of their own.
prove: chformal -assert -remove c:p_pool_sum c:p_budget_formula c:p_pool_formula c:p_pool_within_cap c:p_window_occupancy
window: chformal -assert -remove c:* c:p_pool_sum %d c:p_budget_formula %d c:p_pool_formula %d c:p_pool_within_cap %d c:p_window_occupancy %d
unbounded: chformal -assert -remove c:* c:p_one_outcome %d c:p_quiet_after_abort %d c:p_context_of_turn %d

[files]
../../rtl/asd_pkg.sv
../../rtl/asd_ram_1p.sv
../../rtl/asd_ram_1r1w.sv
../../rtl/asd_dispatch_queue.sv
../../rtl/asd_dispatch.sv
asd_dispatch_formal.sv
