# Hunedoara-SCL

Hunedoara-SCL is a 5G NR PDCCH blind decoder in SystemVerilog. It takes the descrambled
soft bits of up to four component carriers, builds every distinct (CCE set, payload size)
of a slot's candidate table once, decodes it with a CRC-aided successive-cancellation list
decoder (L = 8), tests every configured RNTI against that one decode, and writes a result
descriptor for each DCI found and a status record for each table entry into two rings in
system memory. PBCH table entries (A = 32 at AL8) are decoded by the same engines and
reported in the same rings. The soft bits of slot n are decoded during slot n+1 while
slot n+1 streams into the other half of a ping-pong CCE store.

```
                 +------------+      +---------------------+
 s_axis -------->| hnd_ingest |----->| CCE store, 2 halves |
                 +------------+      +---------------------+
                       ^                        | decode-half reads
                       | turn, swap             v
                 +-----------+ jobs +----------+     +-------------+
 slot_strobe --->| hnd_sched |----->| hnd_code |---->| hnd_ratercv |
                 +-----------+      +----------+     +-------------+
                   ^   |   ^                                |
     active bank   |   |   | retires                        v channel buffers
 apb --->+---------+   |   |                   +------------------------+
 irq_o <-| hnd_csr |   |   |                   | hnd_scl x2             |
         +---------+   v   |                   |  hnd_pmsort            |
              ^     +------------+   results   |  hnd_pathmem, hnd_crc  |
              +-----| hnd_result |<------------+------------------------+
                    +------------+
                          | m_axi: descriptors and status records
```

## Features

- AXI4-Stream soft-bit input (16 six-bit LLRs a beat, one CCE per 7-beat packet) into a
  256-CCE ping-pong store, with framing checks and a sealed handover at each slot strobe.
- APB4 registers with a shadow and an active configuration bank (64 table entries, four
  carriers with eight RNTIs and four payload sizes each), copied on commit at the strobe.
- A scheduler that merges entries of the same (CCE set, size) into one job, orders jobs
  by priority and aggregation level, keeps up to 16 in flight, and writes one status
  record per entry in table order, also when strobes find work pending or the bus stalls.
- Code construction per TS 38.212 (N from 32 to 512, repetition, puncturing, shortening)
  with an eight-entry descriptor cache, and rate recovery with saturating combining.
- Two list engines (L = 8, 64 f/g PEs, 8-bit LLRs, 12-bit normalized metrics) with fast
  nodes, a three-stage 8-of-16 sorter, lazy path copy, per-path CRC24C syndromes,
  distributed-CRC marks and a metric stop.
- Metric-stop tables by code class (release 1.2). Twenty static tables, one for each
  aggregation level and payload-size class, with the class found from K against three
  programmable boundaries.
- Adaptive list (release 1.2, disabled at reset). A first pass with a list of 2, whose
  two live paths share the PEs, an escalation gate, and a second pass with the full list
  on the same engine.
- PBCH decode (release 1.1). A PBCH entry (A = 32, AL8) is a job like any other and
  merges with an AL8 DCI job of 32 bits over the same CCEs.
- CCE-energy pre-screen (release 1.3, enabled at reset). The ingest sums each CCE's
  soft-bit magnitudes, and the scheduler retires a job whose CCEs hold less energy than
  a threshold by level and payload-size class, so an empty candidate never takes a code
  descriptor, a rate recovery or an engine.
- A 128-bit AXI4 write master for 64-byte descriptors and 16-byte status records, ring
  overflow accounting, a reliability-margin threshold and one interrupt.
- Build options of `hnd_top`: `NumEngines` (1 or 2), `FastNodes`, `EarlyTerm` and
  `AdaptiveList` (off whenever `FastNodes` is 0).

The specification is in `doc/`: Hunedoara-SCL Interface, Hunedoara-SCL Architecture
(with synthesis and layout), Hunedoara-SCL Decoder (with the measured accuracy),
Hunedoara-SCL Verification and Hunedoara-SCL Design Review. The proofs are described in
Formal proofs (`formal/`) and the reference model in Reference model (`dv/model/`).
Software sees the block through `sw/include/hnd_regs.h`.

