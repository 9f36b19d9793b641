# Minimum input delay from the unit's own clock tree, set just before the CTS hold repair
#
# The reason is given in the SDC. The flow writes the new value into the SDC that global
# route reads, so the later stages keep it.

source [file join [file dirname [info script]] pnr_hold.tcl]

proc hnd_launch_delay {} {
  set clock_arrival [dict create]
  set clock_pin [dict create]
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if { [get_property [get_property $cell liberty_cell] is_memory] } {
      continue
    }
    # A flop that no clock reaches has no arrival and tells nothing about the tree
    set arrival [get_property $pin arrival_min_rise]
    if { [string is double -strict $arrival] } {
      dict set clock_arrival [get_full_name $cell] $arrival
      dict set clock_pin [get_full_name $cell] $pin
    }
  }
  if { [dict size $clock_arrival] == 0 } {
    return {}
  }

  set reference ""
  set insertion ""
  dict for {name arrival} $clock_arrival {
    if { $insertion eq "" || $arrival < $insertion } {
      set insertion $arrival
      set reference [dict get $clock_pin $name]
    }
  }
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
  return [list $reference $insertion $clock_to_q]
}

proc hnd_set_input_hold {} {
  # The same inputs as in the SDC, the reset port among them in every unit build
  set reset_async [expr {$::env(DESIGN_NAME) in {hnd_top hnd_rst_sync}}]
  set data_inputs {}
  foreach port [all_inputs -no_clocks] {
    if { !$reset_async || [get_full_name $port] ne "rst_ni" } {
      lappend data_inputs $port
    }
  }
  if { [llength $data_inputs] == 0 } {
    return
  }

  # A unit without flops (the PE array) has no tree to measure and keeps the SDC floor
  set measured [hnd_launch_delay]
  if { [llength $measured] == 0 } {
    set lines [list "input hold: no flop, min_input_delay left as in the SDC"]
  } else {
    # The arrivals read above are the earliest over both corners, so they are BC values.
    # As one fixed delay they would also stand for the neighbour at WC, whose clock comes
    # much later (176 against 108 ps in hnd_scl_result), and every input then failed hold
    # at WC. So the delay counts from the clock pin of the earliest flop, which each
    # corner times with its own insertion delay. The clock-to-Q stays the BC value, which
    # is short of every WC clock-to-Q by far more than another flop may lead the
    # reference at WC. The reference pin also holds for the maximum delay of the same
    # ports, so their setup budget now starts at that flop's clock too, which is stricter.
    lassign $measured reference insertion clock_to_q
    set launch [expr {floor($clock_to_q)}]
    set_input_delay -min $launch -clock core_clock -reference_pin $reference $data_inputs
    set line [format "input hold: insertion %.1f clock_to_q %.1f min_input_delay %.0f" \
      $insertion $clock_to_q $launch]
    set lines [list "$line from [get_full_name $reference] ports [llength $data_inputs]"]
    foreach scene $::env(CORNERS) {
      sta::redirect_string_begin
      report_clock_latency -scenes $scene -digits 1
      set latency [sta::redirect_string_end]
      foreach line [split $latency "\n"] {
        if { [regexp {^\s*([\d.]+)\s+network latency (\S+)$} $line -> value pin] } {
          lappend lines "input hold: $scene earliest flop clock $value at $pin"
          break
        }
      }
    }
  }
  set rpt [open $::env(REPORTS_DIR)/4_input_hold.rpt w]
  foreach line $lines {
    puts $line
    puts $rpt $line
  }
  close $rpt
}

rename repair_timing_helper hnd_budget_repair_timing_helper

proc repair_timing_helper { args } {
  hnd_set_input_hold
  hnd_budget_repair_timing_helper {*}$args
}
