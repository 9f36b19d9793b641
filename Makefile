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
PARAMS_default :=
PARAMS_one_engine := -GNumEngines=1
PARAMS_no_fast := -GFastNodes=0
PARAMS_no_et := -GEarlyTerm=0

.PHONY: all ci lint lint-verilator lint-slang test elab mutants tables tables-check model model-test help

all: lint test elab

# Everything continuous integration runs
ci: tables-check lint elab model-test test mutants

help:
	@echo "targets: lint test elab mutants tables model"

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  echo "verilator -Wall: $$b"; \
	  verilator --lint-only -Wall $(INC) rtl/lint/verilator_waivers.vlt -f $(RTL_F) \
	    --top-module hnd_top $${PARAMS_$$b}; \
	done

lint-slang:
	@set -e; for b in default one_engine no_fast no_et; do \
	  case $$b in one_engine) p="-G NumEngines=1";; no_fast) p="-G FastNodes=0";; no_et) p="-G EarlyTerm=0";; *) p="";; esac; \
	  echo "slang: $$b"; \
	  slang --quiet $(INC) -f $(RTL_F) --top hnd_top $$p; \
	done

test:
	$(PYTHON) scripts/run_tests.py --build $(BUILD)/test --jobs $(JOBS)

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  echo "yosys elab: $$b"; \
	  HND_PARAMS="$${PARAMS_$$b}" yosys -q -l $(BUILD)/elab/$$b.log -c syn/elab.tcl; \
	done

mutants:
	$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

tables:
	$(PYTHON) scripts/gen_tables.py

tables-check:
	$(PYTHON) scripts/gen_tables.py --check

model-test:
	$(PYTHON) -m pytest -q dv/model

model:
	$(PYTHON) -m dv.model.figures
