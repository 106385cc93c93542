# A die of 20 um for the three flops of the synchronizer, because a die sized from the cells
# alone has no room for the power grid and the pins
export CORE_UTILIZATION =
export DIE_AREA = 0 0 20 20
export CORE_AREA = 2.16 2.16 17.84 17.84
