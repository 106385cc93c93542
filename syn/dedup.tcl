# MERGE REPEATED INSTANCES
# read_slang elaborates every instance into a module of its own, so the copies of one cell
# would each be synthesized again. Modules of one source module with equal contents are merged
# here and their instances pointed at the one that is kept.
if { [env_var_exists_and_non_empty SYNTH_BLACKBOXES] } {
  source [file join [file dirname [info script]] blackbox_params.tcl]
}

set dedup_input $::env(OBJECTS_DIR)/dedup_input.rtlil
set dedup_output $::env(OBJECTS_DIR)/dedup_output.rtlil
write_rtlil $dedup_input
puts [exec -- $::env(PYTHON_EXE) [file join [file dirname [info script]] dedup.py] \
  $dedup_input $dedup_output]
design -reset
read_rtlil $dedup_output
hierarchy -check -top $::env(DESIGN_NAME)
