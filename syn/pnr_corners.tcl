# Per-corner slack, reset checks and routed nets after the final extraction, read by pnr_report.py
#
# The flow's own report gives the worst slack over both corners together, so we
# ask the timer for each corner alone. It runs as the final report's post step, on
# the extracted parasitics and with propagated clocks.

set rpt [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Slack per corner
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set slack [sta::worst_slack -scene $corner $flag]
    set tns [sta::total_negative_slack -scene $corner $flag]
    puts $rpt [format "slack %s %s worst %.2f total_negative %.2f" $corner $check $slack $tns]
  }
}

# Recovery and removal per corner, or none where no reset pin is timed
foreach corner $::env(CORNERS) {
  foreach {check flag} {recovery max removal min} {
    set ends [find_timing_paths -path_group asynchronous -scenes $corner -path_delay $flag \
      -group_path_count 1]
    if { [llength $ends] == 0 } {
      puts $rpt "slack $corner $check none"
    } else {
      set slack [sta::time_sta_ui [[lindex $ends 0] slack]]
      puts $rpt [format "slack %s %s worst %.2f" $corner $check $slack]
    }
  }
}

# Reset pins without a check. A tie cell holds the unused set or reset pin of every
# flop, and every other asynchronous pin must have a recovery and a removal slack.
set tied_nets [dict create]
set reset_pins 0
set untimed 0
foreach pin [all_registers -async_pins] {
  set net [get_nets -quiet -of_objects $pin]
  if { $net eq "" } {
    incr reset_pins
    incr untimed
    continue
  }
  set name [get_full_name $net]
  if { ![dict exists $tied_nets $name] } {
    set tied 0
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
      if { [string match TIE* [get_property [get_cells -of_objects $driver] ref_name]] } {
        set tied 1
      }
    }
    dict set tied_nets $name $tied
  }
  if { [dict get $tied_nets $name] } {
    continue
  }
  incr reset_pins
  # An untimed pin reads INF, which Tcl also takes as a double
  foreach flag {slack_max slack_min} {
    set slack [get_property $pin $flag]
    if { ![string is double -strict $slack] || abs($slack) >= 1e29 } {
      incr untimed
      break
    }
  }
}
puts $rpt "reset pins $reset_pins untimed $untimed"

# Routed signal nets
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  if { [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $rpt "nets signal $nets unrouted $unrouted"

close $rpt
