# Hunedoara-SCL build and test targets

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
JOBS ?= $(shell nproc)
PYTHON ?= python3

RTL_F := rtl/hnd_top.f
INC := -Irtl/include

# Shipped builds: name and hnd_top parameters
BUILDS := default one_engine no_fast no_et no_al
SET_PARAMS = case $$b in one_engine) p="-GNumEngines=1";; no_fast) p="-GFastNodes=0";; \
  no_et) p="-GEarlyTerm=0";; no_al) p="-GAdaptiveList=0";; *) p="";; esac

.PHONY: all ci lint lint-verilator lint-slang test elab mutants coverage tables tables-check model model-test et-study figures help synth soak screen-study

all: lint test elab

# Everything continuous integration runs, in groups, each step timed into its own log. The
# test builds and the mutant builds each fill the memory of a 24 GB machine at eight jobs, so
# neither shares its group with anything else. The proofs stop at their own wall-clock
# limits, so they run last with nothing beside them.
ci:
	@mkdir -p $(BUILD)/ci; \
	step() { local start=$$(date +%s) status=0 log=$(BUILD)/ci/$${1// /_}.log; \
	  ( $(MAKE) --no-print-directory $$1; status=$$?; times > $$log.cpu; exit $$status ) \
	    > $$log 2>&1 || status=$$?; \
	  { echo "== make $$1: $$(( $$(date +%s) - start )) s, exit $$status, CPU (user, system)" \
	      "$$(tail -1 $$log.cpu), load $$(cut -d' ' -f1-3 /proc/loadavg)"; cat $$log; } > $$log.report; \
	  cat $$log.report; return $$status; }; \
	group() { local pids="" fail=0; for s in "$$@"; do step "$$s" & pids="$$pids $$!"; done; \
	  for p in $$pids; do wait $$p || fail=1; done; return $$fail; }; \
	fail=0; \
	group tables-check lint elab model-test || fail=1; \
	group "test coverage" || fail=1; \
	group mutants || fail=1; \
	group formal-sva || fail=1; \
	group formal || fail=1; \
	exit $$fail

help:
	@echo "targets: ci lint elab test coverage formal formal-sva mutants model-test tables tables-check model et-study screen-study figures soak synth"

# The builds are linted in parallel, each into its own log. Lint stops before Verilator's
# data-flow optimizer, which finds no lint fault and takes half the conversion time.
LINT_RUNS := $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))
LINT_JOBS ?= $(shell n=$(JOBS); echo $$(( n < 4 ? n : 4 )))

lint:
	@$(MAKE) --no-print-directory -j$(LINT_JOBS) -k $(LINT_RUNS) > /dev/null 2>&1; \
	fail=0; for r in $(LINT_RUNS); do \
	  if [ -f $(BUILD)/lint/$$r.ok ]; then echo "$$r: clean"; cat $(BUILD)/lint/$$r.log; \
	  else echo "$$r: FAILED"; cat $(BUILD)/lint/$$r.log; fail=1; fi; \
	done; \
	exit $$fail

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))
lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@mkdir -p $(BUILD)/lint; rm -f $(BUILD)/lint/$@.ok; b=$*; $(SET_PARAMS); \
	verilator --lint-only -Wall -fno-dfg $(INC) rtl/lint/verilator_waivers.vlt -f $(RTL_F) \
	  --top-module hnd_top -Mdir $(BUILD)/lint/$@ $$p > $(BUILD)/lint/$@.log 2>&1 \
	  || { cat $(BUILD)/lint/$@.log; exit 1; }; touch $(BUILD)/lint/$@.ok

lint-slang-%:
	@mkdir -p $(BUILD)/lint; rm -f $(BUILD)/lint/$@.ok; b=$*; $(SET_PARAMS); \
	slang --quiet $(INC) -f $(RTL_F) --top hnd_top $${p/-G/-G } > $(BUILD)/lint/$@.log 2>&1 \
	  || { cat $(BUILD)/lint/$@.log; exit 1; }; touch $(BUILD)/lint/$@.ok

# The test builds carry line, branch and cover-point coverage, so make coverage only merges
test:
	$(PYTHON) scripts/run_tests.py --build $(BUILD)/test --jobs $(JOBS) --coverage

coverage: test
	$(PYTHON) scripts/coverage.py --build $(BUILD)/test --out $(BUILD)/coverage

# The builds elaborate in parallel, because the structural check takes minutes each. Each
# takes up to about 5.4 GB (no_et the most), so at most two run at once.
ELAB_RUNS := $(addprefix elab-,$(BUILDS))
ELAB_JOBS ?= 2

elab:
	@$(MAKE) --no-print-directory -j$(ELAB_JOBS) -k $(ELAB_RUNS) > /dev/null 2>&1; \
	fail=0; for b in $(BUILDS); do \
	  if [ -f $(BUILD)/elab/$$b.ok ]; then echo "elab $$b: clean"; \
	  else echo "elab $$b: FAILED (see $(BUILD)/elab/$$b.log)"; tail -20 $(BUILD)/elab/$$b.out; fail=1; fi; \
	done; \
	exit $$fail

elab-%:
	@mkdir -p $(BUILD)/elab; rm -f $(BUILD)/elab/$*.ok; b=$*; $(SET_PARAMS); \
	HND_PARAMS="$$p" yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl > $(BUILD)/elab/$*.out 2>&1; \
	grep -q "Found and reported 0 problems" $(BUILD)/elab/$*.log && ! grep -q "ERROR" $(BUILD)/elab/$*.log \
	  && touch $(BUILD)/elab/$*.ok

