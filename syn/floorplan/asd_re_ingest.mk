# 35 fakeregfile_128x64 (8.36 x 33.6 um). Each column takes 5 macros and each row 7 stacks of
# two at a pitch of 18.36 um, which makes 38 places, and the core between the rows is 129 by
# 52 um. A pin channel keeps 6 um of rows between the halos, because the buffers that drive
# the write data of a macro are placed beside its pins.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 170 195
export CORE_AREA = 2 2 168 193
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
export FLOORPLAN_CHANNEL = 10
export FLOORPLAN_SPACING = 1.08
export FLOORPLAN_ROW_DEPTH = 2
# The macro columns cover the left and right edges.
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
