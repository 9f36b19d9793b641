# Hunedoara-SCL

Hunedoara-SCL is a 5G NR PDCCH blind decoder in SystemVerilog. It takes the descrambled
soft bits of up to four component carriers, builds every distinct (CCE set, payload size)
of a slot's candidate table once, decodes it with a CRC-aided successive-cancellation list
decoder (L = 8), tests every configured RNTI against that one decode, and writes a result
descriptor for each DCI found and a status record for each table entry into two rings in
system memory. PBCH table entries (A = 32 at AL8, checked against the unscrambled CRC) are
decoded by the same engines and reported in the same rings. The soft bits of slot n are decoded during slot n+1 while slot n+1 streams
into the other half of a ping-pong CCE store.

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
  256-CCE ping-pong store with framing checks and a sealed handover at each slot strobe.
- APB4 registers with a shadow and an active configuration bank (64 table entries, four
  carriers with eight RNTIs and four payload sizes each), copied on commit at the strobe.
- A scheduler that validates entries, merges duplicate (CCE set, size) pairs into one job,
  orders jobs by priority and aggregation level, keeps up to 16 in flight and issues one
  status record per entry in table order, with overrun handling for strobes that find work
  pending and a queue of waiting slots for long bus stalls.
- Code construction per TS 38.212 (N from 32 to 512, repetition, puncturing, shortening)
  with an eight-entry descriptor cache, and rate recovery with saturating combining.
- Two list engines (L = 8, 64 f/g PEs, 8-bit LLRs, 12-bit normalized metrics) with a
  three-stage 8-of-16 sorter, lazy path copy through pointer tables, per-path CRC24C
  syndromes through the input interleaver, distributed-CRC marks and a metric stop
  looked up in a 16-step threshold table by the decode's progress.
- PBCH decode (release 1.1): a PBCH table entry (A = 32, AL8) is a job like any other and
  merges with an AL8 DCI job of 32 bits over the same CCEs. The CRC unit keeps one
  zero-start syndrome per path with eight RNTI hypotheses and a ninth PBCH hypothesis, and
  each entry's status record counts only matches of its own kind.
- A 128-bit AXI4 write master for 64-byte descriptors and 16-byte status records, ring
  overflow accounting, a reliability-margin threshold and one interrupt.
- Build options of `hnd_top`: `NumEngines` (1 or 2), `FastNodes` and `EarlyTerm`.
- Port protocol assertions on every interface of `hnd_top` (`rtl/hnd_port_checks.sv`),
  cover points of the test plan in the units, and the PBCH cover points in a port monitor
  of the top-level testbench (`dv/top/tb_top_cover.sv`).

The specification is in `doc/`: the interface (Hunedoara-SCL Interface), the decoder
algorithm (Hunedoara-SCL Decoder), the architecture (Hunedoara-SCL Architecture) and the
design review table (Hunedoara-SCL Design Review). Software sees the block through `sw/include/hnd_regs.h`.

## Building and testing

This is release 1.1 of the block, which adds the PBCH decode to release 1.0. The ID
register reads 0x484E0101 (tag "HN", version 1.1), as `HND_VERSION_MAJOR` and `HND_VERSION_MINOR` in `sw/include/hnd_regs.h` say, and the
csr testbench checks the one against the other. The release was built and measured with
Verilator 5.052, slang 11.0.0, Yosys 0.69 with `read_slang`, SymbiYosys 0.68, Icarus
Verilog 13.0, OpenROAD 26Q2 with OpenSTA 3.1.0 and the OpenROAD flow scripts' ASAP7
platform, and Python 3.11 with NumPy and py3gpp 0.6.0. The test command is

```
make ci
```

which runs `make tables-check` (the generated constant tables match their generator, and every
test, run, proof and make target named in the design review exists),
`make lint` (Verilator `-Wall` and slang on the four shipped builds), `make elab` (Yosys
elaborates each build and finds no latch, combinational loop, undriven or multiply driven
net), `make model-test` (the reference model's self-tests), `make test` (every unit and
top-level testbench), `make coverage` (merged line, branch and
cover-point coverage against 90%, waivers in `dv/coverage_waivers.txt`), `make mutants`
(the deliberate test bugs of `dv/mutants/table.tsv`), `make formal-sva` and `make formal`
(SymbiYosys proofs, see Formal proofs). The steps run in groups sized for the
memory of a 24 GB machine, and each prints its wall time, CPU time and the machine's
load. `.ci/run` installs the Python packages and calls it. Tests that fail on the design
as it stands are listed in `dv/known_failures.txt` and reported as known failures.

The benches are built with coverage, except the build-option benches (`top/no_et`,
`top/one_engine`, `top/plain`, `unit/engine_no_et`) and the figures benches (`top/figures`,
`unit/engine_figures`). Their `coverage` file says off, or points for `top/no_et` and
`top/one_engine`, which are built with cover points alone because the testbench's PBCH
points of those two builds are reached only there. Every run is judged either way. In the
coverage of the last run with every bench built with coverage, the build-option benches
added no line, branch or cover point (in `make coverage`, the merge with and without them gave the same
3,033 of 3,036 lines, 870 of 872 branches and 52 of 52 cover points). In the merge of
release 1.1 the two points benches add `PbchDescNoEtBuild_C` and `PbchDescOneEngine_C` and
no line or branch. Leaving them out, and compiling the
generated C++ at -O1 rather than Verilator's -Os, which halves the top-level coverage
build, cut the processor time of `make test coverage` in CI from 135 to 44 minutes.

The CRC event queue does not fill through the ports of an engine or of `hnd_top`. With
its apply stage free, `hnd_crc` holds at most five of its eight events for any K and
information mask, against a controller held to its fastest rates (Hunedoara-SCL
Architecture, Decoding engine). That bound comes from a search by
`python3 -m dv.model.crc_queue`, which no make target runs, and it is not a proof. Cover
point `c_evt_stall` is therefore reached only in the engine testbench's `crc_hold` run,
which holds the apply stage by force, and every other engine run fails if the queue
fills.

Targets outside CI:

| Target | What it does |
|---|---|
| `make synth` | synthesis of `hnd_top` at full size on ASAP7 with the OpenROAD flow (`syn/config.mk`, `syn/hnd_top.sdc`), timed at the slow corner, reported by `scripts/synth_report.py`; `SYNTH_BUILDS=engine` synthesizes `hnd_scl` alone at `HND_NMAX` = 128 with its units kept, `SYNTH_BUILDS=rank` the reliability order of one path (`hnd_scl_rank`), `SYNTH_BUILDS=mstop` the metric-stop threshold of one engine (`hnd_scl_mstop`) |
| `make pnr` | layout of the units one by one (`syn/pnr.mk`), the scheduler at 16 entries and 16 jobs and the engine's units at `HND_NMAX` = 128 (the LLR memory at 64), among them the reliability order of one path, reported by `scripts/pnr_report.py`; `make pnr-synth` runs only the synthesis step of each build and prints its cell count |
| `make gate` | gate-level runs on the reduced netlist (one engine, `HND_NMAX` = 128): `gate-reset` from X in Icarus with the ASAP7 cell models, `gate-regs` register access through APB, `gate-top` a top-level case, replayed on the netlist in Icarus and checked by the top-level testbench (`dv/gate/gate.mk`) |
| `make figures` | accuracy, false-alarm and early-termination figures measured on the RTL (`scripts/rtl_figures.py`) |
| `make model` | the same figures on the reference model |
| `make tables` | regenerates `rtl/hnd_tables.sv` from py3gpp's tables |
| `make soak` | random soak of the top level: the soak cases of `SOAK_SEEDS` (default 1-100) on the default build and of `SOAK_OPTION_SEEDS` (default 1-30) on the no-early-termination and one-engine builds, written into `build/soak/cases/` by the model and judged by the top-level testbench, at most `SOAK_JOBS` (2) at a time, failing if any case fails (`scripts/soak.py`) |

