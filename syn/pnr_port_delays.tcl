# PORT HOLD REFERENCE
# Every unit sits behind one balanced clock tree, so the neighbouring flops that drive the inputs
# and capture the outputs are clocked with the unit's own flops, not on the ideal edge. Once the
# tree is built, the minimum input delay is referred to the unit's earliest clock pin and the
# minimum output delay to its latest, so that the skew inside the unit is counted against hold.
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

  set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
  unset_input_delay -min -clock clk $inputs
  unset_output_delay -min -clock clk [all_outputs]
  set_input_delay -min 0 -clock clk -reference_pin $early $inputs
  set_output_delay -min 0 -clock clk -reference_pin $late [all_outputs]
  puts [format "port hold reference: inputs %s %.1f ps, outputs %s %.1f ps" \
    [get_full_name $early] $early_arrival [get_full_name $late] $late_arrival]
}
