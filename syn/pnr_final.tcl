# FINAL CHECKS ON THE ROUTED TREE
# The port delays are referred again on the routed tree, as the retime does, so that a layout
# and its retime are judged against the same reference pins.
source $::env(SYN_DIR)/pnr_port_delays.tcl
asd_refer_port_delays
source $::env(SYN_DIR)/pnr_checks.tcl
