# 4 fakeregfile_128x64 (8.36 x 33.6 um) of the beat buffer, two in each column with their pins
# facing the rows between the columns, which are 125 by 94 um. The width is set by the 2,494
# ports, which take about 240 um of the top and bottom edges at 10 pins per um, and the height
# gives the cells about 40% of the rows.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 150 98
export CORE_AREA = 2 2 148 96
include $(SYN_DIR)/floorplan/macro_ring.mk
export FLOORPLAN_ROW_DEPTH = 1
export FLOORPLAN_TALL_FIRST = 1
# A cut every 0.54 um between the M1 and M2 rails, which keeps detailed route within memory on
# a die of this size
export PDN_TCL = $(SYN_DIR)/pdn_sparse_rail_vias.tcl
