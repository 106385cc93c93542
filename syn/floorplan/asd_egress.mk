# 28 fakeregfile_128x64 (8.36 x 33.6 um) and 5 fakeregfile_64x64 (8.36 x 28 um). Each column
# takes 4 macros and each row 13 at a pitch of 18.36 um, which makes 34 places, and the core
# between the rows is 239 by 77 um. A pin channel keeps 6 um of rows between the halos, because
# the buffers that drive the write data of a macro are placed beside its pins.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 280 150
export CORE_AREA = 2 2 278 148
include $(SYN_DIR)/floorplan/macro_ring.mk
export FLOORPLAN_ROW_DEPTH = 1
# A cut every 0.54 um between the M1 and M2 rails, which keeps detailed route within memory on
# a die of this size
export PDN_TCL = $(SYN_DIR)/pdn_sparse_rail_vias.tcl
# Detailed route took 33 ps of removal slack off the reset tree after it was repaired with the
# default 20 ps margin
export HOLD_SLACK_MARGIN = 80