The soak cases (`gen_top_cases --soak`) go further than the three fixed random cases. Each
runs three to seven slots on seeds of its own and also draws PBCH entries, PBCH jobs shared
with 32-bit AL8 DCIs, sizes up to A = 140, invalid entries, candidates from clean to
hopeless Es/N0, carriers rewritten between slots, short packets, level tables, small rings,
early termination off and AXI stalls, holds and error responses. The strobes come held for
two cycles, on a packet, with a COMMIT write or while the block is disabled, and some cut
a decoding slot or meet a stalled bus that closes and loses slots. Resets come at once, in
a burst or in a packet, and one live register may be written in mid-slot. A failing seed is
run again alone with `make soak SOAK_SEEDS=<seed> SOAK_OPTION_SEEDS=`, and its log is
`build/soak/top/run_soak<seed>.log`. A seed that fails on the design is kept as a case in
`dv/tests/cases/` (`SOAK_KEPT` in the generator), with a run in the bench and a line in
`dv/known_failures.txt`. The last run, `make soak SOAK_SEEDS=1-300 SOAK_OPTION_SEEDS=1-100`,
passed all 500 cases (300, 100 and 100) in 1,387 s on two jobs of a shared machine, with the
benches already built, and a second run of seeds 301 to 600 and 101 to 180 passed all 460
in 1,268 s. Building the three benches without coverage takes about 8 minutes.

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, `hnd_top.f` lists it in compile order, lint waivers in `rtl/lint/` |
| `dv/unit/` | unit testbenches (ingest, csr, sched, code, ratercv, engine, rank, pmsort, crc, result) |
| `dv/top/` | top-level testbench of the default build, with folders for the plain-decoder, one-engine and no-early-termination builds and the figures runs |
| `dv/gate/` | gate-level benches and the simulation model of the SRAM macro |
| `dv/model/` | the Python reference model and the vector generators |
| `dv/tests/cases/` | vector and case files written by the generators |
| `formal/` | SymbiYosys harnesses |
| `syn/` | the elaboration check, the flow configuration and the one SDC |

## Reference model and py3gpp

The reference model in `dv/model/` follows the decoder and interface specifications bit
for bit and writes the vector and case files that the testbenches replay. It takes the
reliability sequence, the input interleaver and the sub-block pattern from py3gpp at run
time, and builds candidates with py3gpp's `nrCRCEncode`, `nrPolarEncode` and
`nrRateMatchPolar` where they apply. Some py3gpp 0.6.0 functions cover only part of what
the block needs, and the model fills the gaps (details in `dv/model/README.md`):

- `nrPolarEncode` fixes N = 2^nmax and leaves out the pre-frozen positions of puncturing
  and shortening, so it is used for repetition codes at N = 512 only, and the model
  encodes every other code with the same transform.
- `nrRateMatchPolar` and `nrRateRecoverPolar` implement repetition only, so puncturing and
  shortening are done in the model.
- `nrPolarDecode` is a plain SC decoder, not CA-SCL, so the floating-point reference is
  the model's own CA-SCL decoder with L = 8 (`dv/model/float_scl.py`), and
  `nrPolarDecode` serves as a cross-check of repetition codes.

## Measured results

