# Gate-level runs of the synthesized top, included by the Makefile
#
# Every run defaults to the reduced netlist (one engine, N_MAX = 128). Verilator could
# not build that netlist in an hour, so every netlist run is in Icarus, and the top-level
# case reaches the Verilator testbench through the trace replay of gate-top. Another
# netlist can be given by path, for example the full default build of make synth:
#   make gate-top GATE_TOP_NETLIST=build/synth/results/asap7/hnd/default/1_2_yosys.v \
#     GATE_TOP_DEFINES= GATE_TOP_PARAMS= GATE_CASES=dv/tests/cases/top_carriers.txt

GATE_WORK ?= $(BUILD)/gate
GATE_CORES ?= 2
GATE_TIMEOUT ?= 3600

GATE_REDUCED_DEFINES := -DHND_NMAX=128
GATE_REDUCED_PARAMS := NumEngines=1

# The units and the engine's own units stay modules of their own in the netlist, so
# the simulators elaborate a few hundred module bodies instead of one flat top, and
# the synthesis log counts the cells of each.
GATE_KEEP := $(sort $(SYNTH_KEEP) $(SYNTH_ENGINE_KEEP) hnd_crc_pos hnd_crc_fetch hnd_crc_apply \
  hnd_crc_payload hnd_crc_final hnd_scl_evtq)
GATE_REDUCED_NETLIST := $(GATE_WORK)/reduced/results/asap7/hnd/base/1_2_yosys.v

GATE_NETLIST ?= $(GATE_REDUCED_NETLIST)
GATE_TOP_NETLIST ?= $(GATE_REDUCED_NETLIST)
GATE_TOP_DEFINES ?= $(GATE_REDUCED_DEFINES)
GATE_TOP_PARAMS ?= -GNumEngines=1
GATE_CASES ?= $(addprefix dv/tests/cases/reduced/top_,$(addsuffix .txt,gate gate_levels gate_pending gate_ring))

# ID register value of the release, from the register header. An empty value leaves the
# define without a number, so the register bench does not build.
GATE_BLOCK_ID := $(shell $(PYTHON) -c "import re; h = open('sw/include/hnd_regs.h').read(); \
  print('%04X%02X%02X' % tuple(int(re.search(r'define ' + n + r'\s+(\w+?)u\b', h).group(1), 0) \
  for n in ('HND_ID_TAG', 'HND_VERSION_MAJOR', 'HND_VERSION_MINOR')))")

GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(wildcard $(GATE_CELL_DIR)/empty.v)
GATE_RAM := dv/gate/fakeram7_2048x39.sv
GATE_PKG := dv/gate/tb_gate_pkg.sv
GATE_TB_TOP := rtl/hnd_pkg.sv rtl/hnd_tables.sv dv/top/tb_top_pkg.sv dv/top/tb_top_checks.sv \
  dv/top/tb_top_cover.sv \
  dv/top/tb_top.sv dv/top/tb_top_regs.c

GATE_RTL := $(filter-out rtl/hnd_pkg.sv rtl/hnd_tables.sv,$(filter %.sv,$(shell cat $(RTL_F))))
GATE_VERILATOR := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
  --x-assign unique --x-initial unique -O1 -j $(GATE_CORES) $(INC) -Idv/gate --top-module tb_top -o sim \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"

# The five RVT model files and empty.v must all be found, or the netlist elaborates
# with missing cells.
gate_check = test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }; \
  test $(words $(GATE_CELLS)) -eq 6 || { echo "gate: cell models missing in $(GATE_CELL_DIR)"; exit 1; }; \
  test -s $(1) || { echo "gate: netlist $(1) missing"; exit 1; }

# A port of the bench wider or narrower than the netlist's is only a warning in Icarus
gate_widths = ! grep -A1 "expects .* bit" $(1) || { echo "gate: port widths differ from the netlist"; exit 1; }

# One run of a Verilator build of the top-level testbench on $$case: $(1) build folder,
# $(2) log, $(3) extra plusargs
gate_top_run = status=0; timeout $(GATE_TIMEOUT) $(GATE_WORK)/$(1)/sim +verilator+rand+reset+2 \
  +verilator+seed+7 +case=$$case $(3) > $(2) 2>&1 || status=$$?; tail -n 3 $(2); \
  [ $$status -eq 0 ] && grep -q "TEST PASSED" $(2) && ! grep -q "%Error" $(2)

# Netlist replay of the inputs recorded in $$run, compared with the RTL run's outputs
gate_top_replay = status=0; timeout $(GATE_TIMEOUT) vvp -n $(GATE_WORK)/top.vvp +trace_in=$$run/in.trace \
  +trace_ref=$$run/rtl.trace +trace_out=$$run/gate.trace > $$run/gate.log 2>&1 || status=$$?; \
  tail -n 2 $$run/gate.log; \
  [ $$status -eq 0 ] && grep -q "TEST PASSED" $$run/gate.log && ! grep -q "FAIL" $$run/gate.log

.PHONY: gate gate-reset gate-regs gate-top

# All gate-level runs
gate: gate-reset gate-regs gate-top

