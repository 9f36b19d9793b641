# Slow-corner timing of the synthesized netlist against the SDC

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Before placement the reset net is unbuffered, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

set report [open $::env(REPORTS_DIR)/synth_timing.txt w]
puts $report "corner: $::env(CORNER)"
puts $report "period: [get_property [get_clocks core_clock] period]"
puts $report "wns: [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $report "tns: [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $report "failing endpoints: [sta::endpoint_violation_count max]"
close $report

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end \
  > $::env(REPORTS_DIR)/synth_endpoints.txt
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1 \
  > $::env(REPORTS_DIR)/synth_paths.txt
