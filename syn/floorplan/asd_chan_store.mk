# 34 fakeram7_256x256 (33.25 x 84 um) and 14 fakeram7_128x64 (16.72 x 21.6 um), taken per bank
# as 13 Q^H tiles, 7 noise tiles and 4 R tiles. The core between the rows is 356 by 61 um, six
# times the cell area of synthesis.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 440 405
export CORE_AREA = 2 2 438 403
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
export FLOORPLAN_CHANNEL = 7
export FLOORPLAN_SPACING = 1.08
export FLOORPLAN_ROW_DEPTH = 2
# The macro columns cover the left and right edges.
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
