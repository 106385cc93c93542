`verilator_config

lint_off -file "*/build/gate/lib/*"

// The wrapper of a model library updates every output from every input in one block, so the
// loops it closes through the units around it are false and are settled at run time
lint_off -rule UNOPTFLAT
