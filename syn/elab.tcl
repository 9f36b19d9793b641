# Structural elaboration check of hnd_top with Yosys and slang
yosys -import

set params {}
foreach p [split [string trim [expr {[info exists ::env(HND_PARAMS)] ? $::env(HND_PARAMS) : ""}]] " "] {
  if {$p ne ""} {
    lappend params -G [string range $p 2 end]
  }
}

read_slang -D SYNTHESIS -I rtl/include -f rtl/hnd_top.f --top hnd_top {*}$params
hierarchy -check -top hnd_top
proc
opt_clean

# Every latch here is unintended
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr

# Undriven nets, multiple drivers and combinational loops
check -assert -noinit
