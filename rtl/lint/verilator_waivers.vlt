`verilator_config
// Package constants serve several builds, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/hnd_pkg.sv"
