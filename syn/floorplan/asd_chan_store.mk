# 34 fakeram7_256x256 (33.25 x 84 um) and 14 fakeram7_128x64 (16.72 x 21.6 um), taken per bank
# as 13 Q^H tiles, 7 noise tiles and 4 R tiles. The core between the rows is 439 by 62 um. A pin
# channel keeps 6 um of rows between the halos, because the buffers that drive the write data
# of a macro are placed beside its pins.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 530 405
export CORE_AREA = 2 2 528 403
include $(SYN_DIR)/floorplan/macro_ring.mk
export FLOORPLAN_ROW_DEPTH = 2
# A cut every 0.54 um between the M1 and M2 rails, which keeps detailed route within memory on
# a die of this size
export PDN_TCL = $(SYN_DIR)/pdn_sparse_rail_vias.tcl
