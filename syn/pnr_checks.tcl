# CLOCKS
set checks_file [open $::env(REPORTS_DIR)/6_checks.rpt w]
puts $checks_file "recovery_removal_checks [sta::recovery_removal_checks_enabled]"
puts $checks_file "preset_clear_arcs [sta::preset_clr_arcs_enabled]"
foreach clock [all_clocks] {
  puts $checks_file [format "clock %s period %.1f" [get_name $clock] [get_property $clock period]]
}

# CONSTRAINT CHECKS
# The worst slack leaves out every endpoint without a required time, such as an output without an
# output delay or a register without a clock, so the warnings of check_setup are written as well.
# A warning that does not give its own count counts once.
sta::redirect_string_begin
check_setup -verbose
set setup_text [sta::redirect_string_end]
set constraint_warnings 0
foreach line [split $setup_text "\n"] {
  if {![string match "Warning*" $line]} {
    continue
  }
  if {![regexp {^Warning: There (?:is|are) ([0-9]+) (.+)\.$} $line -> count kind]} {
    set count 1
    set kind [string trim [regsub {^Warning:?} $line ""]]
  }
  incr constraint_warnings $count
  puts $checks_file [format "constraint %d %s" $count $kind]
}

# PORT DELAYS
# check_setup takes a port with a maximum delay and no minimum as constrained, and the hold paths
# of such a port are not timed at all. Every port but the clock must therefore show an early and
# a late time for both edges at every corner. An output tied to a constant has no time at all and
# is left to check_setup.
proc asd_port_times_complete {command port corner} {
  sta::redirect_string_begin
  $command -scene $corner -digits 1 $port
  set text [sta::redirect_string_end]
  if {[string trim $text] eq ""} {
    return 1
  }
  set time {-?[0-9.]+}
  return [regexp "\\(clk \\^\\) r $time:$time f $time:$time" $text]
}

set incomplete_ports 0
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports -quiet clk]]
foreach {command ports} [list report_arrival $inputs report_required [all_outputs]] {
  foreach port $ports {
    foreach corner $::env(CORNERS) {
      if {![asd_port_times_complete $command $port $corner]} {
        incr incomplete_ports
        break
      }
    }
  }
}
if {$incomplete_ports > 0} {
  incr constraint_warnings $incomplete_ports
  puts $checks_file "constraint $incomplete_ports ports without a minimum and a maximum delay"
}

# TIMING EXCEPTIONS
# A layout is timed without exceptions, and an exception takes its paths out of the worst slack
# with no warning of check_setup (a false path from rst_n drops every recovery and removal check),
# so each one in the constraints of the layout counts as a warning.
set exception_commands {set_false_path set_multicycle_path set_max_delay set_min_delay
  set_disable_timing set_case_analysis set_logic_zero set_logic_one set_logic_dc set_clock_groups}
set sdc_file [file join $::env(REPORTS_DIR) 6_checks.sdc]
write_sdc -no_timestamp $sdc_file
set sdc [open $sdc_file]
set sdc_text [read $sdc]
close $sdc
file delete $sdc_file
set exceptions 0
foreach line [split $sdc_text "\n"] {
  if {[regexp {^\s*(\w+)} $line -> command] && $command in $exception_commands} {
    incr exceptions
  }
}
if {$exceptions > 0} {
  incr constraint_warnings $exceptions
  puts $checks_file "constraint $exceptions timing exceptions"
}
puts $checks_file "constraint_warnings $constraint_warnings"

# CORNER TIMING
# The flow's final report gives the worst slack over both corners together, so each corner's
# setup and hold figures are written here, with its failing paths. Setup includes recovery
# and hold includes removal on the async reset pins.
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack -corner $corner -$min_max]
    set total [sta::total_negative_slack -corner $corner -$min_max]
    puts $checks_file [format "corner %s %s worst %.1f total %.1f" $corner $check $worst $total]
    set path_ends [find_timing_paths -corner $corner -path_delay $min_max -slack_max 0 \
      -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
    foreach path_end $path_ends {
      set start [get_full_name [[[$path_end path] start_path] pin]]
      set end [get_full_name [$path_end pin]]
      set slack [sta::time_sta_ui [$path_end slack]]
      puts $checks_file [format "path %s %s %.1f %s %s %s" $corner $check $slack \
        [string map {" " _} [$path_end check_role]] $start $end]
    }
  }
}

# RESET ASSERTION
# A reset of the block alone is asserted within the input delay after a clock edge, while the
# neighbours keep sampling the outputs, so each path from rst_n through a clear pin to an output
# is timed against the port delays. OpenSTA leaves preset and clear arcs out by default, and they
# are enabled for this section alone, after the figures above. Only the block's own ports are
# taken, because inside the block every flop that a clear reaches is itself in reset or holds
# data that the reset makes invalid, and only the ports leave the reset domain.
set block_ports {}
foreach port [all_outputs] {
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] ""]
  if {[regexp {^(s_apb_.+|irq|s_axis_re_tready|m_axi_ch_.+|m_axis_llr_.+)$} $name]} {
    lappend block_ports $port
  }
}
set reset_ports [get_ports -quiet rst_n]
set clear_pins [all_registers -async_pins]
foreach pin $clear_pins {
  set is_clear_pin([get_full_name $pin]) 1
}

