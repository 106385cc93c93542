# 28 fakeregfile_128x64 (8.36 x 33.6 um) and 5 fakeregfile_64x64 (8.36 x 28 um). Each column
# takes 4 macros and each row 13 at a pitch of 13.36 um, which makes 34 places, and the core
# between the rows is 179 by 77 um, three times the cell area of synthesis.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 210 150
export CORE_AREA = 2 2 208 148
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
export FLOORPLAN_CHANNEL = 5
export FLOORPLAN_SPACING = 1.08
export FLOORPLAN_ROW_DEPTH = 1
# The macro columns cover the left and right edges.
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
