`verilator_config

// The testbench deposits a start value into the cycle counter for the wrap test
lint_off -rule MULTIDRIVEN -file "*rtl/asd_timing.sv" -match "*'now_q'*"
lint_off -rule MULTIDRIVEN -file "*rtl/asd_timing.sv" -match "*'now_next_q'*"
