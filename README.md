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

which runs `make tables-check`, `make lint`, `make elab`, `make model-test`, `make test`,
`make coverage`, `make mutants`, `make formal-sva` and `make formal` in groups sized for a
24 GB machine (Hunedoara-SCL Verification, Test command). `.ci/run` installs the Python
packages and calls it. Lint and elaboration cover the five shipped builds (`default`,
`one_engine`, `no_fast`, `no_et` and `no_al`). Tests that fail on the design as it stands
are listed in `dv/known_failures.txt` and reported as known failures.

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
by unit at `HND_NMAX` = 128, with the LLR memory at 64. The CRC unit and the register
block are laid out in parts, and every other unit is laid out whole at full size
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
| Strobe to first job offer, 64 entries x 4 sizes | at most 320 | 303 to 305 | `make test`, `unit/sched` |
| Code descriptor miss | at most 140 | 45 to 138 | `make test`, `unit/code` |
| Rate recovery per job, AL 1, 2, 4, 8, 16 | 7 x AL + N/16 + 30 | 25, 41, 70, 98, 154 | `make test`, `unit/ratercv` |
| Block errors, K = 36 AL2, K = 80 AL4, K = 164 AL8 (20,000 frames each), PBCH (4,000) | at most 1.25% | 1.15%, 1.08%, 1.12%, 0.95% | `make figures` |
| False alarms, noise only, eight RNTIs, DCI and PBCH | at most 2 in 20,000 | 0 and 0 in 20,000 | `make figures` |
| Noise-only decode cycles, early termination on over off, three DCI points | at most 40% | 62.4% (misses) | `make figures` |
| The same with the adaptive list enabled, reset gate, model | at most 40% | 104.5% (misses), against 66.3% with it off | `python3 -m dv.model.adaptive_study gate --frames 4000 --noise 3000` |
| The same on the RTL, 200 frames and 600 noise-only decodes a point | at most 40% | 95.3% (misses), against 62.5% with it off on the same decodes | `make figures FIGURES_ARGS="--adaptive --frames 200 --noise 600 --pbch-noise 200"` |
| Block errors with the adaptive list enabled, the same run | at most 1.25% | 2.00%, 0.50%, 1.00%, PBCH 1.00%, too few frames to judge | the same |
| False alarms with the adaptive list enabled, reset gate, model, early termination on and off | at most 1 in 10,000 | 0 in 20,000 each, whose 95% bound of 1.5 in 10,000 does not show the target | `python3 -m dv.model.adaptive_study alarms --noise 20000` |
| Worst setup slack at WC before placement, full default build | at least 0 | +1,043.6 ps (before the adaptive list) | `make synth` |
| The same, engine with the adaptive list (`HND_NMAX` = 128) | at least 0 | +386.6 ps | `make synth SYNTH_BUILDS=engine` |
| Layout builds that pass every check | all | 19 of 26 (misses) | `make pnr` |
| Worst setup slack of the passing layouts, WC | at least 0 | +49.3 ps (`rank`) | `make pnr` |
| Worst hold slack of the passing layouts, BC | at least 0 | +6.5 ps (`sched`) | `make pnr` |
| Control outputs known after reset from X, reduced netlist of commit 8761cf3 | all six | all six | `make gate-reset` |
| Register reset values and read-back, reduced netlist of commit 8761cf3 | nine registers | nine, and ten read back | `make gate-regs` |
| Top-level cases on the reduced netlist of commit 8761cf3, same outputs as the RTL run | four | four | `make gate-top` |
| Scheduler completion bound in simulation | 26 cycles | 1 to 25 cycles over 119 slots | `make formal-sva`, `unit/sched:fair` |
| Line and branch coverage | at least 90% | 99.5% and 99.8% | `make coverage` |
| Cover points hit | all | 96 of 96 | `make coverage` |
| Mutants killed | 30, at most two waived | 53 of 59, 4 proved equivalent, 2 waived | `make mutants` |
| Soak cases passed | all | 500 of 500, and 460 of 460 | `make soak` |
| `.ci/run` on a clean clone, two cores | about 60 minutes | 2,919 s | `.ci/run` (`make ci`) |

## Known issues

Every item is a failing test, a missed target or work not yet done.

- Early termination misses its 40% target, because a table that is safe for the smallest
  payload of its class fires only late in the code (Hunedoara-SCL Decoder, Results on the RTL).
- The adaptive list is disabled at reset, because no gate kept the block errors within 1.25%
  and saved noise-only cycles at the accuracy points (Hunedoara-SCL Decoder, Escalation gate).
- With the adaptive list enabled, `make figures` has had only a run of 200 frames a point,
  too few to judge the block errors and false alarms, and `make model` none
  (Hunedoara-SCL Decoder, Results on the RTL with the adaptive list).
- Of the engine units that the adaptive list changed, `nodecap` and `ctrl` pass their layouts
  and `sclresult` passes on the RTL before its margin flags moved into `hnd_scl`; `psum`,
  `chbuf` and the new `llrslice` have not been laid out (Hunedoara-SCL Architecture, Layout plan).
- The full default build has not been synthesized with the adaptive list, whose 32-lane
  capture needed a faster penalty sum (Hunedoara-SCL Architecture, Engine timing).
- K = 36 with AL1, which is not one of the accuracy points, stays above 1.25% on the model
  with or without the metric stop (Hunedoara-SCL Decoder, Metric-stop tables, Results).
- The no-early-termination and plain builds have not been synthesized, and the one-engine
  build only at `HND_NMAX` = 128 (Hunedoara-SCL Architecture, Synthesis).
- Seven of the 26 layout builds do not pass. `ratercv`, `code`, `chbuf` and `beta` have no
  finished layout, and `llrslice`, `csrmstop` and `crcpayload` have not been laid out
  (Hunedoara-SCL Architecture, Layout runs).
- `csr` passed only before the stop-table file moved out of it, and has not been laid out in
  its present form (Hunedoara-SCL Architecture, Layout runs).
- Unit inputs still need thousands of hold buffers at BC, because the SDC's clock uncertainty
  also applies to hold at the ports (Hunedoara-SCL Architecture, Layout plan).
- The gate-level runs cover only the reduced build, without timing, PBCH or byte strobes
  (Hunedoara-SCL Verification, Gate-level runs).
- The plain build (`FastNodes = 0`) cannot meet the slot budget, so `unit/engine:cycles` and
  `top/plain:throughput` fail (Hunedoara-SCL Architecture, Measured figures).
- No run reaches the elaboration-time function `banks_distinct` of `hnd_ratercv`, and it has
  no coverage waiver (Hunedoara-SCL Verification, Coverage).
- The full-size scheduler proof decides in time only with a core to itself, and its simulation
  counterpart covers only tables of one entry with one size (Formal proofs, Results and
  Scheduler).
- MARGIN_THRESH stays 0, because many correct decodes have a margin of 0
  (Hunedoara-SCL Decoder, Threshold reset values).
- An all-zero block is a valid PBCH codeword and passes MARGIN_THRESH at reset
  (Hunedoara-SCL Interface, PBCH soft bits).
- The mid-slot write cycles of the live-register runs and the engine timing of
  `top:mstop_classes` hold only while the design's timing stays as it is
  (Hunedoara-SCL Verification, Live registers).