## Building and testing

This is release 1.3. Release 1.1 added the PBCH decode to release 1.0, release 1.2 the
stop tables by code class and the adaptive list, and release 1.3 the CCE-energy
pre-screen. The ID register reads 0x484E0103 (tag "HN", version 1.3), which the csr
testbench checks against
`HND_VERSION_MAJOR` and `HND_VERSION_MINOR` of the register header.

The release was built and measured with Verilator 5.052, slang 11.0.0, Yosys 0.69 with
`read_slang`, SymbiYosys 0.68, Icarus Verilog 13.0, OpenROAD 26Q2 with OpenSTA 3.1.0 and
the OpenROAD flow scripts' ASAP7 platform, and Python 3.11 with NumPy and py3gpp 0.6.0.
Some py3gpp functions cover only part of what the block needs, and the model fills the
gaps (Reference model, Use of py3gpp). The test command is

```
make ci
```

which runs `make tables-check`, `make lint`, `make elab`, `make model-test`,
`make test`, `make coverage`, `make mutants`, `make formal-sva` and `make formal` in
groups sized for a 24 GB machine (Hunedoara-SCL Verification, Test command).
`.ci/run` installs the Python packages and calls it. Lint and elaboration cover
the five shipped builds (`default`, `one_engine`, `no_fast`, `no_et` and `no_al`). Tests that fail on the design as it stands
are listed in `dv/known_failures.txt` and reported as known failures when their budget
verdict is all that failed (Hunedoara-SCL Verification, Known failures).

One bench or run can be selected, for example
`python3 scripts/run_tests.py --jobs 2 --run fair unit/sched`. `JOBS` sets the number
of parallel jobs of `make lint`, `make test` and `make mutants`.

| Target | What it does |
|---|---|
| `make synth` | synthesis of the full default build on ASAP7, timed at the slow corner. `SYNTH_BUILDS=engine`, `rank`, `mstop`, `sched` or `ingest` synthesizes `hnd_scl` at `HND_NMAX` = 128, `hnd_scl_rank`, `hnd_scl_mstop`, `hnd_sched` or `hnd_ingest` alone |
| `make pnr` | layout of the units one by one (`syn/pnr.mk`), the LLR memory as its bit slice. `make pnr-synth` runs only the synthesis step of each build |
| `make gate` | `gate-reset`, `gate-regs` and `gate-top` on the reduced netlist (one engine, `HND_NMAX` = 128) in Icarus with the ASAP7 cell models |
| `make figures` | accuracy, false-alarm, early-termination and pre-screen figures on the RTL (`FIGURES_ARGS="--screen off"` with the screen off) |
| `make model` | the same figures on the reference model |
| `make et-study` | curves of the early-termination rule families on the model |
| `make tables` | regenerates `rtl/hnd_tables.sv` from py3gpp's tables |
| `make soak` | random soak of the top level on the default, no-early-termination, one-engine and no-adaptive-list builds |

Every layout build uses the one flow configuration (`syn/config.mk`) and the one SDC
(`syn/hnd_top.sdc`). The scheduler and the engine are past 40,000 cells, so `make pnr`
lays out the scheduler at 16 entries and 16 jobs (64 and 64 shipped) and the engine unit
by unit at `HND_NMAX` = 128, with the LLR memory at 64. The CRC unit, the register
block and the soft-bit store are laid out in parts, and every other unit is laid out whole
at full size
(Hunedoara-SCL Architecture, Layout plan).

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, listed in compile order by `hnd_top.f`, and the lint waivers in `rtl/lint/` |
| `dv/unit/`, `dv/top/` | unit testbenches, and the top-level testbench with a folder per build option and the figures runs |
| `dv/gate/` | gate-level benches and the simulation model of the SRAM macro |
| `dv/model/` | the Python reference model and the vector generators |
| `dv/tests/cases/` | vector and case files written by the generators |
| `formal/` | SymbiYosys harnesses |
| `syn/` | the elaboration check, the flow configuration and the SDC |
| `doc/`, `sw/include/` | the specification, and the register header |

