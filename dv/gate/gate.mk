# Gate-level runs of the synthesized default build, included by the Makefile
#
# The netlist comes from the flow's synthesis step with the layout config. The
# reset run starts from unknown state in Icarus, and the top-level run replays
# one case of the top-level bench in Verilator. Both use the PDK's cell models
# where they lie, and our own model of the fakeram macro.

GATE_WORK ?= $(BUILD)/gate
GATE_NETLIST ?= $(GATE_WORK)/syn/results/asap7/hnd_top/base/1_2_yosys.v
GATE_CASE ?= dv/tests/cases/top_al_levels.txt
GATE_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TB_TOP := rtl/hnd_pkg.sv rtl/hnd_tables.sv dv/top/tb_top_pkg.sv dv/top/tb_top_checks.sv \
  dv/top/tb_top.sv dv/top/tb_top_regs.c

.PHONY: gate gate-reset gate-top

gate: gate-reset gate-top

$(GATE_NETLIST):
	@mkdir -p $(GATE_WORK)/syn
	TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(GATE_WORK)/syn \
	  NUM_CORES=$(PNR_CORES) HND_ROOT=$(ROOT) HND_TOP=hnd_top synth > $(GATE_WORK)/synth.log 2>&1

gate-reset: $(GATE_NETLIST)
	iverilog -g2012 -o $(GATE_WORK)/reset.vvp $(INC) rtl/hnd_pkg.sv $(GATE_CELLS) \
	  dv/gate/fakeram7_2048x39.sv $(GATE_NETLIST) dv/gate/tb_gate_reset.sv
	vvp -n $(GATE_WORK)/reset.vvp > $(GATE_WORK)/reset.log 2>&1; tail -n 3 $(GATE_WORK)/reset.log
	@grep -q "TEST PASSED" $(GATE_WORK)/reset.log && ! grep -q "FAIL" $(GATE_WORK)/reset.log \
	  && echo "gate reset: passed" || (echo "gate reset: FAILED"; exit 1)

# The netlist's hnd_top has no parameters, so the bench's parameter overrides are
# let through (PINNOTFOUND); the bench keeps the default build's values.
gate-top: $(GATE_NETLIST)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
	  -Wno-TIMESCALEMOD --x-assign unique --x-initial unique -O1 -j $(PNR_CORES) $(INC) \
	  --top-module tb_top -Mdir $(GATE_WORK)/top -o sim $(GATE_TB_TOP) $(GATE_CELLS) \
	  dv/gate/fakeram7_2048x39.sv $(GATE_NETLIST) > $(GATE_WORK)/top_build.log 2>&1
	$(GATE_WORK)/top/sim +verilator+rand+reset+2 +verilator+seed+7 +case=$(GATE_CASE) \
	  > $(GATE_WORK)/top.log 2>&1; tail -n 3 $(GATE_WORK)/top.log
	@grep -q "TEST PASSED" $(GATE_WORK)/top.log && ! grep -q "%Error" $(GATE_WORK)/top.log \
	  && echo "gate top: passed ($(GATE_CASE))" || (echo "gate top: FAILED"; exit 1)
