# 48 fakeregfile_128x64 (8.36 x 33.6 um). Each column takes 5 macros and each row 10 stacks of
# two at a pitch of 15.36 um, which makes 50 places, and the core between the rows is 155 by
# 52 um, twice the cell area of synthesis.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 190 195
export CORE_AREA = 2 2 188 193
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
export FLOORPLAN_CHANNEL = 7
export FLOORPLAN_SPACING = 1.08
export FLOORPLAN_ROW_DEPTH = 2
# The macro columns cover the left and right edges.
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
