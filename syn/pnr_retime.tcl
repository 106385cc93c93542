# RETIME
# A finished layout is timed again from its routed database and parasitics with the SDC of the
# repository and port delays referred to its tree, so that a run laid out before a change of
# the port constraints is judged by the constraints of this release.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
source $::env(SYN_DIR)/pnr_final.tcl
