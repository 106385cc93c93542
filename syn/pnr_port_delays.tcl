# PORT DELAYS ON THE TREE
# Every unit sits behind one balanced clock tree, so the neighbouring flops that drive the inputs
# and capture the outputs are clocked with the unit's own flops, not on the ideal edge. Once the
# tree is built, the port delays are referred to the unit's own register clock pins, so that
# setup is judged against the latest launch and the earliest capture, and hold against the
# earliest launch and the latest capture, at every corner.
#
# A port takes a single reference pin for its minimum and maximum delays and for every corner,
# and OpenSTA reads that pin's early arrival on hold paths and its late arrival on setup paths.
# The earliest and latest pins are therefore found per corner from report_arrival (get_property
# arrival gives the extremes over all corners together), and each delay is offset so that the
# reference pin stands in for the right extreme at every corner.
proc asd_clock_arrival {pin corner} {
  sta::redirect_string_begin
  set failed [catch {report_arrival -scene $corner -digits 3 $pin} message]
  set text [sta::redirect_string_end]
  if {$failed} {
    error $message
  }
  if {![regexp {\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late]} {
    return {}
  }
  return [list $early $late]
}

proc asd_refer_port_delays {} {
  set corners $::env(CORNERS)
  set pins [all_registers -clock_pins]
  set skipped 0

  # A module without registers has no tree, so its port delays stay on the ideal edge
  if {[llength $pins] == 0} {
    puts "port delays: no register clock pin, delays kept on the ideal edge"
    return
  }

  # EXTREMES PER CORNER
  foreach pin $pins {
    set arrivals {}
    foreach corner $corners {
      lappend arrivals [asd_clock_arrival $pin $corner]
    }
    if {"" in $arrivals} {
      incr skipped
      continue
    }
    foreach corner $corners arrival $arrivals {
      lassign $arrival early late
      if {![info exists earliest($corner)] || $early < $earliest($corner)} {
        set earliest($corner) $early
        set earliest_pin($corner) $pin
      }
      if {![info exists latest($corner)] || $late > $latest($corner)} {
        set latest($corner) $late
        set latest_pin($corner) $pin
      }
    }
  }
  if {![info exists earliest([lindex $corners 0])]} {
    error "no clocked register pin to refer the port delays to"
  }

  # OFFSETS FROM THE REFERENCE PINS
  set input_corner [lindex $corners 0]
  set output_corner [lindex $corners 0]
  foreach corner $corners {
    if {$earliest($corner) < $earliest($input_corner)} {
      set input_corner $corner
    }
    if {$latest($corner) > $latest($output_corner)} {
      set output_corner $corner
    }
  }
  set input_pin $earliest_pin($input_corner)
  set output_pin $latest_pin($output_corner)
  set share [expr {[get_property [get_clocks clk] period] * $::env(PORT_DELAY_SHARE)}]
  set input_min 0.0
  set input_max 0.0
  set output_min 0.0
  set output_max 0.0
  foreach corner $corners {
    lassign [asd_clock_arrival $input_pin $corner] input_early input_late
    lassign [asd_clock_arrival $output_pin $corner] output_early output_late
    set input_min [expr {min($input_min, $earliest($corner) - $input_early)}]
    set input_max [expr {max($input_max, $latest($corner) - $input_late)}]
    set output_min [expr {min($output_min, $output_early - $latest($corner))}]
    set output_max [expr {max($output_max, $output_late - $earliest($corner))}]
  }
  set input_max [expr {$input_max + $share}]
  set output_max [expr {$output_max + $share}]

  # The delays are set over the ones in place, on the same clock edge, and never unset first.
  # OpenSTA keeps a deleted input delay in the list of its reference pin, and the next full
  # timing update (after the clear arcs are enabled, for one) reads it and crashes.
  set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
  set_input_delay -min $input_min -clock clk -reference_pin $input_pin $inputs
  set_input_delay -max $input_max -clock clk -reference_pin $input_pin $inputs
  set_output_delay -min $output_min -clock clk -reference_pin $output_pin [all_outputs]
  set_output_delay -max $output_max -clock clk -reference_pin $output_pin [all_outputs]

  foreach corner $corners {
    puts [format "port delays %s: earliest %s at %.1f ps, latest %s at %.1f ps" $corner \
      [get_full_name $earliest_pin($corner)] $earliest($corner) \
      [get_full_name $latest_pin($corner)] $latest($corner)]
  }
  puts [format "port delays: inputs on %s, minimum %.1f ps, maximum %.1f ps" \
    [get_full_name $input_pin] $input_min $input_max]
  puts [format "port delays: outputs on %s, minimum %.1f ps, maximum %.1f ps" \
    [get_full_name $output_pin] $output_min $output_max]
  if {$skipped > 0} {
    puts "port delays: $skipped register clock pins without a rising clock arrival left out"
  }
}