## Measured results

Cycle figures are clock cycles at 333 MHz. The method and RTL revision of each figure are
given in Hunedoara-SCL Architecture (Measured figures, Passes of a job, Layout plan,
Synthesis), Hunedoara-SCL Decoder (Measured figures, Adaptive list), Hunedoara-SCL
Verification and Formal proofs.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| One decode, N = 512, every DCI K, early termination off | at most 800 | 326 to 790 | `make test`, `unit/engine_fast:cycles` |
| The same, plain build | at most 800 | 2,729 to 3,184 (misses) | `make test`, `unit/engine:cycles` |
| L = 2 and L = 8 passes of an escalated job, N = 512, every DCI K | at most 450 and 800 | 408 and 791 (K = 164) | `make test`, `unit/engine_fast:al_cycles` |
| Escalated job, both passes, N = 512, every DCI K, model estimate | at most 1,250 | 1,241 (K = 164) | `python3 -m dv.model.adaptive_study budget` |
| 64 decodes of N = 512, early termination off, strobe to last status record | at most 41,600 | 18,074 | `make test`, `top:throughput` |
| The same, no-early-termination build | at most 41,600 | 18,074 | `make test`, `top/no_et:throughput` |
| The same, plain build | at most 41,600 | 94,402 (misses) | `make test`, `top/plain:throughput` |
| 64 noise-only decodes of N = 512, adaptive list enabled, every job escalating, early termination off | at most 41,600 | 38,612 | `make test`, `top:al_throughput` |
| The same with a DCI on each of the 32 CCE sets: slot, and the longest escalated job | at most 41,600 and 1,250 | 38,617 and 1,199 (commit 12cfcf1) | `make test`, `top:al_found_throughput` |
| 64 noise-only decodes of N = 512, adaptive list enabled, every job escalating, early termination on | at most 41,600 | 27,338 | `make test`, `top:al_et_throughput` |
| The same with a DCI on each of the 32 CCE sets: slot, and the longest escalated job | at most 41,600 and 1,250 | 32,605 and 1,201 (commit 8db8245) | `make test`, `top:al_et_found_throughput` |
| Strobe to first job offer, 64 entries x 4 sizes, pre-screen on | at most 320 | 303 to 306 | `make test`, `unit/sched` |
| Code descriptor miss | at most 140 | 45 to 138 | `make test`, `unit/code` |
| Rate recovery per job, AL 1, 2, 4, 8, 16 | 7 x AL + N/16 + 30 | 25, 41, 70, 98, 154 | `make test`, `unit/ratercv` |
| Block errors at reset (pre-screen on), K = 36 AL2, K = 80 AL4, K = 164 AL8, PBCH, 4,000 frames each | at most 1.25% | 1.07%, 1.03%, 0.97%, 0.95%, no valid frame screened (commit d7f76a2) | `make figures FIGURES_JOBS=2 FIGURES_ARGS="--frames 4000"` |
| The same, K = 100 AL4, no table fitted on it | at most 1.25% | 0.80% (commit d7f76a2) | `rtl_figures.py --only 100,4` (Hunedoara-SCL Decoder, Results on the RTL) |
| The same before the pre-screen, 20,000 frames a DCI point | at most 1.25% | 1.15%, 1.08%, 1.12%, 0.95% | `make figures` (commit 269ee7a) |
| False alarms, noise only, eight RNTIs, DCI and PBCH, pre-screen on | at most 2 in 20,000 | 0 and 0 in 20,000 (3,832 and 16,128 decoded, commit d7f76a2) | `make figures FIGURES_JOBS=2 FIGURES_ARGS="--frames 4000"` |
| The same, every candidate decoded (before the pre-screen) | at most 2 in 20,000 | 0 and 0 in 20,000 | `make figures` (commit 269ee7a) |
| Noise-only decode cycles over a full decode, three DCI points: early termination alone, and with the pre-screen on | at most 40% (early termination alone) | 62.4% (misses), and 7.4% with the pre-screen (commit d7f76a2) | `make figures FIGURES_JOBS=2 FIGURES_ARGS="--frames 4000"` |
| Noise-only candidates screened at reset, three DCI points and PBCH | none | 45.7%, 96.9%, 100%, 19.4% | the same |
| Block errors with the adaptive list enabled, 4,000 frames each | at most 1.25% | 1.07%, 1.03%, 0.97%, PBCH 0.92% | `make figures FIGURES_ARGS="--adaptive --frames 4000"` (commit c62b725) |
| False alarms with the adaptive list enabled, DCI and PBCH | at most 2 in 20,000 | 0 and 0 in 20,000 | the same |
| Noise-only decode cycles with the adaptive list enabled, three DCI points | at most 40% | 95.1% (misses), against 62.4% with it off | the same |
| The same three figures on the model, 4,000 frames and 4,000 noise-only decodes a point | as above | 1.00%, 0.97%, 1.00%, PBCH 1.10%; 0 false alarms; 97.8% (commit b1771e9) | `make model MODEL_ARGS="--adaptive --frames 4000 --noise 12000"` |
| Worst setup slack at WC before placement, full default build | at least 0 | +444.5 ps (commit 31253c8) | `make synth` |
| The same, one-engine build | at least 0 | +432.2 ps (commit 16b404f) | `make synth SYNTH_BUILDS=one_engine` |
| The same, no-adaptive-list and no-early-termination builds | at least 0 | +461.1 ps and +391.8 ps (commit 670741b) | `make synth SYNTH_BUILDS="no_al no_et"` |
| The same, engine with the adaptive list (`HND_NMAX` = 128) | at least 0 | +386.6 ps | `make synth SYNTH_BUILDS=engine` |
| The same, scheduler and soft-bit store alone | at least 0 | +1,494.2 ps and +1,880.9 ps | `make synth SYNTH_BUILDS="sched ingest"` |
| Layout builds that pass every check, the reset timed | all | 27 of 27 (commits 4826901, 8287cb9 and b3d980b) | `make pnr` |
| Worst setup slack of the layouts, WC | at least 0 | +28.3 ps (`beta`) | `make pnr` |
| Worst hold slack of the layouts, BC | at least 0 | +17.5 ps (`sched`) | `make pnr` |
| Worst recovery and removal slack of the layouts | at least 0 | +1,393.6 ps (`csrmstop`, WC) and +22.5 ps (`pathmem`, WC) | `make pnr` |
| Control outputs known after reset from X, reduced netlist of commit 8761cf3 | all six | all six | `make gate-reset` |
| Register reset values and read-back, reduced netlist of commit 8761cf3 | nine registers | nine, and ten read back | `make gate-regs` |
| Top-level cases on the reduced netlist of commit 8761cf3, same outputs as the RTL run | four | four | `make gate-top` |
| Scheduler completion bound in simulation | 26 cycles | 1 to 25 cycles over 119 slots (commit 33e74ab) | `make formal-sva`, `unit/sched:fair` |
| The same for tables of up to 64 entries x 4 sizes, at 64 and at 16 entries and jobs | the per-slot bound of Formal proofs, Bound for larger tables | met in every fair slot, with 0 cycles to spare in `fair_worst` | `make test`, `unit/sched:fair_*`, `unit/sched_layout` |
| Line and branch coverage | at least 90% | 99.3% and 99.7% (commit 37a943e) | `make coverage` |
| Cover points hit | all | 116 of 116 (commit 37a943e) | `make coverage` |
| Mutants killed | 30, at most two waived | 59 killed, 5 proved equivalent, 2 waived and M75 and M77 pending, of 68 (commit 37a943e) | `make mutants` |
| `.ci/run` on a clean clone | half an hour (aim) | 3,187 s on two cores beside two full syntheses (commit 094615a, misses), 2,317 s on five beside a layout (commit 37a943e, misses), 1,689 s on five beside a layout (commit cae5fb3), 1,030 s on five (commit 714c082), 2,669 s on five alone (commit 5c50002, misses) | `.ci/run` under `taskset` |
| Soak cases passed, release 1.2 RTL | all | 500 of 500, and 460 of 460 | `make soak` |
| Soak cases passed with the pre-screen, commit 670741b, four builds | all | 1,225 of 1,225 (1,200 with the pre-screen) | `scripts/soak.py` as `make soak` runs it, benches built beforehand |

