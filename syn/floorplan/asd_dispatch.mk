# 6 fakeram7_256x256 (33.25 x 84 um) of the ready queue, 4 fakeregfile_128x64 (8.36 x 33.6
# um) of the budget table and 4 of the budget window. The queue macros fill the two columns,
# three each, and the register files the rows, four each at a pitch of 18.36 um. The core
# between the rows is 75 by 185 um.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 165 260
export CORE_AREA = 2 2 163 258
include $(SYN_DIR)/floorplan/macro_ring.mk
export FLOORPLAN_ROW_DEPTH = 1
export FLOORPLAN_TALL_FIRST = 1
# A cut every 0.54 um between the M1 and M2 rails, which keeps detailed route within memory on
# a die of this size
export PDN_TCL = $(SYN_DIR)/pdn_sparse_rail_vias.tcl
