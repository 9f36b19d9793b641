# Layout builds for make pnr, included by the Makefile
#
# Each build is a shipped module laid out alone. The slot-path units are laid out at
# full size, except the scheduler and the soft-bit store. The scheduler's entry table and
# job table both scale with their depths of 64, which puts it at about 85,000 cells with
# the pre-screen, so its build shrinks both to 16 through HND_TABLE_DEPTH and HND_NUM_JOBS
# (31,621 cells). The screen stays in that build, because it takes its row address
# from the walk's request and hands its last add to the job table's verdict flops, and
# both paths would end at ports if it were laid out apart. The soft-bit store is about 50,000 cells, most of them
# in its energy flops and their row reads, so it is laid out as its framing and RAMs
# (ingest, hnd_ingest_store, 3,638 cells) and as one of the two 6-bit slices of the
# energy flops (energyslice, 23,270 cells). The list engine is far too large to
# route here as one block even at HND_NMAX = 128 (about 400,000 cells), so its units
# are laid out one by one at that mother code, with every other parameter as the
# engine sets it. The node datapath is about 172,000 cells with its eight ranks, so
# its parts are laid out instead: the reliability order of one path (hnd_scl_rank),
# the capture and penalty sums of path slot 0 or 1, which take 32 lanes in a list of
# 2 (hnd_scl_nodecap, 8,773 cells), the decisions of every slot (hnd_scl_beta, 20,848)
# and their order and fork costs (hnd_scl_fork, 26,155). The CRC unit is laid out as its
# five parts (crcpos, crcfetch, crcapply, crcpayload and crcfinal), and the register block
# as two (csr with the APB decode and the configuration banks, csrmstop with the stop
# tables, the gate thresholds and the engines' read port). The LLR memory is laid out as
# one of its two identical bit slices (llrslice, four bits of every LLR, 22,621 cells).
# The engine and whole LLR memory builds stay defined but are not in the default list.
# No other build sets these defines.

PNR_CONFIG ?= $(ROOT)/syn/config.mk
PNR_CORES ?= 3
PNR_ENGINE_BUILDS := ctrl list pe llrslice crcpos crcfetch crcapply crcpayload crcfinal rank \
  nodecap beta fork chbuf mstop pathmem psum nodeseq sclresult
PNR_BUILDS ?= csr csrmstop result ratercv code ingest energyslice sched $(PNR_ENGINE_BUILDS)

pnr_top_ingest := hnd_ingest_store
pnr_top_energyslice := hnd_ingest_energy
pnr_params_energyslice := Width=6
pnr_top_sched := hnd_sched
pnr_defines_sched := -DHND_TABLE_DEPTH=16 -DHND_NUM_JOBS=16
pnr_top_code := hnd_code
pnr_top_ratercv := hnd_ratercv
pnr_top_result := hnd_result
pnr_top_csr := hnd_csr
pnr_top_csrmstop := hnd_csr_mstop
pnr_top_rank := hnd_scl_rank
pnr_top_engine := hnd_scl
pnr_defines_engine := -DHND_NMAX=128

# Engine units
pnr_top_ctrl := hnd_scl_ctrl
pnr_params_ctrl := FastNodes=1 EarlyTerm=1 AdaptiveList=1
pnr_top_list := hnd_scl_list
pnr_top_pe := hnd_scl_pe
pnr_top_llrslice := hnd_scl_llrslice
pnr_params_llrslice := AdaptiveList=1
pnr_top_llrmem := hnd_scl_llrmem
pnr_params_llrmem := AdaptiveList=1
pnr_top_crcpos := hnd_crc_pos
pnr_top_crcfetch := hnd_crc_fetch
pnr_top_crcapply := hnd_crc_apply
pnr_top_crcpayload := hnd_crc_payload
pnr_top_crcfinal := hnd_crc_final
pnr_top_nodecap := hnd_scl_nodecap
pnr_params_nodecap := CapLanes=32
pnr_top_beta := hnd_scl_beta
pnr_top_fork := hnd_scl_fork
pnr_top_chbuf := hnd_scl_chbuf
pnr_top_mstop := hnd_scl_mstop
pnr_top_pathmem := hnd_pathmem
pnr_top_psum := hnd_scl_psum
pnr_params_psum := AdaptiveList=1
pnr_top_nodeseq := hnd_scl_nodeseq
pnr_top_sclresult := hnd_scl_result
$(foreach b,$(PNR_ENGINE_BUILDS),$(eval pnr_defines_$(b) := -DHND_NMAX=128))

# The LLR memory grows with the mother code (58,106 cells at 128 on the release 1.1
# RTL), so its builds take N_MAX = 64, which the memory alone supports. With the PE
# sharing the whole memory is 45,762 cells even there, so the layout takes one bit slice.
pnr_defines_llrslice := -DHND_NMAX=64
pnr_defines_llrmem := -DHND_NMAX=64

# The final CRC check reads all eight paths' payloads, syndromes and metrics, which are
# nets inside the engine but 3,168 ports when the unit is laid out alone. At 40%
# utilization the die edge has 3,016 pin places at the flow's spacing of two tracks, so
# this build places its pins one track apart.
pnr_flow_crcfinal := PLACE_PINS_ARGS="-min_distance 1 -min_distance_in_tracks"

# The write data into the CCE store macros ended at -17.5 ps of hold slack at BC after
# detailed routing, although the repair after global routing had left every end point
# at 20 ps or more, so this build repairs hold to 60 ps.
pnr_flow_ingest := HOLD_SLACK_MARGIN=60

.PHONY: pnr $(addprefix pnr-,$(PNR_BUILDS)) pnr-synth $(addprefix pnr-synth-,$(PNR_BUILDS))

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
	  HND_ROOT=$(ROOT) HND_TOP=$(pnr_top_$*) HND_DEFINES="$(pnr_defines_$*)" HND_PARAMS="$(pnr_params_$*)" \
	  $(pnr_flow_$*) \
	  PRE_CTS_TCL=$(ROOT)/syn/pnr_cts.tcl PRE_GLOBAL_ROUTE_TCL=$(ROOT)/syn/pnr_hold.tcl \
	  POST_FINAL_REPORT_TCL=$(ROOT)/syn/pnr_corners.tcl \
	  > $(BUILD)/pnr/$*/flow.log 2>&1

# Synthesis step alone, for the cell count of each build before its layout
pnr-synth: $(addprefix pnr-synth-,$(PNR_BUILDS))

$(addprefix pnr-synth-,$(PNR_BUILDS)): pnr-synth-%:
	@rm -rf $(BUILD)/pnr-synth/$*
	@mkdir -p $(BUILD)/pnr-synth/$*
	@TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(BUILD)/pnr-synth/$* NUM_CORES=$(PNR_CORES) \
	  HND_ROOT=$(ROOT) HND_TOP=$(pnr_top_$*) HND_DEFINES="$(pnr_defines_$*)" HND_PARAMS="$(pnr_params_$*)" \
	  synth > $(BUILD)/pnr-synth/$*/flow.log 2>&1 || { tail -n 20 $(BUILD)/pnr-synth/$*/flow.log; exit 1; }
	@awk '/ cells$$/ { print "pnr-synth $*: " $$1 " cells"; found = 1; exit } END { exit !found }' \
	  $(BUILD)/pnr-synth/$*/reports/asap7/hnd/base/synth_stat.txt