## Known issues

Every item is a failing test, a missed target or work not yet done.

- Early termination misses its 40% target (62.4%), because a table that is safe for the
  smallest payload of its class fires only late in the code. With the pre-screen on, the
  same candidates take 7.4% (Hunedoara-SCL Decoder, Results on the RTL).
- The adaptive list is disabled at reset, because no gate kept the block errors within
  1.25% and saved noise-only cycles. Enabled, it takes 95.1% of a full decode on noise on
  the RTL and 97.8% on the model, because every noise-only decode escalates
  (Hunedoara-SCL Decoder, Results on the model with the adaptive list).
- The model's cycle estimate was fitted on L = 8 decodes and puts a full L = 2 pass 3% to
  7% above the engine (Hunedoara-SCL Decoder, Results on the model with the adaptive list).
- The pre-screen thresholds fit the model's gain control (6 soft-bit units). A receiver
  with another front end must derive its own from its noise estimate
  (Hunedoara-SCL Decoder, CCE-energy pre-screen).
- K = 36 with AL1, which is not one of the accuracy points, stays above 1.25% on the model
  with or without the metric stop (Hunedoara-SCL Decoder, Metric-stop tables, Results).
- The plain build, which misses the slot budget in simulation, has not been synthesized at
  full size (Hunedoara-SCL Architecture, Synthesis).
