# Layout builds for make pnr, included by the Makefile
#
# Each build is a shipped module laid out alone. The slot-path units stand alone at
# full size. The list engine is laid out at a reduced mother code (HND_NMAX), with
# every other parameter as shipped, because at 512 it is far past what the flow
# routes here.

PNR_CONFIG ?= $(ROOT)/syn/config.mk
PNR_CORES ?= 3
PNR_BUILDS ?= ingest sched code ratercv result csr engine

pnr_top_ingest := hnd_ingest
pnr_top_sched := hnd_sched
pnr_top_code := hnd_code
pnr_top_ratercv := hnd_ratercv
pnr_top_result := hnd_result
pnr_top_csr := hnd_csr
pnr_top_engine := hnd_scl
pnr_defines_engine := -DHND_NMAX=128

.PHONY: pnr $(addprefix pnr-,$(PNR_BUILDS))

pnr: $(addprefix pnr-,$(PNR_BUILDS))
	@fail=0; for b in $(PNR_BUILDS); do \
	  $(PYTHON) scripts/pnr_report.py --name $$b $(BUILD)/pnr/$$b || fail=1; \
	done; exit $$fail

# The flow stops at its first failing step; the report then names what is missing.
$(addprefix pnr-,$(PNR_BUILDS)): pnr-%:
	@mkdir -p $(BUILD)/pnr/$*
	-TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(BUILD)/pnr/$* NUM_CORES=$(PNR_CORES) \
	  HND_ROOT=$(ROOT) HND_TOP=$(pnr_top_$*) HND_DEFINES="$(pnr_defines_$*)" \
	  PRE_CTS_TCL=$(ROOT)/syn/pnr_hold.tcl PRE_GLOBAL_ROUTE_TCL=$(ROOT)/syn/pnr_hold.tcl \
	  POST_FINAL_REPORT_TCL=$(ROOT)/syn/pnr_corners.tcl \
	  > $(BUILD)/pnr/$*/flow.log 2>&1
