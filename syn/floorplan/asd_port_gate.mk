# The port gates take the budgets of their place in asd_top, through the port delays of the SDC.
export RESET_INPUT_EXTRA = $(RESET_PIN_NET_ALLOWANCE)
export DATA_INPUT_BUDGET = $(GATE_DATA_ALLOWANCE)
# A die of 25 um, because a die sized from the 79 gates alone leaves no room for the buffers of
# rst_n and no perimeter for the 159 pins
export CORE_UTILIZATION =
export DIE_AREA = 0 0 25 25
export CORE_AREA = 2.16 2.16 22.84 22.84