- The gate-level runs cover only the reduced build, without timing, PBCH, the adaptive
  list or byte strobes (Hunedoara-SCL Verification, Gate-level runs).
- Mutant M75 survives the two-state unit benches and cannot be proved equivalent by
  `make mutants`. It changes only placement outputs of `hnd_scl_list` in cycles without a
  placement, which no reader uses, so it stays pending
  (Hunedoara-SCL Verification, Mutants and proofs).
- Mutant M77 changes a line that feeds only a lint sink of `hnd_scl`, so no test can see
  it, and its equivalence proof on the whole engine has not been run. It stays pending.
- The plain build (`FastNodes = 0`) cannot meet the slot budget, so `unit/engine:cycles` and
  `top/plain:throughput` fail (Hunedoara-SCL Architecture, Measured figures).
- The measurement jobs of `unit/engine:cycles` (the code masks of the DCI grid, decoded on
  noise) are timed but their results are not compared with the model. Only the vector
  jobs of that run are.
- No run reaches the elaboration-time function `banks_distinct` of `hnd_ratercv`, and it has
  no coverage waiver (Hunedoara-SCL Verification, Coverage).
- The full-size scheduler proof decides in time only with a core to itself (Formal proofs,
  Results). Its bound is proved for one entry with one size, and for larger tables it is
  checked in simulation only, where no slot that a strobe met came within 3 cycles of the
  strobe term of its bound (Formal proofs, Bound for larger tables).
- MARGIN_THRESH stays 0, because many correct decodes have a margin of 0
  (Hunedoara-SCL Decoder, Threshold reset values).
- With the pre-screen off, an all-zero block is a valid PBCH codeword and passes
  MARGIN_THRESH. At reset the screen retires such an empty region
  (Hunedoara-SCL Interface, PBCH soft bits).
- The mid-slot write cycles of the live-register runs and of `top:mix_live`, the engine
  timing of `top:mstop_classes`, the strobe cycles of `top:mix_strobe` and the
  walk-strobe windows of `top:screen_strobe_walk` and `top:screen_store` hold only while
  the design's timing stays as it is (Hunedoara-SCL Verification, Live registers).
- `.ci/run` misses its half-hour aim on two cores (3,187 s), took 1,689 s to 2,317 s
  on five cores beside a layout and 2,669 s on five cores alone (Hunedoara-SCL
  Verification, Run times).
