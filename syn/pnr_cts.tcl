# Minimum input delay from the unit's own clock tree, set just before the CTS hold repair
#
# The reason is given in the SDC. The flow writes the new value into the SDC that global
# route reads, so the later stages keep it.

source [file join [file dirname [info script]] pnr_hold.tcl]

proc hnd_launch_delay {} {
  set clock_arrival [dict create]
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if { [get_property [get_property $cell liberty_cell] is_memory] } {
      continue
    }
    # A flop that no clock reaches has no arrival and tells nothing about the tree
    set arrival [get_property $pin arrival_min_rise]
    if { [string is double -strict $arrival] } {
      dict set clock_arrival [get_full_name $cell] $arrival
    }
  }
  if { [dict size $clock_arrival] == 0 } {
    return {}
  }

  set insertion [tcl::mathfunc::min {*}[dict values $clock_arrival]]
  set clock_to_q {}
  foreach pin [all_registers -edge_triggered -output_pins] {
    set name [get_full_name [get_cells -of_objects $pin]]
    if { ![dict exists $clock_arrival $name] } {
      continue
    }
    set rise [get_property $pin arrival_min_rise]
    set fall [get_property $pin arrival_min_fall]
    if { ![string is double -strict $rise] || ![string is double -strict $fall] } {
      continue
    }
    set delay [expr {min($rise, $fall) - [dict get $clock_arrival $name]}]
    if { $clock_to_q eq "" || $delay < $clock_to_q } {
      set clock_to_q $delay
    }
  }
  if { $clock_to_q eq "" || $clock_to_q <= 0.0 } {
    error "input hold: no flop clock-to-Q found"
  }
  return [list $insertion $clock_to_q]
}

proc hnd_set_input_hold {} {
  set data_inputs {}
  foreach port [all_inputs -no_clocks] {
    if { [get_full_name $port] ne "rst_ni" } {
      lappend data_inputs $port
    }
  }
  if { [llength $data_inputs] == 0 } {
    return
  }

  # A unit without flops (the PE array) has no tree to measure and keeps the SDC floor
  set measured [hnd_launch_delay]
  if { [llength $measured] == 0 } {
    set line "input hold: no flop, min_input_delay left as in the SDC"
  } else {
    lassign $measured insertion clock_to_q
    set launch [expr {floor($insertion + $clock_to_q)}]
    set_input_delay -min $launch -clock core_clock $data_inputs
    set line [format "input hold: insertion %.1f clock_to_q %.1f min_input_delay %.0f ports %d" \
      $insertion $clock_to_q $launch [llength $data_inputs]]
  }
  puts $line
  set rpt [open $::env(REPORTS_DIR)/4_input_hold.rpt w]
  puts $rpt $line
  close $rpt
}

rename repair_timing_helper hnd_budget_repair_timing_helper

proc repair_timing_helper { args } {
  hnd_set_input_hold
  hnd_budget_repair_timing_helper {*}$args
}
