`verilator_config

lint_off -file "*/build/gate/flat/*"
