set clock_period 3000
set input_delay_max [expr {$clock_period * $::env(PORT_DELAY_SHARE)}]
set input_delay_min 0
set output_delay_max [expr {$clock_period * $::env(PORT_DELAY_SHARE)}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# A layout refers the port delays to its own clock tree once the tree is built, in the step
# after clock tree synthesis. Until then the ideal edge serves, and no hold is repaired.

# PORT DELAYS
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# PORT GATE BUDGETS
# The run of the port gates alone stands for their place between the units and the block's
# ports, and its floorplan sets both variables. rst_n arrives later by the net from the block's
# pin, and a data input arrives as late as a unit output may, which leaves the gate its own
# allowance of the unit's output budget. The synchronized reset comes from a flop, as any
# input of a unit does.
if {[info exists ::env(RESET_INPUT_EXTRA)]} {
  set_input_delay -max [expr {$input_delay_max + $::env(RESET_INPUT_EXTRA)}] -clock clk \
    [get_ports rst_n]
}
if {[info exists ::env(DATA_INPUT_BUDGET)]} {
  set data_inputs {}
  foreach port $inputs {
    if {[get_name $port] ni {rst_n rst_sync_n}} {
      lappend data_inputs $port
    }
  }
  set_input_delay -max [expr {$clock_period - $output_delay_max - $::env(DATA_INPUT_BUDGET)}] \
    -clock clk $data_inputs
}

# RESET
# Before placement the reset is false-pathed from the port, into every async reset pin and into
# every black-boxed unit, because no reset net is buffered until placement. Only data pins are
# timed there. A layout keeps the reset timed, so recovery and removal are checked on every
# async reset pin.
if {![info exists ::env(SYN_STAGE)] || $::env(SYN_STAGE) ne "pnr"} {
  set_false_path -from [get_ports rst_n]
  set_false_path -to [all_registers -async_pins]
  set unit_resets [get_pins -quiet */rst_n]
  if {[llength $unit_resets] > 0} {
    set_false_path -through $unit_resets
  }
}
