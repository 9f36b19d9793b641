# Structural elaboration check of hnd_top with Yosys and slang

set params {}
if {[info exists ::env(HND_PARAMS)]} {
  foreach p [split [string trim $::env(HND_PARAMS)] " "] {
    if {$p ne ""} {
      lappend params -G [string range $p 2 end]
    }
  }
}

yosys read_slang -D SYNTHESIS -I rtl/include -f rtl/hnd_top.f --top hnd_top {*}$params
yosys hierarchy -check -top hnd_top
yosys proc
yosys opt_clean

# Every latch here is unintended
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Undriven nets, multiple drivers and combinational loops
yosys check -assert -noinit
