# 6 fakeram7_256x256 (33.25 x 84 um) of the ready queue, 4 fakeregfile_128x64 (8.36 x 33.6
# um) of the budget table and 4 of the budget window. The core between the rows is 154 by 86 um,
# three times the cell area of synthesis.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 235 175
export CORE_AREA = 2 2 233 173
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
export FLOORPLAN_CHANNEL = 5
export FLOORPLAN_SPACING = 1.08
export FLOORPLAN_ROW_DEPTH = 1
# The macro columns cover the left and right edges.
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
