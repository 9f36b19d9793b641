# Per-corner slack and routed nets after the final extraction, read by pnr_report.py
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
