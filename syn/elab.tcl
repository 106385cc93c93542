yosys -import

set top $::env(ELAB_TOP)
set design $top
if {[info exists ::env(ELAB_LABEL)]} {
  set design $::env(ELAB_LABEL)
}
set files $::env(ELAB_FILES)
set params {}
if {[info exists ::env(ELAB_PARAMS)]} {
  foreach assignment $::env(ELAB_PARAMS) {
    lappend params -G $assignment
  }
}
set log_dir $::env(ELAB_LOG_DIR)
file mkdir $log_dir

# HIERARCHY
# A black-boxed module is checked by the flat run only, and so are loops through module ports.
set flat 1
if {[info exists ::env(ELAB_HIERARCHY)] && $::env(ELAB_HIERARCHY) eq "keep"} {
  set flat 0
}
set hierarchy_options {}
if {!$flat} {
  lappend hierarchy_options --keep-hierarchy
}
if {[info exists ::env(ELAB_BLACKBOX)]} {
  foreach module $::env(ELAB_BLACKBOX) {
    lappend hierarchy_options --blackboxed-module $module
  }
}

# UNDRIVEN SIGNALS
# read_slang drives a never-assigned variable with X, so undriven signals are taken from the
# slang analysis before the netlist hides them.
set read_log "$log_dir/slang.log"
catch {exec slang --top $top -f $files {*}$params -Wunassigned-variable -Wundriven-net \
  > $read_log 2>@1}
set handle [open $read_log r]
set undriven [regexp -all -line -- {never assigned a value|is never driven} [read $handle]]
close $handle

# ELABORATE
read_slang -f $files --top $top {*}$params {*}$hierarchy_options
hierarchy -check -top $top
yosys proc
if {$flat} {
  flatten
}
opt_clean

# LATCHES
set failures 0
set latch_log "$log_dir/latches.log"
tee -q -o $latch_log select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*
set handle [open $latch_log r]
set latches [regexp -all -line -- {^\S+/\S+} [read $handle]]
close $handle
if {$latches > 0} {
  puts "elab $design: latches FAIL ($latches, see $latch_log)"
  incr failures
} else {
  puts "elab $design: latches PASS"
}

# NET CHECKS
set check_log "$log_dir/check.log"
tee -q -o $check_log check
set handle [open $check_log r]
set report [read $handle]
close $handle

set matched 0
set categories {
  "combinational loops" {found logic loop}
  "undriven nets" {is used but has no driver}
  "multiply driven nets" {multiple conflicting drivers}
}
foreach {label pattern} $categories {
  set hits [regexp -all -line -- "$pattern" $report]
  incr matched $hits
  if {$label eq "undriven nets"} {
    incr hits $undriven
  }
  if {$hits > 0} {
    puts "elab $design: $label FAIL ($hits, see $check_log and $read_log)"
    incr failures
  } else {
    puts "elab $design: $label PASS"
  }
}

set warnings [expr {[regexp -all -line -- {^Warning:} $report] - $matched}]
if {$warnings > 0} {
  puts "elab $design: other check warnings FAIL ($warnings, see $check_log)"
  incr failures
}

if {$failures > 0} {
  exit 1
}