set arcs_enabled [sta::preset_clr_arcs_enabled]
sta::set_preset_clr_arcs_enabled 1
set reset_lines {}
set reset_reached {}
if {[llength $block_ports] > 0 && [llength $reset_ports] > 0 && [llength $clear_pins] > 0} {
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {setup max hold min} {
      set path_ends [find_timing_paths -from $reset_ports -through $clear_pins -to $block_ports \
        -corner $corner -path_delay $min_max -group_path_count [llength $block_ports] \
        -endpoint_path_count 1 -sort_by_slack]
      if {[llength $path_ends] == 0} {
        continue
      }
      set worst [sta::time_sta_ui [[lindex $path_ends 0] slack]]
      lappend reset_lines [format "reset_assertion %s %s worst %.1f" $corner $check $worst]
      foreach path_end $path_ends {
        set port [get_full_name [$path_end pin]]
        if {$port ni $reset_reached} {
          lappend reset_reached $port
        }
        set slack [sta::time_sta_ui [$path_end slack]]
        if {$slack >= 0} {
          continue
        }
        # The path lists its pins from the port back, so the first clear pin found is the last
        # one on the path, of the flop that drives the port
        set clear "-"
        foreach pin [[$path_end path] pins] {
          if {[info exists is_clear_pin([get_full_name $pin])]} {
            set clear [get_full_name $pin]
            break
          }
        }
        lappend reset_lines [format "reset_path %s %s %.1f %s %s" $corner $check $slack $clear $port]
      }
    }
  }
}
sta::set_preset_clr_arcs_enabled $arcs_enabled
puts $checks_file [format "reset_assertion ports %d reached %d" [llength $block_ports] \
  [llength $reset_reached]]

# Tied fields of the read address are never reached, so a handshake port whose flop lost its
# clear would hide among them in the count above. Each handshake port is counted on its own.
set handshakes 0
set handshakes_reached 0
foreach port $block_ports {
  set name [get_full_name $port]
  if {$name in {s_apb_pready irq s_axis_re_tready m_axi_ch_arvalid m_axi_ch_rready
      m_axis_llr_tvalid}} {
    incr handshakes
    if {$name in $reset_reached} {
      incr handshakes_reached
    }
  }
}
puts $checks_file [format "reset_assertion handshakes %d reached %d" $handshakes \
  $handshakes_reached]
foreach line $reset_lines {
  puts $checks_file $line
}

# PORT GATE
# The gates of asd_top take every block output low from the fall of the block's own rst_n pin,
# without a clear pin on the way, so their run times the fall of rst_n to every output.
if {$::env(DESIGN_NAME) eq "asd_port_gate" && [llength $clear_pins] == 0} {
  set gate_outputs [all_outputs]
  puts $checks_file [format "port_gate outputs %d" [llength $gate_outputs]]
  set gate_paths {}
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {setup max hold min} {
      set path_ends {}
      if {[llength $reset_ports] > 0 && [llength $gate_outputs] > 0} {
        set path_ends [find_timing_paths -fall_from $reset_ports -to $gate_outputs \
          -corner $corner -path_delay $min_max -group_path_count [llength $gate_outputs] \
          -endpoint_path_count 1 -sort_by_slack]
      }
      # No path at all is written as an untimed slack, which the report rejects
      set worst 1e30
      set reached {}
      foreach path_end $path_ends {
        set port [get_full_name [$path_end pin]]
        if {$port ni $reached} {
          lappend reached $port
        }
        set slack [sta::time_sta_ui [$path_end slack]]
        set worst [expr {min($worst, $slack)}]
        if {$slack < 0} {
          lappend gate_paths [format "port_gate_path %s %s %.1f %s" $corner $check $slack $port]
        }
      }
      puts $checks_file [format "port_gate %s %s worst %.1f reached %d" $corner $check $worst \
        [llength $reached]]
    }
  }
  foreach line $gate_paths {
    puts $checks_file $line
  }
}

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $checks_file "nets $signal_nets unrouted $unrouted_nets"

# OPEN NETS
# The parasitics are extracted from the routed wires, so a load pin that no wire reaches is
# missing from its driver's network. The check needs the extracted SPEF of the layout, because
# estimated parasitics reach every pin.
if { ![file exists $::env(RESULTS_DIR)/6_final.spef] } {
  error "no extracted parasitics in $::env(RESULTS_DIR)/6_final.spef for the open net check"
}
source $::env(SYN_DIR)/pnr_open_nets.tcl
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation_text [sta::redirect_string_end]
set open_drivers [asd_open_drivers $annotation_text asd_driver_has_loads]
if { [llength $open_drivers] > 0 } {
  puts $annotation_text
}
puts $checks_file "open_nets [llength $open_drivers]"
close $checks_file