Each figure names the make target and the bench that measured it. Cycle figures are
clock cycles at the one 333 MHz clock. `make test` fails when a decode of N = 512 in the
`cycles` run of `unit/engine_fast` passes 800 cycles, or when the default build's
`throughput` case passes 41,600. The synthesis and layout rows were measured on the RTL
of release 1.0 and have not been repeated since the PBCH decode was added, nor have the
rate-recovery and code-descriptor rows, whose units it left unchanged. The exceptions are
the second `hnd_sched` layout and the engine-unit layouts, which ran on the release 1.1
RTL. The gate-level rows were measured on a netlist of the release 1.1 RTL at commit
5b847b9 (561,319 cells and 88,425 um2 after synthesis).

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| One engine decode, N = 512, every DCI K, early termination off, default build | at most 800 | 326 to 790 (worst at K = 164) | `make test`, `unit/engine_fast` run `cycles` |
| One engine decode, N = 128 and 256, default build | | 168 to 357 and 244 to 566 | `make test`, `unit/engine_fast` run `cycles` |
| One engine decode, N = 512, plain build (`FastNodes = 0`) | at most 800 | 2,729 to 3,184 (misses) | `make test`, `unit/engine` run `cycles` |
| 64 decodes of N = 512, early termination off, strobe to last status record, default build | at most 41,600 | 18,074 | `make test`, `top` case `throughput` |
| The same, no-early-termination build | at most 41,600 | 18,074 | `make test`, `top/no_et` case `throughput` |
| The same, one-engine build | | 35,755 | `make test`, `top/one_engine` case `throughput` |
| The same, plain build | at most 41,600 | 94,402 (misses) | `make test`, `top/plain` case `throughput` |
| Strobe to first job offer, 64 entries x 4 sizes | 320 | 303 to 305 | `make test`, `unit/sched` |
| Rate recovery per job, AL 1, 2, 4, 8, 16 | 7 x AL + N/16 + 30 | 25, 41, 70, 98, 154 | `make test`, `unit/ratercv` |
| Code descriptor miss | about 140 | 45 to 138 | `make test`, `unit/code` |
| Worst setup slack at WC before placement, full default build, 3.0 ns clock | at least 0 | +1,043.6 ps, no failing end point; 1,537,587 cells, 210,292 um2 | `make synth` |
| Layout of `hnd_csr`: routed nets, router DRC, worst setup and hold at WC and BC | all, 0, at least 0 | all, 0, +1,075.2 and +1,744.8 ps, +79.5 and +12.1 ps | `make pnr`, build `csr` |
| Layout of `hnd_result`, the same figures | all, 0, at least 0 | all, 0, +794.8 and +1,373.5 ps, +99.4 and +17.4 ps | `make pnr`, build `result` |
| Layout of `hnd_ratercv` | routed, 0 DRC, at least 0 | not routed (misses); passes global routing with no overflow at 40%, detailed routing not measured | `make pnr`, build `ratercv` |
| Layout of `hnd_code` | routed, 0 DRC, at least 0 | global routing with no overflow at 40%, detailed routing not finished (misses) | `make pnr`, build `code` |
| Layout of `hnd_sched` at 16 entries and 16 jobs, 20 ps input floor | routed, 0 DRC, at least 0 | not routed, ended in clock tree synthesis after 23,039 hold buffers (misses) | `make pnr`, build `sched` |
| The same, input delay raised after clock tree synthesis (179 ps) | routed, 0 DRC, at least 0 | 9,586 hold buffers, global routing with no overflow, setup +1,371.4 ps at WC after it; stopped in detailed routing with 7,372 violations after the first pass (misses) | `make pnr`, build `sched` |
| Layout of `hnd_scl_ctrl` at `HND_NMAX` = 128: routed nets, router DRC, worst setup and hold at WC and BC | all, 0, at least 0 | all, 0, +943.1 and +1,322.6 ps, +35.6 and +15.6 ps | `make pnr`, build `ctrl` |
| Layout of `hnd_scl_rank` at `HND_NMAX` = 128, the same figures | all, 0, at least 0 | all, 0, +49.3 and +1,281.6 ps, +51.1 and +18.0 ps (77 minutes, 4.2 GB) | `make pnr`, build `rank` |
| Layout of `hnd_scl_pe` at `HND_NMAX` = 128, the same figures | all, 0, at least 0 | all, 0, +889.6 and +1,362.8 ps, +110.9 and +45.5 ps (27 minutes, 2.5 GB) | `make pnr`, build `pe` |
| Layout of `hnd_crc_pos` at `HND_NMAX` = 128, the same figures | all, 0, at least 0 | all, 0, +1,083.9 and +1,774.5 ps, +50.2 and +18.5 ps (131 minutes, 5.1 GB) | `make pnr`, build `crcpos` |
| Layout of `hnd_scl_list` at `HND_NMAX` = 128, the same figures | all, 0, at least 0 | all, 0, +624.4 and +1,403.0 ps, +45.8 and +16.9 ps (78 minutes, 7.1 GB) | `make pnr`, build `list` |
| Layout of `hnd_crc_final` at `HND_NMAX` = 128, the same figures | all, 0, at least 0 | all, 0, +1,461.0 and +1,614.4 ps, +40.0 and +18.2 ps (second run, pins one track apart, 80 minutes, 7.8 GB); the first run stopped in pin placement with 3,168 ports for 3,016 places | `make pnr`, build `crcfinal` |
| Layout of `hnd_ingest` with its six macros, the same figures | all, 0, at least 0 | all, 0, +1,583.3 and +1,863.9 ps, +108.4 and +21.1 ps (hold repaired to 60 ps, 33 minutes, 12.3 GB); the run before, repaired to 20 ps, ended at -17.5 ps of hold at BC | `make pnr`, build `ingest` |
| Layout of `hnd_crc_fetch` at `HND_NMAX` = 128, the same figures | all, 0, at least 0 | all, 0, +1,023.2 and +1,512.3 ps, +46.1 and +17.2 ps (54 minutes, 7.5 GB) | `make pnr`, build `crcfetch` |
| Layout of `hnd_scl_mstop` at `HND_NMAX` = 128, the same figures | all, 0, at least 0 | all, 0, +1,426.4 and +1,640.5 ps, +23.1 and +16.0 ps (18 minutes, 2.0 GB) | `make pnr`, build `mstop` |
| Layout of `hnd_scl_nodecap` at `HND_NMAX` = 128, the same figures | all, 0, at least 0 | all, 0, +962.0 and +1,696.7 ps, +34.8 and +18.7 ps (14 minutes, 5.2 GB) | `make pnr`, build `nodecap` |
| Layout of `hnd_scl_nodeseq` at `HND_NMAX` = 128, the same figures | all, 0, at least 0 | all, 0, +1,911.6 and +2,149.5 ps, +22.6 and +16.9 ps (7 minutes, 1.3 GB) | `make pnr`, build `nodeseq` |
| Layout of `hnd_pathmem` at `HND_NMAX` = 128, the same figures | all, 0, at least 0 | all, 0, +1,165.6 and +1,499.0 ps, +36.0 and +16.8 ps (15 minutes, 1.8 GB) | `make pnr`, build `pathmem` |
| Layout of `hnd_scl_fork` at `HND_NMAX` = 128, the same figures | all, 0, at least 0 | all, 0, +504.1 and +1,294.2 ps, +46.6 and +18.1 ps (109 minutes, 8.4 GB) | `make pnr`, build `fork` |
| Layout of `hnd_scl_psum` at `HND_NMAX` = 128, the same figures | all, 0, at least 0 | all, 0, +1,524.9 and +1,943.4 ps, +43.1 and +18.4 ps (73 minutes, 6.3 GB) | `make pnr`, build `psum` |
| Layout of `hnd_scl_llrmem` at `HND_NMAX` = 64 | routed, 0 DRC, at least 0 | not routed (misses); global routing with no overflow, setup +1,286.9 ps at WC after it; stopped in the first detailed-routing pass | `make pnr`, build `llrmem` |
| Control outputs known after reset from X, reduced netlist | all six | all six, 2.2 minutes, 6.0 GB | `make gate-reset` |
| Register reset values and read-back over APB, reduced netlist | nine registers | nine reset values, and ten registers written and read back, every read-data bit seen at 0 and 1, no wait state, no error, 1.9 minutes, 6.0 GB | `make gate-regs` |
| Top-level case on the reduced netlist, judged by the top-level testbench | | passes: 924 cycles, two AL1 decodes, one descriptor and two status records, 64 checks, no output differing from the RTL run, 7.1 minutes, 6.0 GB | `make gate-top`, case `reduced/top_gate` |
| Scheduler completion bound in simulation, slot ends inside a fair window | | 96, after 1 to 24 cycles at the head against the bound of 26 | `make formal-sva`, `unit/sched` run `fair` |
| Line and branch coverage of the shipped RTL | 90% each | 99.3% of lines (3,203 of 3,224), 100% of branches (932 of 932), 74 of 74 cover points hit (52 in the units, 22 PBCH points in the top-level testbench) | `make coverage`, in the `.ci/run` of commit 0e8b27a |
| Mutants killed | 30, at most two waived | 35 of 37 killed, 2 waived as equivalent | `make mutants` |
| `.ci/run` on a clean clone, HOME empty | about 60 minutes on two cores | 2,919 s on two cores (`taskset`, commit a824feb, on a machine shared with layouts, load 7 to 13): tables-check 2 s, model-test 94 s, lint 144 s, elab 431 s, test and coverage 1,478 s (132 passed, 2 known failures), mutants 594 s (35 killed, 2 waived), formal-sva 246 s, formal 170 s, 72 minutes of processor time in all. On eight cores (load 5 to 9) commit 12f4880 took 1,393 s: elab 303 s, test and coverage 657 s, mutants 227 s, formal-sva 127 s, formal 79 s. On four cores (`taskset`, load 7 to 13, beside layouts) commit 0e8b27a took 1,663 s: elab 333 s, test and coverage 870 s, mutants 236 s, formal-sva 136 s, formal 88 s | `.ci/run` (`make ci`) |

Accuracy is measured at the Es/N0 where the floating-point CA-SCL decoder (L = 8) gives
1% block errors. `dv/tests/cases/operating_points.txt` holds those points, found by search
on the floating-point model (`python3 -m dv.model.gen_operating_points`, which no make
target runs, 20,000 frames a point, 95% Wilson intervals in brackets): K = 36 at AL2 -3.60 dB (0.91%, 0.78% to 1.05%),
K = 80 at AL4 -3.27 dB (1.01%, 0.89% to 1.16%), K = 164 at AL8 -2.88 dB (0.90%, 0.78% to
1.04%). The PBCH point (K = 56, E = 864) is in `dv/tests/cases/operating_points_pbch.txt`
(`gen_operating_points --pbch`, the same search): -7.92 dB (1.14%, 1.00% to 1.29%). Its
final run sits above 1% inside its interval, so the point errs towards the noisy side,
and the search was not refined further. The points of K = 36 at AL1, AL4, AL8 and
AL16, where the second fit of the metric-stop tables was made, are in
`dv/tests/cases/operating_points_levels.txt` (`gen_operating_points --levels`, 3,000
frames a search run and 10,000 a final run).

| Figure | Target | RTL (`make figures`) | Model (`make model`, 4,000 frames a point) |
|---|---|---|---|
| Block errors, K = 36, AL2, -3.60 dB | at most 1.25% | 1.11% (222 of 20,000) | 1.00% |
| Block errors, K = 80, AL4, -3.27 dB | at most 1.25% | 1.07% (215 of 20,000) | 0.85% |
| Block errors, K = 164, AL8, -2.88 dB | at most 1.25% | 1.07% (214 of 20,000) | 0.95% |
| False alarms, eight RNTIs, MARGIN_THRESH at reset | at most 2 in 20,000 | 2 in 20,000 (0, 1 and 1 by point) | 0 in 20,000 |
| Block errors, PBCH, K = 56, AL8, -7.92 dB | at most 1.25% | 0.88% (35 of 4,000) | 1.05% |
| False PBCH results, PBCH entries alone, MARGIN_THRESH at reset | at most 2 in 20,000 | 0 in 20,000 | 0 in 6,666 |
| Noise-only decode cycles, early termination on over off | at most 40% | 85.7% over the mix (misses): 73.2%, 89.8% and 86.8% by point | 83.6% over the mix (misses): 74.0%, 90.4% and 86.5% by point |
| The same at the PBCH point, a code that no table was fitted on | | 87.1% | |

