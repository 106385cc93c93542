set clock_period 3000
set io_delay [expr {$clock_period * 0.3}]

create_clock -name clk -period $clock_period [get_ports clk]

# DATA PORTS
# Reset is left untimed before placement because it is not yet buffered.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $io_delay -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_n]
