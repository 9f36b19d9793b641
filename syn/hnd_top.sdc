# Hunedoara-SCL timing constraints, for synthesis and layout (units: ps, as on ASAP7)
#
# The same file serves every top that the flow lays out, so ports are found with
# all_inputs and all_outputs rather than by name. Every exception says why it is there.

set clk_port_name clk_i
set clk_period 3000

# Port budgets: the neighbours register their side of every interface, so a port
# path gets 20% of the cycle at most and must still hold for a fast launch.
#
# The 20 ps minimum input delay is a floor for synthesis and placement only. Against a
# propagated clock it would treat the neighbour's flop as if it had no clock latency,
# and a unit laid out alone then needs hold buffers on every input (about 22,000 in
# hnd_ratercv). The layout therefore replaces it after CTS by the smallest clock-to-Q
# at the fast corner, counted from the clock pin of the unit's earliest flop
# (-reference_pin), because a neighbour on the same clock tree launches no earlier than
# that. Each corner then adds its own insertion delay. This holds for the top as long
# as no flop of a neighbour sees a shorter insertion delay than the unit's own. The
# maximum input delay keeps its value but also counts from that pin after CTS, and the
# output minimum delay stays at 20 ps.
set io_max [expr {$clk_period * 0.2}]
set io_min 20

# The PE array is laid out alone with no clock port, so a virtual clock times its ports
if {[llength [get_ports -quiet $clk_port_name]] > 0} {
  create_clock -name core_clock -period $clk_period [get_ports $clk_port_name]
} else {
  create_clock -name core_clock -period $clk_period
}
# Setup keeps 50 ps for jitter and skew. A hold check compares launch and capture on the
# same edge, so period jitter drops out, and 20 ps still covers the skew that a unit laid
# out alone cannot see from its neighbours.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# Only hnd_top (and the synchronizer alone) has the raw reset as its rst_ni. In every
# unit that the layout takes alone, rst_ni is the synchronizer's flop output, which drives
# the reset pins of the unit's flops, so there it is timed like any data input and
# its recovery and removal checks are real. OpenSTA has no remove_from_collection, so
# the raw reset is filtered by name.
set reset_async [expr {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) in {hnd_top hnd_rst_sync}}]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {!$reset_async || [get_full_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}

set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The raw reset is asserted asynchronously and released through the two-flop
# synchronizer, so no timing path starts there.
if {$reset_async && [llength [get_ports -quiet rst_ni]] > 0} {
  set_false_path -from [get_ports rst_ni]
}

# Before placement the synchronized reset is one unbuffered net to every flop, so the
# synthesis timing run turns recovery and removal checks off itself. The layout times
# them from placement on, and its final report fails a build whose resettable flops
# have no recovery or removal check.
