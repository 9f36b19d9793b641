# Gate-level runs of the synthesized top, included by the Makefile
#
# Netlists come from the flow's synthesis step with the layout config. The reset
# run starts from unknown state in Icarus on the one-engine top with the layout's
# reduced N_MAX, whose reset logic is that of the default build. The top-level run replays
# one case of the top-level bench in Verilator on the full default build, since
# the cases are written for it. Both use the PDK's cell models where they lie and
# our own model of the fakeram macro.

GATE_WORK ?= $(BUILD)/gate
GATE_RESET_DEFINES ?= -D HND_NMAX=128
GATE_RESET_PARAMS ?= NumEngines=1
GATE_CASE ?= dv/tests/cases/top_al_levels.txt
GATE_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TB_TOP := rtl/hnd_pkg.sv rtl/hnd_tables.sv dv/top/tb_top_pkg.sv dv/top/tb_top_checks.sv \
  dv/top/tb_top.sv dv/top/tb_top_regs.c
gate_netlist = $(GATE_WORK)/$(1)/results/asap7/hnd/base/1_2_yosys.v

.PHONY: gate gate-reset gate-top

gate: gate-reset gate-top

$(call gate_netlist,reduced): HND_DEFINES_GATE = $(GATE_RESET_DEFINES)
$(call gate_netlist,reduced): HND_PARAMS_GATE = $(GATE_RESET_PARAMS)
$(call gate_netlist,full): HND_DEFINES_GATE =
$(call gate_netlist,full): HND_PARAMS_GATE =
$(call gate_netlist,%):
	@mkdir -p $(GATE_WORK)/$*
	TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(GATE_WORK)/$* \
	  NUM_CORES=$(PNR_CORES) HND_ROOT=$(ROOT) HND_TOP=hnd_top HND_DEFINES="$(HND_DEFINES_GATE)" \
	  HND_PARAMS="$(HND_PARAMS_GATE)" \
	  synth > $(GATE_WORK)/$*/synth.log 2>&1

gate-reset: $(call gate_netlist,reduced)
	iverilog -g2012 -o $(GATE_WORK)/reset.vvp $(INC) rtl/hnd_pkg.sv \
	  $(GATE_CELLS) dv/gate/fakeram7_2048x39.sv $< dv/gate/tb_gate_reset.sv
	vvp -n $(GATE_WORK)/reset.vvp > $(GATE_WORK)/reset.log 2>&1; tail -n 3 $(GATE_WORK)/reset.log
	@grep -q "TEST PASSED" $(GATE_WORK)/reset.log && ! grep -q "FAIL" $(GATE_WORK)/reset.log \
	  && echo "gate reset: passed" || (echo "gate reset: FAILED"; exit 1)

# The netlist's hnd_top has no parameters, so the bench's parameter overrides are
# let through (PINNOTFOUND); the bench keeps the default build's values.
gate-top: $(call gate_netlist,full)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
	  -Wno-TIMESCALEMOD --x-assign unique --x-initial unique -O1 -j $(PNR_CORES) $(INC) \
	  --top-module tb_top -Mdir $(GATE_WORK)/top -o sim $(GATE_TB_TOP) $(GATE_CELLS) \
	  dv/gate/fakeram7_2048x39.sv $< > $(GATE_WORK)/top_build.log 2>&1
	$(GATE_WORK)/top/sim +verilator+rand+reset+2 +verilator+seed+7 +case=$(GATE_CASE) \
	  > $(GATE_WORK)/top.log 2>&1; tail -n 3 $(GATE_WORK)/top.log
	@grep -q "TEST PASSED" $(GATE_WORK)/top.log && ! grep -q "%Error" $(GATE_WORK)/top.log \
	  && echo "gate top: passed ($(GATE_CASE))" || (echo "gate top: FAILED"; exit 1)