mutants:
	$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

tables:
	$(PYTHON) scripts/gen_tables.py

# The generated tables match their generator, and the design review names only tests that exist
tables-check:
	$(PYTHON) scripts/gen_tables.py --check
	$(PYTHON) scripts/check_review.py

model-test:
	$(PYTHON) -m dv.model.test_model

# MODEL_ARGS passes options to the script, e.g. MODEL_ARGS="--adaptive --workers 2" for the
# adaptive list on its reset gate
MODEL_ARGS ?=
model:
	$(PYTHON) -m dv.model.figures $(MODEL_ARGS)

# Stop-rule curves and per-class table fit on the tuning frames, outside CI
et-study:
	$(PYTHON) -m dv.model.et_study

# Reset thresholds of the CCE-energy pre-screen and their check on counted candidates, outside CI
screen-study:
	$(PYTHON) -m dv.model.screen_study

# Accuracy, false-alarm, early-termination and pre-screen figures of the RTL, outside CI.
# FIGURES_ARGS passes options to the script, e.g. FIGURES_ARGS="--adaptive" for the adaptive
# list or FIGURES_ARGS="--screen off" for the screen off.
FIGURES_JOBS ?= 3
FIGURES_ARGS ?=
figures:
	$(PYTHON) scripts/rtl_figures.py --build $(BUILD)/figures --jobs $(FIGURES_JOBS) $(FIGURES_ARGS)

# Random soak of the top level on fresh seeds, outside CI. The benches are built without
# coverage, one at a time, and at most SOAK_JOBS cases run at once. The SOAK_SCREEN seeds
# are cases of their own with the pre-screen in play.
SOAK_SEEDS ?= 1-100
SOAK_OPTION_SEEDS ?= 1-30
SOAK_SCREEN_SEEDS ?= 1-100
SOAK_SCREEN_OPTION_SEEDS ?= 1-30
SOAK_JOBS ?= 2
soak:
	$(PYTHON) scripts/soak.py --build $(BUILD)/soak --seeds "$(SOAK_SEEDS)" --option-seeds "$(SOAK_OPTION_SEEDS)" \
	  --screen-seeds "$(SOAK_SCREEN_SEEDS)" --screen-option-seeds "$(SOAK_SCREEN_OPTION_SEEDS)" --jobs $(SOAK_JOBS)

# Full-size synthesis on ASAP7 with the OpenROAD flow, timed at the slow corner.
# SYNTH_BUILDS picks the builds (one at a time, since each needs over 10 GB). The
# extra build "engine" is hnd_scl alone at a reduced mother code, with its own units
# kept, so that the paths between them can be read. "rank" is the reliability order
# of one path alone, "mstop" the metric-stop threshold of one engine alone,
# "nodecap" the capture of path slot 0 or 1 with the 32 lanes of a list of 2, and
# "sched" and "ingest" the scheduler and the soft-bit store alone at full size.
SYNTH_BUILDS ?= default
SYNTH_KEEP := hnd_csr hnd_csr_mstop hnd_ingest hnd_sched hnd_code hnd_ratercv hnd_scl hnd_pmsort \
  hnd_pathmem hnd_crc hnd_result
SYNTH_ENGINE_NMAX ?= 128
SYNTH_ENGINE_KEEP := hnd_scl_chbuf hnd_scl_ctrl hnd_scl_walk hnd_scl_mstop hnd_pathmem \
  hnd_scl_llrmem hnd_scl_llrslice hnd_scl_psum hnd_scl_pe hnd_scl_nodeseq hnd_scl_node \
  hnd_scl_nodecap hnd_scl_beta hnd_scl_fork hnd_scl_rank hnd_scl_list hnd_crc hnd_crc_payload \
  hnd_scl_result
SET_SYNTH_TOP = case $$b in \
  engine) top=hnd_scl; defines="-D HND_NMAX=$(SYNTH_ENGINE_NMAX)"; keep="$(SYNTH_ENGINE_KEEP)";; \
  rank) top=hnd_scl_rank; defines=""; keep="";; \
  mstop) top=hnd_scl_mstop; defines=""; keep="";; \
  sched) top=hnd_sched; defines=""; keep="";; \
  ingest) top=hnd_ingest; defines=""; keep="";; \
  nodecap) top=hnd_scl_nodecap; defines=""; keep=""; p="-GCapLanes=32";; \
  *) top=hnd_top; defines=""; keep="$(SYNTH_KEEP)";; esac
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(BUILD)/synth FLOW_VARIANT=$$b HND_TOP=$$top HND_PARAMS="$${p//-G/}" \
  HND_DEFINES="$$defines" HND_KEEP="$$keep"

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@set -e; for b in $(SYNTH_BUILDS); do \
	  $(SET_PARAMS); $(SET_SYNTH_TOP); echo "synth: $$b"; start=$$(date +%s); \
	  $(ORFS) synth; \
	  rm -f $(BUILD)/synth/reports/asap7/hnd/$$b/synth_timing.txt; \
	  $(ORFS) RUN_SCRIPT=$(ROOT)/syn/sta.tcl RUN_LOG_NAME_STEM=1_3_sta run > /dev/null; \
	  echo "synth $$b: $$(( $$(date +%s) - start )) s"; \
	  $(PYTHON) scripts/synth_report.py $(BUILD)/synth/reports/asap7/hnd/$$b; \
	done

include formal/formal.mk
include syn/pnr.mk
include dv/gate/gate.mk
