# 6 fakeram7_256x256 (33.25 x 84 um) of the ready queue, three in each column with their pins
# facing the rows between the columns, which are 41 by 256 um. The width gives the cells about
# 40% of the rows, and the 1,375 ports take about 140 um of the top and bottom edges.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 116 260
export CORE_AREA = 2 2 114 258
include $(SYN_DIR)/floorplan/macro_ring.mk
export FLOORPLAN_ROW_DEPTH = 1
export FLOORPLAN_TALL_FIRST = 1
# A cut every 0.54 um between the M1 and M2 rails, which keeps detailed route within memory on
# a die of this size
export PDN_TCL = $(SYN_DIR)/pdn_sparse_rail_vias.tcl
