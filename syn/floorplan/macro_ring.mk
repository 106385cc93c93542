export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
export FLOORPLAN_CHANNEL = 10
export FLOORPLAN_SPACING = 1.08
# The macro columns cover the left and right edges.
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
