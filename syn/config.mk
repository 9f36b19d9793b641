# OpenROAD flow configuration of Hunedoara-SCL on ASAP7, for synthesis and layout
#
# The top, its parameters and extra defines come from make or the environment, so the
# layout can drive the same file for any unit:
#   HND_TOP      top module (default hnd_top)
#   HND_PARAMS   top parameters as NAME=VALUE words, for example "NumEngines=1"
#   HND_DEFINES  extra defines as slang arguments, for example "-D HND_NMAX=128"
#   HND_KEEP     modules kept as their own hierarchy in the netlist

HND_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

HND_TOP ?= hnd_top
HND_PARAMS ?=
HND_DEFINES ?=
HND_KEEP ?=

export PLATFORM = asap7
export DESIGN_NAME = $(HND_TOP)
export DESIGN_NICKNAME = hnd

# Sources in compile order, from the project's file list
export VERILOG_FILES = $(addprefix $(HND_ROOT)/,$(filter %.sv,$(shell cat $(HND_ROOT)/rtl/hnd_top.f)))
export VERILOG_INCLUDE_DIRS = $(HND_ROOT)/rtl/include
export VERILOG_DEFINES = -D HND_ASAP7_MACROS $(HND_DEFINES)
export VERILOG_TOP_PARAMS = $(subst =, ,$(HND_PARAMS))
export SDC_FILE = $(HND_ROOT)/syn/hnd_top.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# The engine's LLR and partial-sum memories are meant as flops, and every array that
# should become a macro goes through hnd_ram_1p, so any inferred memory is mapped to
# flops whatever its size.
export SYNTH_MEMORY_MAX_BITS = 1000000

# Unit hierarchy for the per-unit report. The canonicalize hook marks the named units,
# and a large keep size leaves only those as hierarchy, so everything else is flattened
# into its parent as usual.
ifneq ($(strip $(HND_KEEP)),)
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_CANONICALIZE_TCL = $(HND_ROOT)/syn/keep.tcl
export HND_KEEP
endif

# CCE store macro
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*

# Corners: slow (WC) for setup, fast (BC) for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# The last hold repair runs after global routing, and the routed clock nets add a
# few picoseconds of skew (hnd_csr ended at -3.1 ps at BC with no margin), so we
# repair hold to a 20 ps margin.
export HOLD_SLACK_MARGIN ?= 20