The RTL figures come from one full `make figures` run of the default build with every
register at its reset value, made on the RTL of commit 445b8ec (7,946 s with seven jobs on
a shared eight-core machine). Accuracy and false alarms are counted at the top level, from
the descriptors the block writes: a frame is right only when its DCI or PBCH is reported
once with its kind, RNTI and payload and nothing else is reported for it (the block
errors include 3, 1 and 1 wrong DCIs reported by point, and no wrong PBCH). The
early-termination ratio is taken on the engine testbench from the engine's own cycle
count over the same noise-only candidates, because noise-only decodes write no
descriptor. All 210 runs of the figures run compared every decode with the model and
matched, so the run is also a long random regression. `make figures` was not run again
on the RTL changes made after that commit. Every bench checks their decisions against the
model. The register resets, the parity register of the node datapath and the ones-table
index of hnd_crc also left every run log of the unit and top-level benches identical,
cycle counts included, and the new lent-write condition of the LLR memory those of the
engine benches. The carrier-hole read changes only the register block. The model and RTL columns use different seeds
and frame counts. Both run the soft bits through the demodulator model's gain control,
which holds the noise at 10 soft-bit units (Hunedoara-SCL Design Review, case M2).
`make test` runs a sample of 100 frames a point, the PBCH point included, and 500
noise-only decodes shared by the four points (`top/figures`, `unit/engine_figures`), and
judges only the match with the model.

The proofs (`make formal`, details in Formal proofs): the sorter (best 4 of 8 under
the tie rule) is proved by k-induction, soft-bit store ownership and path-pointer validity
are proved unbounded with abc pdr, the scheduler's job conservation and status order are
proved unbounded by k-induction at 4 table entries and 4 jobs, its completion within 26
cycles unbounded with abc pdr at 2 entries and 2 jobs, and the full-size scheduler is
checked to depth 20.

Synthesis of the full default build (`make synth`, one run of 8,374 s, that is 2 h 20 min
on a shared machine, with a peak of 8.7 GB in Yosys) meets 3.0 ns at the slow corner (WC)
with no failing end point. The run was made on the RTL as it stood before the last
changes of this release, which typed the engine's node-class signals and gave the
clipping and register-map functions a single return, and before the walk position and
operand addressing of the engine controller moved into `hnd_scl_walk`. Those changes keep
the logic (the controller move was shown equivalent by a Yosys equivalence check of the
old and new controller in the default, plain and no-early-termination builds, a check that
is not part of the project), and every bench still matches the model bit for bit with
unchanged cycle counts, but the netlist was not made again. It also predates the move of
the node's ranking into `hnd_scl_rank`, which was synthesized only in the engine build
below. The mask write of `hnd_code` also changed after that run, so its row below is for
the earlier RTL. In the synthesis step of `make pnr` (build `code`) the new mask write gave
31,112 cells and 4,127 um2 on the RTL of that time, against 31,845 cells and 4,606 um2 for
the earlier one (the layout table below gives 30,145 cells on release 1.1).

| Unit (`make synth`, default build, WC) | Cells | Area (um2) |
|---|---|---|
| `hnd_scl`, each of two, without the three parts below | 585,017 and 585,927 | 71,734 and 71,815 |
| `hnd_crc`, each of two | 76,311 and 76,290 | 9,174 and 9,182 |
| `hnd_pmsort`, each of two | 10,228 | 1,273 |
| `hnd_pathmem`, each of two | 3,468 | 388 |
| `hnd_sched` | 73,532 | 9,472 |
| `hnd_ratercv` | 45,477 | 5,923 |
| `hnd_code` | 32,561 | 4,634 |
| `hnd_csr` | 23,621 | 3,351 |
| `hnd_result` | 8,529 | 1,125 |
| `hnd_ingest` with its six fakeram7_2048x39 macros | 2,892 | 20,557 |
| `hnd_top` in all | 1,537,587 (153,301 flops, 6 macros) | 210,292 |

The `hnd_ratercv` row predates the banked combine buffer. Synthesized alone in the
synthesis step of `make pnr PNR_BUILDS=ratercv`, the unit went from 45,217 cells and
5,854 um2 with the earlier deinterleaver to 34,316 cells and 4,890 um2 (5,681 flops), on the RTL of that time (34,295 cells on
release 1.1, in the layout table below).

The worst slack is +1,043.6 ps, total negative slack 0, and the ten worst end points are
all first-stage compares of the path-metric sorter (`u_pmsort.beats_q`, +1,044 to
+1,067 ps). Before placement the reset net is not timed (see the SDC). The engine alone
at `HND_NMAX` = 128 with its units kept (`make synth SYNTH_BUILDS=engine`, 420,181 cells,
32 minutes, 3.3 GB) also met 3.0 ns with the all-pairs ranking, worst +474 ps on the same
sorter path, and timed the paths between its units: the list placement through the node
into the partial sums was +564 ps, and no path runs from an input port to an output port
(details in the architecture specification, Engine timing). The one-engine option was
synthesized at `HND_NMAX` = 128 for the gate-level runs, with the units and the engine's
units kept as modules. On release 1.0 this took 41 minutes and 4.6 GB for 546,728 cells.
At commit 5b847b9 of release 1.1 it gave 561,319 cells and 88,425 um2 in 28 minutes with
a 2.1 GB peak, next to other jobs on a loaded machine.

The node's ranking is now `hnd_scl_rank`, one instance per path. It takes the eight least
reliable of 32 positions through sorting networks on groups of eight and a merge by
counting, in the same two cycles as before, so every decision and cycle count is
unchanged. `unit/rank` checks every node size against a selection in the testbench and
against the all-pairs rank counting, with random magnitudes, small alphabets full of ties
and all 65,536 patterns of magnitudes 0 and 1 over 16 lanes (each shared by two lanes in
different groups of eight). Every run of `unit/engine_fast`, the first three runs of
`unit/engine_no_et` and `top`, and `top:throughput` give the same output line for line as
before, down to every decode's cycle count (326 to 790 cycles for N = 512 in the `cycles`
run of `unit/engine_fast`, 18,074 cycles for `top:throughput`). The engine build keeps the
new module as its own hierarchy.

| `make synth SYNTH_BUILDS=engine`, WC | All-pairs ranking | `hnd_scl_rank` |
|---|---|---|
| `hnd_scl` in all, cells | 420,181 | 399,407 |
| Node datapath with its ranking, cells | 193,542 | 170,305 |
| Ranking of one path, cells | | 11,486 to 12,159 |
| Worst setup slack | +474 ps | +382 ps |

The run with `hnd_scl_rank` meets 3.0 ns with no failing end point. Its ten worst end
points (+382 to +394 ps) are the node's decisions behind the second cycle of a ranking,
and the sorter paths that were the worst before now have more slack than those. The run
took 43 minutes on a shared machine with a peak of 1.7 GB in Yosys.

The layout (`make pnr`) is done unit by unit on a shared machine, with three cores a
build by default (`PNR_CORES`; the release 1.0 layouts ran on four). With the hold repair margin of 20 ps, `hnd_csr` routed every net with no router
DRC violation (44,716 cells, 4,828 um2, 57.9% utilization), setup +1,075.2 ps at WC and
+1,744.8 ps at BC, hold +79.5 ps at WC and +12.1 ps at BC (53 minutes). `hnd_result`
passed the same checks (15,918 cells, 1,666 um2, 60.5% utilization), setup +794.8 and
+1,373.5 ps, hold +99.4 and +17.4 ps (25 minutes). At the configured 40% core
utilization, `hnd_ratercv` stopped in clock tree synthesis, where detailed placement
could not fit the hold buffers (about 22,000) that its input ports need against the 20 ps
minimum input delay. A second run at 25% (`make pnr PNR_BUILDS=ratercv
CORE_UTILIZATION=25`) got it through clock tree synthesis, and it then stopped in global
routing with congestion. Where that congestion sits was not analyzed.

