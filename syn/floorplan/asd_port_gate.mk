# The port gates take the budgets of their place in asd_top through the port delays of the SDC,
# in ps: 300 for the net from the block's rst_n pin to the gates, and 100 of a unit's output
# budget for the gate and its wires. Every unit with block ports has at least 181 ps of setup
# slack in its layout, which covers the 100.
export RESET_INPUT_EXTRA = 300
export DATA_INPUT_BUDGET = 100
# A die of 25 um, because a die sized from the 79 gates alone leaves no room for the buffers of
# rst_n and no perimeter for the 160 pins
export CORE_UTILIZATION =
export DIE_AREA = 0 0 25 25
export CORE_AREA = 2.16 2.16 22.84 22.84
