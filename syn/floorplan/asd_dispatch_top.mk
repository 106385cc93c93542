# 4 fakeregfile_128x64 (8.36 x 33.6 um) of the budget table and 4 of the budget window, with the
# ready queue in a port shell. Each column takes one macro and the bottom row six at a pitch of
# 18.36 um. The width is set by the 2,539 ports, which take about 250 um of the top and bottom
# edges, and the height gives the cells about 40% of the rows.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 158 55
export CORE_AREA = 2 2 156 53
include $(SYN_DIR)/floorplan/macro_ring.mk
export FLOORPLAN_ROW_DEPTH = 1
# A cut every 0.54 um between the M1 and M2 rails, which keeps detailed route within memory on
# a die of this size
export PDN_TCL = $(SYN_DIR)/pdn_sparse_rail_vias.tcl