`hnd_code` used to stop in global routing with congestion at 40% and at 25%. Its scan
then set the info mask through eight 512-way decoders of the scanned positions, and read
the entry being built back through a second 512-bit mux. We now wire every mask bit to
the one reliability ROM word and lane that can mark it, so a mark is an AND of a one-hot
word pointer and the lane's select, and each cache entry is updated on its own enable.
The descriptors and the miss cycles are unchanged (`unit/code`). At the configured 40%
core utilization (`make pnr PNR_BUILDS=code`) the unit now gets through global routing
with no overflow, using 14.6% of the routing resources (34.3% of M2 and 28.8% of M3), at
38,873 cells, 4,779 um2 and 46.5% utilization. The minimum input delay was raised to
213 ps after clock tree synthesis, and after global routing the worst setup slack at WC
was +934.6 ps and the worst hold slack +20.1 ps. Detailed routing had not finished when
this was written, so the unit has no router DRC count or final timing yet.

In `hnd_ratercv` we took the deinterleaver's read of the whole combine buffer in every
lane as the likely cause. The buffer is now split into 16 banks, and each output lane
takes one bank's read (architecture specification, Memories). The layout also raises
the minimum input delay after clock tree synthesis to the unit's smallest clock
insertion delay plus clock-to-Q (222 ps for this unit). With both changes the unit's
layout at the configured 40% core utilization (`make pnr PNR_BUILDS=ratercv`) gets
through clock tree synthesis with 12,355 hold buffers, the worst hold before repair
being -133 ps on the input register of the store read data. It comes to 5,932 um2 at
49% utilization there, with setup +1,114.8 ps at WC. Global routing then finishes with
no overflow on any layer, using 21.0% of the routing resources (42.8% on M2, the
busiest layer). Detailed routing had not finished when these figures were taken, so the
unit's routed nets, router DRC and final slacks are not yet measured. The earlier RTL was
not laid out again with the new input delay, so which of the two changes let the unit
route is not known. The run was made on the RTL just before the lane offset of the
deinterleaver was moved into its own statement, a change that keeps the logic.

Those runs used a 20 ps minimum input delay against the propagated clock. The layout now
raises it after clock tree synthesis, before the hold repair, to the smallest insertion
delay of the unit's own flops plus the smallest flop clock-to-Q at BC (`syn/pnr_cts.tcl`,
reason in the SDC), because a neighbour on the same tree launches no earlier. On the
clock tree of the first `hnd_ingest` layout that is 224.7 + 37.4 ps, so 262 ps (measured
by the hook on that run's CTS database). The first `hnd_sched` layout (16 entries and 16
jobs, 24,146 cells after synthesis) still had the 20 ps floor. It was placed at 26,201
cells and 41.2% utilization, and clock tree synthesis then inserted 23,039 hold buffers
(49% more cell area). The end points in the repair log are mostly walk registers loaded
straight from the `bank_i` input. The run was ended from outside about 35 minutes into
the detailed placement that follows, so it has no layout figures. The first `hnd_ingest`
layout (also at 20 ps) had 316 router violations at 80% of the second detailed-routing
iteration, at 11 GB, and had not finished.

The second `hnd_sched` layout and the engine units are the first runs with the raised
input delay, all on the release 1.1 RTL and on three cores of the shared machine. For
`hnd_sched` (25,105 cells after synthesis, placed at 27,099 cells and 41% utilization)
the hook set 179 ps (insertion 142.7 ps, clock-to-Q 37.0 ps). The hold repair still found
3,496 end points below the 20 ps margin, the worst at -105.5 ps, again walk registers
(`u_walk.map_q` and `u_walk.carrier_o`) fed from the input ports, and it inserted 9,586
hold buffers (19.8% more cell area, 37,096 cells at 51% utilization) where the first run
needed 23,039. Read on the CTS database of `make pnr` after the repair, the input path to
`u_walk.map_q[31]` must arrive 242.6 ps after the edge at BC, which is the clock at that
flop (182.7 ps, 40 ps after the earliest flop), the 50 ps clock uncertainty and the 9.9
ps hold time, and the repair adds its 20 ps margin. At WC it is 341.5 ps (270.0, 50 and
21.6 ps). The 179 ps input delay plus about 33 ps of logic (at BC) falls short of this at
both corners, so the repair put five hold buffers on the path, which now has +42.2 ps at
BC and +65.3 ps at WC. Global routing then finished with no overflow, using 17.5% of the
routing resources (37.9% on M2), with the worst setup slack at WC +1,371.4 ps. Detailed
routing was stopped from outside after its first pass (7,372 violations). For `hnd_scl_ctrl` the hook set
119 ps (82.4 + 36.8 ps), and 2,679 hold buffers (19.6% more area) cleared 1,021 end
points. That layout passes every check of `make pnr` in 96 minutes with a peak of 4.4 GB.
The later engine-unit runs (builds `rank`, `pe`, `crcpos`, `list` and `crcfinal`) used two
cores each (`PNR_CORES=2`), with at most three layouts at a time on the shared machine.

The first `hnd_scl_rank` layout, on three cores, was stopped from outside at the start of
its second detailed-routing pass (4,412 violations after the first), with +1.1 ps of
setup slack at WC after global routing. Its next run, on two cores, passes every check
of `make pnr` in 77 minutes with a peak of 4.2 GB. The hook set 115 ps (78.7 + 36.7 ps),
and 418 hold buffers cleared 211 end points. After global routing the repair brought
157 end points up from -106.0 ps (the worst at `half_q`, from the `llr_i` input through
about 2.4 ns of logic) to +2.2 ps. Detailed routing took 60 minutes, with 4,312, 735,
524, 20 and then no violations after its five passes. The routed layout has +49.3 ps of
setup slack at WC, from `half_q` through the merge to `order_o`, and +18.0 ps of hold
slack at BC.

The 64 PEs (`hnd_scl_pe`) have no flop, so the hook kept the 20 ps input floor and the
layout needed no hold buffer. They pass every check of `make pnr` in 27 minutes with a
peak of 2.5 GB (16,551 cells, 41.5% utilization), with the worst setup slack +889.6 ps
at WC and the worst hold slack +45.5 ps at BC.

The interleaver walk of the CRC unit (`hnd_crc_pos`) passes every check of `make pnr` in
131 minutes with a peak of 5.1 GB (15,448 cells, 41.4% utilization). The hook set 127 ps
(90.0 + 37.2 ps), and 1,221 hold buffers cleared 827 end points. Global routing used
20.3% of the routing resources with no overflow (41.5% on M2), and detailed routing
took 96 minutes, with 10,898, 2,984, 2,777, 172 and then no violations after its five
passes. The crossbars into and out of its 16-entry position queue are the densest wiring
of the engine units laid out so far. The worst setup slack is +1,083.9 ps at WC and the
worst hold slack +18.5 ps at BC.

The first layout of the final CRC check (`hnd_crc_final`) stopped in pin placement. The
unit has 3,168 ports, because it reads all eight paths' payloads, syndromes and metrics,
and at 40% utilization the die edge gives 3,016 pin places at the flow's default spacing
of two tracks (the die perimeter would have to grow from 295.7 to 304.1 um). Its build
now places the pins one track apart (`syn/pnr.mk`), which gives 6,040 places and keeps the
utilization. Inside the engine these ports are nets, so the setting only concerns the
unit laid out alone. The second run got through pin placement (3,168 pins on 6,040
places), clock tree synthesis (hook 126 ps, 85.0 + 41.8 ps, with 1,004 hold buffers for
644 end points) and global routing, after which the worst setup slack at WC was
+1,466.4 ps. Detailed routing took 68 minutes, with 7,384, 1,375, 1,034, 52, 12, 4, 4
and then no violations after its eight passes, and the layout passes every check of
`make pnr` in 80 minutes with a peak of 7.8 GB (19,150 cells, 44.4% utilization). The
worst setup slack is +1,461.0 ps at WC and the worst hold slack +18.2 ps at BC.