# Reduced netlist, synthesized with the layout config
$(GATE_REDUCED_NETLIST): $(addprefix $(ROOT)/,$(filter %.sv,$(shell cat $(RTL_F)))) syn/config.mk
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GATE_WORK)/reduced
	TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(GATE_WORK)/reduced \
	  NUM_CORES=$(GATE_CORES) HND_ROOT=$(ROOT) HND_TOP=hnd_top HND_DEFINES="$(GATE_REDUCED_DEFINES)" \
	  HND_PARAMS="$(GATE_REDUCED_PARAMS)" HND_KEEP="$(GATE_KEEP)" synth > $(GATE_WORK)/reduced/synth.log 2>&1 \
	  || { tail -n 20 $(GATE_WORK)/reduced/synth.log; echo "gate: synthesis FAILED"; exit 1; }

# One Icarus bench on a netlist: $(1) bench name, $(2) netlist
define gate_icarus
	@$(call gate_check,$(2))
	@mkdir -p $(GATE_WORK)
	iverilog -g2012 -s tb_gate_$(1) -o $(GATE_WORK)/$(1).vvp $(INC) -Idv/gate $(GATE_REDUCED_DEFINES) \
	  -DHND_GATE_ID="32'h$(GATE_BLOCK_ID)" \
	  $(GATE_PKG) $(GATE_CELLS) $(GATE_RAM) $(2) dv/gate/tb_gate_$(1).sv \
	  > $(GATE_WORK)/$(1)_build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(GATE_WORK)/$(1)_build.log | tail -n 20; echo "gate $(1): build FAILED"; exit 1; }
	@$(call gate_widths,$(GATE_WORK)/$(1)_build.log)
	@status=0; timeout $(GATE_TIMEOUT) vvp -n $(GATE_WORK)/$(1).vvp > $(GATE_WORK)/$(1).log 2>&1 || status=$$?; \
	tail -n 3 $(GATE_WORK)/$(1).log; \
	if [ $$status -eq 0 ] && grep -q "TEST PASSED" $(GATE_WORK)/$(1).log && ! grep -q "FAIL" $(GATE_WORK)/$(1).log; \
	then echo "gate $(1): passed"; else echo "gate $(1): FAILED (exit $$status)"; exit 1; fi
endef

# Netlist from unknown state through reset in Icarus, control outputs checked
gate-reset: $(GATE_NETLIST)
	$(call gate_icarus,reset,$<)

# Register reset values, write and read-back over APB on the reduced netlist in Icarus
gate-regs: $(GATE_NETLIST)
	$(call gate_icarus,apb,$<)

# The top-level cases on the netlist. For each case the RTL run records the inputs and
# outputs, the netlist replays the inputs in Icarus and must give the same outputs, and
# the top-level testbench then runs the case once more against a player of the netlist's
# outputs, so its own checks judge the netlist. A failed case does not stop the others.
gate-top: $(GATE_TOP_NETLIST)
	@$(call gate_check,$<)
	@for case in $(GATE_CASES); do test -f $$case || { echo "gate: case $$case missing"; exit 1; }; done
	@mkdir -p $(GATE_WORK)
	$(GATE_VERILATOR) $(GATE_TOP_DEFINES) $(GATE_TOP_PARAMS) -Mdir $(GATE_WORK)/top_rtl \
	  $(GATE_TB_TOP) $(GATE_RTL) dv/gate/tb_gate_record.sv > $(GATE_WORK)/top_rtl_build.log 2>&1 \
	  || { grep "%Error" $(GATE_WORK)/top_rtl_build.log | head -n 20; echo "gate top: RTL build FAILED"; exit 1; }
	iverilog -g2012 -s tb_gate_top -o $(GATE_WORK)/top.vvp $(INC) -Idv/gate $(GATE_TOP_DEFINES) \
	  $(GATE_PKG) $(GATE_CELLS) $(GATE_RAM) $< dv/gate/tb_gate_top.sv > $(GATE_WORK)/top_build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(GATE_WORK)/top_build.log | tail -n 20; echo "gate top: build FAILED"; exit 1; }
	@$(call gate_widths,$(GATE_WORK)/top_build.log)
	$(GATE_VERILATOR) $(GATE_TOP_DEFINES) $(GATE_TOP_PARAMS) -Mdir $(GATE_WORK)/top_player \
	  $(GATE_TB_TOP) dv/gate/tb_gate_player.sv > $(GATE_WORK)/top_player_build.log 2>&1 \
	  || { grep "%Error" $(GATE_WORK)/top_player_build.log | head -n 20; echo "gate top: player build FAILED"; exit 1; }
	@failed=""; for case in $(GATE_CASES); do \
	  name=$$(basename $$case .txt); run=$(GATE_WORK)/cases/$$name; start=$$(date +%s); \
	  rm -rf $$run; mkdir -p $$run; \
	  if ! { $(call gate_top_run,top_rtl,$$run/rtl.log,+trace_in=$$run/in.trace +trace_out=$$run/rtl.trace); }; then \
	    echo "gate top: $$name FAILED in the RTL run"; failed="$$failed $$name"; continue; fi; \
	  if ! { $(gate_top_replay); }; then \
	    echo "gate top: $$name FAILED in the netlist replay"; failed="$$failed $$name"; continue; fi; \
	  if ! { $(call gate_top_run,top_player,$$run/player.log,+trace_in=$$run/in.trace +trace_out=$$run/gate.trace) \
	    && grep -q "player: all" $$run/player.log; }; then \
	    echo "gate top: $$name FAILED against the player"; failed="$$failed $$name"; continue; fi; \
	  echo "gate top: $$name passed in $$(( $$(date +%s) - start )) s"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate top: FAILED:$$failed"; exit 1; fi; \
	echo "gate top: passed ($(notdir $(GATE_CASES)))"
