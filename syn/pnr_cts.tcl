# REPAIR AFTER CLOCK TREE
# The flow's own repair after clock tree synthesis is skipped, so that setup and hold are
# repaired once, against port delays referred to the finished tree.
source $::env(SYN_DIR)/pnr_port_delays.tcl
asd_refer_port_delays
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
