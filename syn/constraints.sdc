set clock_period 3000
set input_delay_max [expr {$clock_period * 0.3}]
set input_delay_min 0
set output_delay_max [expr {$clock_period * 0.3}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# A layout propagates the clock, so a flop of the unit captures about 0.42 to 0.46 ns after the
# ideal edge at the slow corner. Its inputs come from flops of the neighbouring units, which sit
# on the same clock tree and launch no earlier than that tree's insertion delay. The minimum
# input delay of a layout is therefore 0.40 ns, just below the insertion delay measured here,
# so that hold at the ports is checked against a balanced tree instead of an ideal launch.
if {[info exists ::env(SYN_STAGE)] && $::env(SYN_STAGE) eq "pnr"} {
  set input_delay_min 400
}

# PORT DELAYS
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# RESET
# Before placement the reset is false-pathed from the port and into every black-boxed unit,
# because the reset net is not buffered until placement. Only data pins are timed there. A
# layout keeps the reset timed, so recovery and removal are checked on every async reset pin.
if {![info exists ::env(SYN_STAGE)] || $::env(SYN_STAGE) ne "pnr"} {
  set_false_path -from [get_ports rst_n]
  set unit_resets [get_pins -quiet */rst_n]
  if {[llength $unit_resets] > 0} {
    set_false_path -through $unit_resets
  }
}