The path list with its sorter (`hnd_scl_list`) passes every check of `make pnr` in 78
minutes with a peak of 7.1 GB (23,784 cells, 44.1% utilization). The hook set 154 ps
(117.6 + 36.7 ps), and 2,343 hold buffers cleared 790 end points. Global routing used
25.0% of the routing resources with no overflow (42.9% on M2), and detailed routing took
63 minutes, with 6,947, 1,446, 1,051, 17 and then no violations after its five passes.
The worst setup slack is +624.4 ps at WC, on the sorter's first-stage compare
(`u_pmsort.beats_q`), and the worst hold slack +16.9 ps at BC. An earlier run of the same
build was stopped from outside 16 minutes into detailed routing, at 6.4 GB, to keep the
layouts within their share of the machine's memory.

The CCE store (`hnd_ingest`, 3,011 cells and six fakeram7_2048x39 macros) had its second
run with the raised input delay (262 ps). It routed every net with no router DRC
violation in 41 minutes at 11.7 GB, with 919, 60, 41 and then no violations after its
four detailed-routing passes, but it ended at -17.5 ps of hold slack at BC (-300.2 ps in
all), on the write data of the macros. The worst path runs from `wr_q[87]` to `wd_in[7]`
of `gen_half[0].u_ram.gen_col[2].u_macro`, which must hold 50 ps past a clock edge that
reaches the macro 4.1 ps after the launching flop, with the 50 ps clock uncertainty on
top. The repair after global routing had left every end point at 20 ps or more, so these
paths lost at least 37.5 ps in detailed routing. The build now repairs hold to 60 ps
(`syn/pnr.mk`), which asks more of the repair and leaves every check as it was. That run
inserted 4,295 hold buffers after clock tree synthesis and 382 after global routing, and
it passes every check of `make pnr` in 33 minutes with a peak of 12.3 GB (12,570 cells,
41.1% utilization). Detailed routing took 24 minutes, with 1,121, 70, 34, 3, 3 and then
no violations after its six passes. The worst setup slack is +1,583.3 ps at WC and the
worst hold slack +21.1 ps at BC. The die is sized by the macros (230 um square), which is
why so few cells need that much memory. An earlier start of the same run was stopped from
outside as it began detailed routing, to keep the layouts within the machine's memory.

The event queue and fetch stage of the CRC unit (`hnd_crc_fetch`) pass every check of
`make pnr` in 54 minutes with a peak of 7.5 GB (16,983 cells, 51.7% utilization). The
hook set 152 ps (111.4 + 40.8 ps), and 4,451 hold buffers cleared 1,845 end points.
Global routing used 17.1% of the routing resources with no overflow, and detailed routing
took 42 minutes, with 3,444, 407, 385, 30, 4, 3, 3 and then no violations after its eight
passes. The worst setup slack is +1,023.2 ps at WC and the worst hold slack +17.2 ps at
BC. The metric-stop threshold unit (`hnd_scl_mstop`, 3,791 cells after synthesis) passes
in 18 minutes at 2.0 GB, and the capture of one path slot (`hnd_scl_nodecap`, 3,352
cells) in 14 minutes at 5.2 GB, the fast-node sequencer (`hnd_scl_nodeseq`, 1,140 cells) in
7 minutes at 1.3 GB, and the pointer tables (`hnd_pathmem`, 2,684 cells) in 15 minutes at
1.8 GB, each with at least +962 ps of setup slack at WC and +16.0 ps of hold slack at BC.

The LLR memory is laid out at `HND_NMAX` = 64, where it has 36,674 cells after synthesis
(58,106 at 128). The memory alone builds at that size, since its word index keeps two
bits, while the engine as a whole needs 128. The hook set 232 ps (185.1 + 47.3 ps), and
10,109 hold buffers cleared 4,909 end points behind its 1,712 input ports, which took the
unit to 48% utilization. Global routing used 28.2% of the routing resources with no
overflow, with the worst setup slack at WC +1,286.9 ps after it. Detailed routing was
stopped from outside after 35 minutes, at 60% of its first pass with 6,923 violations and
10.6 GB, because the rest of the machine's memory was needed for the other layouts and
the test run. It has no layout result.

The order and fork costs of the node datapath (`hnd_scl_fork`, 26,155 cells after
synthesis) pass every check of `make pnr` in 109 minutes with a peak of 8.4 GB (29,123
cells, 43.3% utilization). The hook set 161 ps (121.1 + 40.5 ps), and 2,361 hold buffers
cleared 955 end points. Global routing used 26.4% of the routing resources with no
overflow, and detailed routing took 92 minutes, with 11,199, 2,186, 1,947, 58, 5, 1, 1 and
then no violations after its eight passes. The worst setup slack is +504.1 ps at WC and
the worst hold slack +18.1 ps at BC. Its detailed routing was held back for up to 7
minutes after global routing, to keep the layouts within the machine's memory.

The partial sums (`hnd_scl_psum`, 19,506 cells after synthesis) pass every check of `make
pnr` in 73 minutes with a peak of 6.3 GB (19,811 cells, 40.6% utilization). The hook set
163 ps (115.9 + 47.2 ps), and 1,069 hold buffers cleared 763 end points. Global routing
used 20.3% of the routing resources with no overflow, and detailed routing took 61
minutes, with 6,555, 1,114, 857, 10, 1, 1 and then no violations after its seven passes.
The worst setup slack is +1,524.9 ps at WC and the worst hold slack +18.4 ps at BC.

The list engine is laid out by its units, each at `HND_NMAX` = 128 (the LLR memory at 64)
and with the parameters the engine gives it. The engine build itself (`PNR_BUILDS=engine`) is kept but
left out of the default list. The scheduler (73,532 cells at full size) and the engine
are the blocks past 40,000 cells, so the scheduler is laid out at a reduced size and the
engine unit by unit at the smaller mother code. Every other block is laid out whole at
full size. Cell counts are from the synthesis step (`make pnr-synth`) on the release 1.1
RTL, and a result older than that RTL says so.

| Build | Module | Covers, at size | Cells after synthesis | Layout result |
|---|---|---|---|---|
| `csr` | `hnd_csr` | register block | 29,202 | passes (release 1.0 RTL) |
| `result` | `hnd_result` | status records | 8,583 | passes (release 1.0 RTL) |
| `ratercv` | `hnd_ratercv` | rate recovery with the banked combine buffer | 34,295 | global routing with no overflow, detailed routing not finished (earlier RTL) |
| `code` | `hnd_code` | code descriptors with the new mask write | 30,145 | global routing with no overflow, detailed routing not finished (earlier RTL) |
| `ingest` | `hnd_ingest` | CCE store with its six fakeram7_2048x39 macros, hold repaired to 60 ps | 3,011 | passes |
| `sched` | `hnd_sched` | scheduler at 16 entries and 16 jobs (64 and 64 shipped) | 25,105 | stopped in detailed routing, 7,372 violations after the first pass |
| `ctrl` | `hnd_scl_ctrl` | decode controller with its walk (`hnd_scl_walk`) and CRC event queue, fast nodes and early termination on | 6,055 | passes |
| `list` | `hnd_scl_list` | path list with its sorter (`hnd_pmsort`) | 20,254 | passes |
| `pe` | `hnd_scl_pe` | the 64 f/g processing elements, which have no clock, so the SDC times their ports against a virtual clock | 15,384 | passes |
| `llrmem` | `hnd_scl_llrmem` | LLR memory at `HND_NMAX` = 64, 8 x 63 x 8 bits | 36,674 | stopped in the first detailed-routing pass |
| `crcpos` | `hnd_crc_pos` | interleaver walk of the CRC unit | 14,744 | passes |
| `crcfetch` | `hnd_crc_fetch` | event queue and fetch stage of the CRC unit | 11,156 | passes |
| `crcapply` | `hnd_crc_apply` | apply stage of the CRC unit, the path state of eight slots | 40,127 | not laid out |
| `crcfinal` | `hnd_crc_final` | final CRC check, pins one track apart | 16,032 | passes |
| `rank` | `hnd_scl_rank` | reliability order of one path | 12,079 | passes |
| `nodecap` | `hnd_scl_nodecap` | LLR capture, hard decisions and penalty sums of one path slot | 3,352 | passes |
| `beta` | `hnd_scl_beta` | decisions of every slot, with their placement and the decided node | 20,848 | stopped before detailed routing |
| `fork` | `hnd_scl_fork` | order, fork count and fork costs of every slot | 26,155 | passes |
| `nodeseq` | `hnd_scl_nodeseq` | fast-node sequencer | 1,140 | passes |
| `mstop` | `hnd_scl_mstop` | metric-stop threshold | 3,791 | passes |
| `pathmem` | `hnd_pathmem` | pointer tables of the path slots | 2,684 | passes |
| `sclresult` | `hnd_scl_result` | result beats of a finished job | 7,583 | stopped in the fourth detailed-routing pass |
| `psum` | `hnd_scl_psum` | partial sums of every stage per path slot | 19,506 | passes |
| `chbuf` | `hnd_scl_chbuf` | the two channel buffers | 22,673 | stopped in the second detailed-routing pass |

