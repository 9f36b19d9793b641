# Layout builds for make pnr, included by the Makefile
#
# Each build is a shipped module laid out alone. The slot-path units are laid out at
# full size, except the scheduler. Its entry table and job table both scale with
# their depths of 64, which puts it at about 76,000 cells, so its build shrinks both
# to 16 through HND_TABLE_DEPTH and HND_NUM_JOBS. The list engine is built at a
# reduced mother code (HND_NMAX), with every other parameter as shipped. Note that
# even at 128 it synthesizes to about 420,000 cells, most of them in the node
# datapath that the 32-leaf limit sizes, so its layout does not complete here.
# No other build sets these defines.

PNR_CONFIG ?= $(ROOT)/syn/config.mk
PNR_CORES ?= 3
PNR_BUILDS ?= csr result ratercv code ingest sched engine

pnr_top_ingest := hnd_ingest
pnr_top_sched := hnd_sched
pnr_defines_sched := -DHND_TABLE_DEPTH=16 -DHND_NUM_JOBS=16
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

# The flow stops at its first failing step, and the report then names what is missing.
# Each build starts from an empty folder, because the flow's own make would otherwise
# keep the results of an earlier run with another configuration.
$(addprefix pnr-,$(PNR_BUILDS)): pnr-%:
	@rm -rf $(BUILD)/pnr/$*
	@mkdir -p $(BUILD)/pnr/$*
	-TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(BUILD)/pnr/$* NUM_CORES=$(PNR_CORES) \
	  HND_ROOT=$(ROOT) HND_TOP=$(pnr_top_$*) HND_DEFINES="$(pnr_defines_$*)" \
	  PRE_CTS_TCL=$(ROOT)/syn/pnr_cts.tcl PRE_GLOBAL_ROUTE_TCL=$(ROOT)/syn/pnr_hold.tcl \
	  POST_FINAL_REPORT_TCL=$(ROOT)/syn/pnr_corners.tcl \
	  > $(BUILD)/pnr/$*/flow.log 2>&1
