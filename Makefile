# Hunedoara-SCL build and test targets

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
JOBS ?= $(shell nproc)
PYTHON ?= python3

RTL_F := rtl/hnd_top.f
INC := -Irtl/include

# Shipped builds: name and hnd_top parameters
BUILDS := default one_engine no_fast no_et
SET_PARAMS = case $$b in one_engine) p="-GNumEngines=1";; no_fast) p="-GFastNodes=0";; \
  no_et) p="-GEarlyTerm=0";; *) p="";; esac

.PHONY: all ci lint lint-verilator lint-slang test elab mutants tables tables-check model model-test figures help synth

all: lint test elab

# Everything continuous integration runs
ci: tables-check lint elab model-test test formal formal-sva mutants

help:
	@echo "targets: ci lint elab test formal formal-sva mutants model-test tables tables-check model figures synth"

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  $(SET_PARAMS); echo "verilator -Wall: $$b"; \
	  verilator --lint-only -Wall $(INC) rtl/lint/verilator_waivers.vlt -f $(RTL_F) \
	    --top-module hnd_top $$p; \
	done

lint-slang:
	@set -e; for b in $(BUILDS); do \
	  $(SET_PARAMS); echo "slang: $$b"; \
	  slang --quiet $(INC) -f $(RTL_F) --top hnd_top $${p/-G/-G }; \
	done

test:
	$(PYTHON) scripts/run_tests.py --build $(BUILD)/test --jobs $(JOBS)

# The four builds elaborate in parallel, because the structural check takes minutes each
elab:
	@mkdir -p $(BUILD)/elab
	@pids=""; for b in $(BUILDS); do \
	  $(SET_PARAMS); HND_PARAMS="$$p" yosys -q -l $(BUILD)/elab/$$b.log -c syn/elab.tcl \
	    > $(BUILD)/elab/$$b.out 2>&1 & pids="$$pids $$!"; \
	done; \
	fail=0; for p in $$pids; do wait $$p || fail=1; done; \
	for b in $(BUILDS); do \
	  if grep -q "Found and reported 0 problems" $(BUILD)/elab/$$b.log && ! grep -q "ERROR" $(BUILD)/elab/$$b.log; then \
	    echo "elab $$b: clean"; \
	  else \
	    echo "elab $$b: FAILED (see $(BUILD)/elab/$$b.log)"; tail -20 $(BUILD)/elab/$$b.out; fail=1; \
	  fi; \
	done; \
	exit $$fail

mutants:
	$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

tables:
	$(PYTHON) scripts/gen_tables.py

tables-check:
	$(PYTHON) scripts/gen_tables.py --check

model-test:
	$(PYTHON) -m dv.model.test_model

model:
	$(PYTHON) -m dv.model.figures

# Accuracy, false-alarm and early-termination figures of the RTL, outside CI
FIGURES_JOBS ?= 3
figures:
	$(PYTHON) scripts/rtl_figures.py --build $(BUILD)/figures --jobs $(FIGURES_JOBS)

# Full-size synthesis on ASAP7 with the OpenROAD flow, timed at the slow corner.
# SYNTH_BUILDS picks the builds (one at a time, since each needs over 10 GB).
SYNTH_BUILDS ?= default
SYNTH_KEEP := hnd_csr hnd_ingest hnd_sched hnd_code hnd_ratercv hnd_scl hnd_pmsort \
  hnd_pathmem hnd_crc hnd_result
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(BUILD)/synth FLOW_VARIANT=$$b HND_PARAMS="$${p//-G/}" HND_KEEP="$(SYNTH_KEEP)"

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@set -e; for b in $(SYNTH_BUILDS); do \
	  $(SET_PARAMS); echo "synth: $$b"; start=$$(date +%s); \
	  $(ORFS) synth; \
	  rm -f $(BUILD)/synth/reports/asap7/hnd/$$b/synth_timing.txt; \
	  $(ORFS) RUN_SCRIPT=$(ROOT)/syn/sta.tcl RUN_LOG_NAME_STEM=1_3_sta run > /dev/null; \
	  echo "synth $$b: $$(( $$(date +%s) - start )) s"; \
	  $(PYTHON) scripts/synth_report.py $(BUILD)/synth/reports/asap7/hnd/$$b; \
	done

include formal/formal.mk