The fast-node datapath (`hnd_scl_node`) was 171,542 cells in one piece at `HND_NMAX` = 128,
71,646 of them outside its eight ranks (synthesis step with the ranks kept through
`HND_KEEP`), so the rest of it now sits in three modules with a build each: `nodecap` (one
per path slot), `beta` and `fork`. Their counts are from the RTL of that split, which is
newer than release 1.1. The registers and their resets are unchanged, and every run of
`unit/engine`, `unit/engine_fast` and `top` gives the same output as before line for line.
A register-matched equivalence check of the old and new `hnd_crc` and `hnd_scl_node` (each
register paired by name, unchanged submodules as black boxes, Yosys and ABC, at `HND_NMAX` =
128 and 512) proved both splits equal for every input sequence, with registers without
reset starting equal on both sides. For `hnd_crc` it also held with undefined values
modelled. The check was run by hand and is not part of the repository. The node
datapath's own set-up and capture banks (2,004 cells) and the wrapper of `hnd_crc` are in
no build. Every engine unit now has a build, so the engine is covered by its parts
except for those and the wiring of `hnd_scl` itself.

The three gate-level runs pass on the reduced netlist (one engine, `HND_NMAX` = 128,
561,319 cells) of release 1.1, commit 5b847b9. The netlist runs in Icarus with the ASAP7
cell models and no delays, and every flop starts at X. Every control output
(`s_axis_tready_o`, `apb_pready_o`, `m_axi_awvalid_o`, `m_axi_wvalid_o`, `m_axi_bready_o`,
`irq_o`) is known after reset, nine registers read back their reset values and ten registers
their written values over APB with no wait state and no error, with every read-data bit seen at 0 and
at 1. Icarus cannot read `hnd_pkg`, which now holds an unpacked array parameter, so the
Icarus benches take the port widths from a package of their own, and their build fails
when a width differs from the netlist's. The register bench expected the ID of release
1.0 and now expects 0x484E0101.

`make gate-top` runs the case `reduced/top_gate`: reset values, register read-back and one
slot of two AL1 decodes at N = 128, one of which finds its DCI. The RTL run records the
inputs and outputs of `hnd_top` for 924 cycles. Icarus compiles the netlist in about a
minute and replays the inputs in about four, one of them spent loading it. In the replay a
control output must never be X, and the write address, write data and read data must not
be X while valid. Every output must also equal the RTL run's in every cycle, the address
and data only while valid. The top-level testbench then runs the case against a player of
the netlist's outputs, so its own checks of the descriptor, the two status records, the
register reads and the interrupt judge the netlist. It passed with 64 checks. The
netlist's outputs equal the RTL's in every cycle, and outside the compared fields only the
write data while WVALID is low differs, which the RTL run starts from random values and
the replay puts out as 0 where the netlist has X. The fault checks that follow were run
on the netlist and traces of commit 445b8ec and not repeated on commit 5b847b9. On those
traces, one flipped bit in a descriptor beat or in a status-record beat failed the
testbench, `irq_o` held low failed its interrupt check, and one flipped input bit failed
the player. A stand-in for
the netlist that plays back the RTL's outputs passes the replay, and fails it when `irq_o`
is flipped for one cycle, which the testbench alone does not notice. A copy of the netlist
with the sign bit of the first PE lane of path 0 stuck at 0 failed the replay. It raised
AWVALID and WVALID for a status record at cycle 496, where the RTL run wrote nothing, and
482 outputs differed in all. Without the comparison the same netlist had failed at the
player, because the testbench's answers to that write left the recording. The fault was
planted by hand, because cell names repeat across the kept modules and
`scripts/plant_fault.py` needs a name that is unique in the file.

On the netlist of release 1.0, a netlist with a missing reset flop and one with `irq_o`
forced to X both failed `gate-reset`. Copies of that netlist with one fault each, planted
by cell name with `scripts/plant_fault.py`, all failed `gate-regs`: the reset value of
`et_enable_q` or of `irq_en_q[3]` inverted, read-data bit 0 or bit 7 stuck at 0, and the
write enable of IRQ_ENABLE stuck inactive. The first, third and fourth of these were run
before the bench gained its read-data patterns. None of them was repeated on the netlist
of release 1.1.

## Known issues

Every item is a failing test, a missed target or work not yet done.

- Early termination misses its target. With the reset tables of release 1.1, noise-only
  decodes on the RTL take 85.7% of a full decode's cycles over the three points (73.2%,
  89.8% and 86.8%, `make figures`), and 83.6% on the model (`make model`), against at
  most 40%. The curves of `make et-study` show
  what limits it: of the rule families tried (a table per code or per aggregation level,
  unscaled tables, the frozen penalty ratio, the metric over the frozen magnitude, the gap
  to the best path that the distributed CRC has not marked, and combinations), the best
  is one table per level fitted at each point, at 61.7% on the odd tuning frames (which also chose its fit, so they are not held out)
  and 53.1% on the report frames, and reaching 40% over the mix costs about 2% block
  errors at every point. K = 36 with AL2 leaves almost no budget, because the model alone
  already loses 1.18% there on the fitting frames. Those fitted tables are not the reset
  values, because a table fitted at one K cuts most correct decodes of smaller K at the
  same level (design review, cases M1 and M6). Only AL2, fitted at its smallest K, stops
  at reset, and AL1, AL4, AL8 and AL16 reset to 4095. A second attempt fitted the tables
  of AL1, AL4, AL8 and AL16 at K = 36, each at its level's own 1% point of the
  floating-point decoder (-0.32, -6.85, -9.81 and -12.86 dB), and was not adopted
  (decoder specification, Tables fitted at the smallest payload). Those tables save
  nothing at the three points (83.6% over the mix on the report frames of `make model`,
  as with the reset tables), because a table loose enough for K = 36 almost never fires
  on noise at K = 80 or K = 164. They do save cycles at K = 36 itself (82.5% down to
  67.6% with AL4), but lose more than 1.25% there, 61 of 4,000 report frames with AL4
  and 51 of 4,000 frames of a separate check set with AL8. Tables chosen by payload size
  as well as by level would be needed to gain at the three points.
