# PORT DELAYS ON THE TREE
# Every unit sits behind one balanced clock tree, so the neighbouring flops that drive the inputs
# and capture the outputs are clocked with the unit's own flops, not on the ideal edge. Once the
# tree is built, the port delays are referred to the unit's earliest clock pin at the inputs and
# to its latest at the outputs. The maximum delays grow by the skew between the two, so that
# setup is judged against the latest launch and the earliest capture, and hold against the
# earliest launch and the latest capture.
proc asd_refer_port_delays {} {
  set early ""
  set late ""
  foreach pin [all_registers -clock_pins] {
    set arrival_min [get_property $pin arrival_min_rise]
    set arrival_max [get_property $pin arrival_max_rise]
    if {![string is double -strict $arrival_min] || ![string is double -strict $arrival_max]} {
      continue
    }
    if {$early eq "" || $arrival_min < $early_arrival} {
      set early $pin
      set early_arrival $arrival_min
    }
    if {$late eq "" || $arrival_max > $late_arrival} {
      set late $pin
      set late_arrival $arrival_max
    }
  }
  if {$early eq ""} {
    error "no clocked register pin to refer the port delays to"
  }

  set skew [expr {$late_arrival - $early_arrival}]
  set delay_max [expr {[get_property [get_clocks clk] period] * $::env(PORT_DELAY_SHARE) + $skew}]
  set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
  unset_input_delay -clock clk $inputs
  unset_output_delay -clock clk [all_outputs]
  set_input_delay -min 0 -clock clk -reference_pin $early $inputs
  set_input_delay -max $delay_max -clock clk -reference_pin $early $inputs
  set_output_delay -min 0 -clock clk -reference_pin $late [all_outputs]
  set_output_delay -max $delay_max -clock clk -reference_pin $late [all_outputs]
  puts [format "port delays: inputs on %s at %.1f ps, outputs on %s at %.1f ps, maximum %.1f ps" \
    [get_full_name $early] $early_arrival [get_full_name $late] $late_arrival $delay_max]
}
