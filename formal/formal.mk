# SymbiYosys proofs, included by the top Makefile

FORMAL_DIR := $(ROOT)/formal
FORMAL_BUILD := $(BUILD)/formal

# proof:task, an empty task for a proof without tasks. The full-size bounded run and the pdr
# runs go first, and the k-induction runs last, because each of them checks its base case and
# its induction step in two processes.
FORMAL_RUNS := sched:full sched:live pathmem:full ingest: pathmem:small sched:small pmsort: sched:tiny

# One run per two cores, at most four. Each run must decide within its own time-out, so a run
# that shares its cores with another run, or with the second process of a k-induction, is
# slower against its limit while the whole target finishes sooner.
FORMAL_JOBS ?= $(shell n=$$(nproc); j=$$(( n / 2 )); echo $$(( j < 1 ? 1 : j < 4 ? j : 4 )))

# Unit testbenches that bind the harnesses for their concurrent assertions
FORMAL_SVA := pmsort:pmsort ingest:ingest engine:pathmem sched:sched

.PHONY: formal formal-sva

# Each run stops at its own time-out, which counts as a failure
formal:
	@mkdir -p $(FORMAL_BUILD)
	@printf '%s\n' $(FORMAL_RUNS) | xargs -P $(FORMAL_JOBS) -I{} sh -c '\
	  run={}; proof=$${run%%:*}; task=$${run#*:}; out=$(FORMAL_BUILD)/$$proof$${task:+_$$task}; \
	  cd $(FORMAL_DIR)/$$proof && sby -f $$proof.sby -d $$out $$task > $$out.log 2>&1' ; \
	fail=0; for r in $(FORMAL_RUNS); do \
	  proof=$${r%%:*}; task=$${r#*:}; out=$(FORMAL_BUILD)/$$proof$${task:+_$$task}; \
	  secs=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$out.log | head -1); \
	  cpu=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' $$out.log | head -1); \
	  if grep -q "DONE (PASS" $$out.log; then \
	    echo "formal $$proof$${task:+ $$task}: pass in $${secs} s, $${cpu} s processor time"; \
	  else \
	    echo "formal $$proof$${task:+ $$task}: FAILED (see $$out.log)"; grep "summary" $$out.log | tail -5; fail=1; \
	  fi; \
	done; \
	exit $$fail

# Each harness is bound to its unit inside the unit testbench, which then runs the first line
# of its runs file
formal-sva:
	@mkdir -p $(FORMAL_BUILD)/sva
	@fail=0; for r in $(FORMAL_SVA); do \
	  bench=$${r%%:*}; proof=$${r#*:}; out=$(FORMAL_BUILD)/sva/$$bench; \
	  args=$$(sed -n '1s/^[^ ]* *//p' dv/unit/$$bench/runs 2>/dev/null); \
	  flags=$$(cat dv/unit/$$bench/flags 2>/dev/null); \
	  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	    --x-assign unique --x-initial unique -O2 -j $(JOBS) $(INC) \
	    -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" \
	    -f dv/unit/$$bench/files.f formal/$$proof/fv_$$proof.sv formal/$$proof/bind_$$proof.sv \
	    --top-module tb_$$bench -Mdir $$out -o sim $$flags > $$out.build.log 2>&1 \
	  && $$out/sim +verilator+rand+reset+2 $${args:-+seed=1} > $$out.run.log 2>&1 \
	  && grep -q "TEST PASSED" $$out.run.log && ! grep -q "%Error" $$out.run.log; \
	  if [ $$? -eq 0 ]; then echo "formal-sva $$bench: pass"; \
	  else echo "formal-sva $$bench: FAILED (see $$out.build.log and $$out.run.log)"; fail=1; fi; \
	done; \
	exit $$fail