- At K = 36 with AL16 (-12.86 dB) the model loses 1.85% and 2.10% of 4,000 frames
  without any stop, on the check frames (`python3 -m dv.model.figures --set check`) and
  on the report frames of `make model`, where the floating-point decoder loses 0.90% of
  the same check frames. At K = 36 with AL1 (-0.32 dB) it loses 1.40% of the report
  frames. The requirement's accuracy target names three other points, which the model
  meets. The loss is the engine's 8-bit LLR. The demodulator model's gain control holds
  the noise at 10 soft-bit units, so at -12.86 dB the g function saturates at an LLR of
  only 5.8. On the check frames a wide engine LLR alone gives 39 block errors instead of
  74, the whole chain made ideal gives the floating-point decoder's 36, and ideal soft
  bits, combining or path metrics each move at most two frames. At AL1 and AL2 no stage
  costs more than five frames in 12,000, and at AL1 the floating-point decoder itself
  loses 153 of them. The candidate fix changes no hardware: a gain control at 6 units
  gives 42 at AL16 and 47 at AL1, and 27, 35 and 40 at the three accuracy points,
  against 31, 35 and 41 with the present gain and 30, 33 and 40 for the floating-point
  decoder, all of 4,000 check frames (`python3 -m dv.model.fixed_point_study --chains
  candidates` with `--points` naming each point, decoder specification, Fixed-point loss
  at low Es/N0). `make model` and `make figures` have not been run at that gain.
- Each engine takes all 960 table bits from the register block and selects the 192 of
  its job's level in front of its own table register. The threshold unit synthesized
  alone (`make synth SYNTH_BUILDS=mstop`, 3,862 cells, 442.3 um2) meets 3.0 ns at WC by
  +1,562.8 ps with the port budgets of the constraints (600 ps on every input). Its worst
  path is the step of the walked node into the entry register of a deferred Rate-0 pass,
  so every path through the level select has more slack than that. What the 960-bit bus
  to both engines costs in routing is not known, because the top has not been laid out.
- The no-early-termination and plain builds have not been synthesized, and the
  one-engine build only at `HND_NMAX` = 128. A full-size synthesis takes over two hours
  and about 9 GB, so the machine allowed few such runs next to the other work.
- The layout misses its pass. `hnd_csr`, `hnd_result`, `hnd_ingest` and the engine units
  `ctrl`, `rank`, `pe`, `crcpos`, `crcfetch`, `list`, `crcfinal`, `mstop`, `nodecap`,
  `nodeseq`, `pathmem`, `fork` and `psum` pass (`make pnr`). The rest is as follows.
  - `hnd_sched` at 16 entries and 16 jobs has no finished layout. Both runs were stopped
    from outside, the second in detailed routing with 7,372 violations after the first
    pass, 68 minutes in (8.9 GB, 9,586 hold buffers, no overflow in global routing). It
    has had no further run, because it needs about 9 GB for over an hour and the memory
    went to the engine units.
  - `hnd_ratercv` with its banked combine buffer and `hnd_code` with its new mask write
    pass global routing with no overflow at the configured 40% core utilization, but their
    detailed routing has never finished. Each already has two runs that ended in the flow
    on the release 1.0 RTL (`hnd_ratercv` in clock tree synthesis at 40% and in global
    routing at 25%, `hnd_code` in global routing at 40% and at 25%), and the runs on the
    present RTL were stopped before detailed routing finished. Neither had a further run.
  - The LLR memory at `HND_NMAX` = 64 (build `llrmem`, 36,674 cells after synthesis, 10,109
    hold buffers) passed global routing with no overflow and +1,286.9 ps of setup slack at
    WC, and its only run was stopped from outside at 60% of the first detailed-routing
    pass (6,923 violations, 10.6 GB).
  - The apply stage of `hnd_crc` (build `crcapply`, 40,127 cells, just past 40,000) has not
    been laid out, and the decisions of the node datapath (build `beta`, 20,848 cells)
    were stopped after global routing, both for the machine's memory.
  - The channel buffers (build `chbuf`, 22,673 cells) were stopped from outside at the
    start of the second detailed-routing pass (7,114 violations after the first, 7.1 GB).
  - The result beats of an engine (build `sclresult`, 7,583 cells) needed 7,697 hold
    buffers for their 1,746 input ports (68% utilization after the repair), and the run
    was stopped from outside in its fourth detailed-routing pass, with 3,838, 425 and 268
    violations after the first three, for lack of time.
- The gate-level runs cover little. They run only the reduced build, with no delays and no
  layout, and `gate-top` runs one short case of two AL1 decodes at N = 128, so larger
  codes, the other aggregation levels and PBCH have not run on a netlist. The full default
  netlist has not been simulated. The replay is cycle based, so a case with a reset in its
  middle is not supported. The top-level testbench samples `irq_o` only when it reads
  IRQ_PENDING, so on its own it passes an interrupt that differs between those reads
  (`irq_o` flipped for one cycle in the replayed trace passed), and only the comparison
  with the RTL run catches that at gate level. `gate-regs` keeps every APB byte strobe
  set, so byte strobes are not tested at gate level, and `gate-reset` checks only the six
  control outputs.
- The plain build (`FastNodes = 0`) takes up to 3,184 cycles a decode and 94,402 cycles
  for 64 decodes of N = 512, so it cannot meet the slot budget. It ships for the build
  option, and `unit/engine:cycles` and `top/plain:throughput` are listed as known
  failures.
- Line coverage stays below its release 1.0 figure (`make coverage`). The lines that no
  run reaches are two elaboration-time functions (`mstop_reset_tables` in the package and
  the bank check `banks_distinct` of `hnd_ratercv`), which Verilator counts as code but
  which run only when the design elaborates. No waiver was added for them. The two
  controller lines and the branch that release 1.1 lost are reached again by directed
  engine jobs (`dv/tests/cases/engine_directed.txt`, described in the model's README),
  the LLR memory's lent write no longer has an arm that only random start values reached,
  and the holes between the carrier registers are read through the carrier view, whose
  `default` arm the register bench now reaches.
- The full-size scheduler check (depth 20, 300 s limit) needs 74 to 86 s of processor
  time, so it decides within a third of its limit only with a core to itself. On two
  cores shared with other builds it took 205 to 229 s run alone, and it ran out of time
  twice with two proofs sharing those cores, so `make formal` runs one proof per two
  cores. The simulation counterpart of the completion bound is checked only for tables of
  one entry with one size, the environment of the bound.
- The false alarms of the DCI noise-only decodes sit at the limit: 2 in 20,000 against at
  most 2 (`make figures`, one each at K = 80 with AL4 and K = 164 with AL8), where the
  model's report run of another 20,000 gave none. One more in a run of this size would
  miss the target. A higher MARGIN_THRESH trades block errors for false alarms, and that
  trade was not measured.
- An all-zero block is a valid PBCH codeword, so a PBCH entry over CCEs that hold zeros
  is reported as a PBCH with payload 0 and margin 0, which passes MARGIN_THRESH at reset
  (Hunedoara-SCL Interface, PBCH soft bits). Software that cannot rule such blocks out sets
  MARGIN_THRESH to 1 or more, or ignores PBCH descriptors with margin 0.
- Live-register writes are checked against the interface specification's table (new
  value required, old value required, either allowed) by `top:et_switch`,
  `top:mstop_switch`, `top:mstop_level_switch`, `top:margin_switch`, `top/no_et:et_switch`,
  and for PBCH jobs by `top:pbch_et_switch` and `top/no_et:pbch_et_switch`, which reuse the
  write cycles of `et_switch`. Their mid-slot write
  cycles were chosen from one run of the default build, so they land on a decode's or a
  match's old-value limit only while the design's timing stays as it is, and the
  new-value side is tested only at its limit after the strobe, which the specification
  gives as safe rather than tight. `top:mstop_level_switch` reuses the write cycles of
  `top:mstop_switch` without tuning of its own. In `make test` on the present RTL they give 16, 4 and 12
  jobs that tell the old and new AL4 table apart in the new, old and either classes.
