# The drivers that report_parasitic_annotation lists with no network, or with a network that
# misses some of their loads. A driver without a network counts only when has_loads says that it
# has loads, because an unused input or a dummy clock load has no network either.
proc asd_open_drivers { text has_loads } {
  set open_drivers {}
  set section ""
  array set found {}
  array set listed {unannotated 0 partial 0}
  foreach line [split $text "\n"] {
    if { [regexp {^Found ([0-9]+) unannotated drivers\.$} $line -> count] } {
      set section unannotated
      set found($section) $count
    } elseif { [regexp {^Found ([0-9]+) partially unannotated drivers\.$} $line -> count] } {
      set section partial
      set found($section) $count
    } elseif { $section ne "" && [regexp {^ (\S+)$} $line -> driver] } {
      incr listed($section)
      if { $section eq "partial" || [{*}$has_loads $driver] } {
        lappend open_drivers $driver
      }
    } elseif { $section eq "partial" && [regexp {^  \S+$} $line] } {
      continue
    } elseif { [string trim $line] ne "" } {
      error "unparsed line of report_parasitic_annotation: '$line'"
    }
  }

  # COUNTS
  foreach section {unannotated partial} {
    if { ![info exists found($section)] } {
      error "report_parasitic_annotation gave no count of $section drivers"
    }
    if { $found($section) != $listed($section) } {
      error "report_parasitic_annotation counts $found($section) $section drivers\
        and lists $listed($section)"
    }
  }
  return $open_drivers
}

# A name that is neither a pin nor a port of the block counts as a driver with loads.
proc asd_driver_has_loads { name } {
  set block [ord::get_db_block]
  set term [$block findITerm $name]
  if { $term eq "NULL" } {
    set term [$block findBTerm $name]
  }
  if { $term eq "NULL" } {
    return 1
  }
  set net [$term getNet]
  if { $net eq "NULL" } {
    return 0
  }
  return [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] >= 2 }]
}
