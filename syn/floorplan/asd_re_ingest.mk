# 35 fakeregfile_128x64 (8.36 x 33.6 um). Each column takes 5 macros and each row 7 stacks of
# two at a pitch of 18.36 um, which makes 38 places, and the core between the rows is 129 by
# 52 um. A pin channel keeps 6 um of rows between the halos, because the buffers that drive
# the write data of a macro are placed beside its pins.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 170 195
export CORE_AREA = 2 2 168 193
include $(SYN_DIR)/floorplan/macro_ring.mk
export FLOORPLAN_ROW_DEPTH = 2
# A cut every 0.54 um between the M1 and M2 rails, which keeps detailed route within memory on
# a die of this size
export PDN_TCL = $(SYN_DIR)/pdn_sparse_rail_vias.tcl
