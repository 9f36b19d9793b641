`verilator_config
// Package constants serve several builds, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/hnd_pkg.sv"
// The assertion macros read the asynchronous reset in disable iff, which Verilator
// counts as a synchronous use of the reset net
lint_off -rule SYNCASYNCNET -file "*"
