`verilator_config

// The testbench forces the read register of the reorder-buffer RAMs on a read of an address
// that is written on the same cycle.
lint_off -rule MULTIDRIVEN -file "*rtl/asd_ram_1r1w.sv" -match "*'rdata_q'*"
