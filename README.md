# Hunedoara-SCL

Hunedoara-SCL is a 5G NR PDCCH blind decoder in SystemVerilog. It takes the descrambled
soft bits of up to four component carriers, builds every distinct (CCE set, payload size)
of a slot's candidate table once, decodes it with a CRC-aided successive-cancellation list
decoder (L = 8), tests every configured RNTI against that one decode, and writes a result
descriptor for each DCI found and a status record for each table entry into two rings in
system memory. PBCH table entries (A = 32 at AL8, checked against the unscrambled CRC) are
decoded by the same engines and reported in the same rings. The soft bits of slot n are
decoded during slot n+1 while slot n+1 streams into the other half of a ping-pong CCE
store.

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
- Metric-stop tables by code class (release 1.2): twenty static tables, one for each
  aggregation level and payload-size class, with the class found from K against three
  programmable boundaries. Each engine copies its job's table at the start of the decode
  through one read port that both engines share. The tables and boundaries can be
  written only while the block is disabled and idle (STATUS.CFG_IDLE).
- PBCH decode (release 1.1): a PBCH table entry (A = 32, AL8) is a job like any other and
  merges with an AL8 DCI job of 32 bits over the same CCEs. The CRC unit keeps one
  zero-start syndrome per path with eight RNTI hypotheses and a ninth PBCH hypothesis, and
  each entry's status record counts only matches of its own kind.
- A 128-bit AXI4 write master for 64-byte descriptors and 16-byte status records, ring
  overflow accounting, a reliability-margin threshold and one interrupt.
- Build options of `hnd_top`: `NumEngines` (1 or 2), `FastNodes`, `EarlyTerm` and
  `AdaptiveList` (off whenever `FastNodes` is 0). `make lint` and `make elab` cover the
  default, one-engine, plain (`no_fast`), no-early-termination and no-adaptive-list
  (`no_al`) builds.
- Port protocol assertions on every interface of `hnd_top` (`rtl/hnd_port_checks.sv`),
  cover points of the test plan in the units, and the PBCH cover points in a port monitor
  of the top-level testbench (`dv/top/tb_top_cover.sv`).

The specification is in `doc/`: the interface (Hunedoara-SCL Interface), the
architecture with its synthesis and layout (Hunedoara-SCL Architecture), the decoder
algorithm with the measured accuracy (Hunedoara-SCL Decoder), the verification
(Hunedoara-SCL Verification) and the design review table (Hunedoara-SCL Design
Review). The proofs are described in Formal proofs. Software sees the block through
`sw/include/hnd_regs.h`.

## Building and testing

This is release 1.2 of the block as far as it is built. Release 1.1 added the PBCH
decode to release 1.0, and release 1.2 replaces the per-level metric-stop tables by the
tables by code class and adds the adaptive list: a first pass with a list of 2, in
which the two live paths share the PEs, an escalation gate, and a second pass with the
full list on the same engine (Hunedoara-SCL Decoder, Adaptive list). Its registers are
CTRL.AL_ENABLE, GATE_THRESH, CNT_ESCALATED and BUILD bit 6 (default BUILD 0x00000972),
the descriptor gains list, al_enabled and escalated, and `AdaptiveList` leaves it out.
It is disabled at reset, because no gate studied on the model saved noise-only cycles at
the accuracy points without losing frames.
The ID register reads 0x484E0102 (tag "HN", version 1.2), as `HND_VERSION_MAJOR` and
`HND_VERSION_MINOR` in `sw/include/hnd_regs.h` say, and the csr testbench checks the one
against the other. The release was built and measured with Verilator 5.052, slang
11.0.0, Yosys 0.69 with `read_slang`, SymbiYosys 0.68, Icarus Verilog 13.0, OpenROAD
26Q2 with OpenSTA 3.1.0 and the OpenROAD flow scripts' ASAP7 platform, and Python 3.11
with NumPy and py3gpp 0.6.0. The test command is

```
make ci
```

which runs `make tables-check`, `make lint`, `make elab`, `make model-test`, `make test`,
`make coverage`, `make mutants`, `make formal-sva` and `make formal` in groups sized for
a 24 GB machine (Hunedoara-SCL Verification, Test command). `.ci/run` installs the
Python packages and calls it. Tests that fail on the design as it stands are listed in
`dv/known_failures.txt` and reported as known failures.

Targets outside CI:

| Target | What it does |
|---|---|
| `make synth` | synthesis of `hnd_top` at full size on ASAP7 with the OpenROAD flow (`syn/config.mk`, `syn/hnd_top.sdc`), timed at the slow corner. `SYNTH_BUILDS=engine`, `rank` or `mstop` synthesizes `hnd_scl` at `HND_NMAX` = 128, `hnd_scl_rank` or `hnd_scl_mstop` alone |
| `make pnr` | layout of the units one by one (`syn/pnr.mk`), the scheduler at 16 entries and 16 jobs and the engine's units at `HND_NMAX` = 128 (the LLR memory's bit slice at 64). `make pnr-synth` runs only the synthesis step of each build |
| `make gate` | `gate-reset`, `gate-regs` and `gate-top` on the reduced netlist (one engine, `HND_NMAX` = 128) in Icarus with the ASAP7 cell models (`dv/gate/gate.mk`). `gate-top` runs the four cases of `dv/tests/cases/reduced` |
| `make figures` | accuracy, false-alarm and early-termination figures on the RTL (`scripts/rtl_figures.py`) |
| `make model` | the same figures on the reference model |
| `make et-study` | curves of the early-termination rule families on the model |
| `make tables` | regenerates `rtl/hnd_tables.sv` from py3gpp's tables |
| `make soak` | random soak of the top level on the default, no-early-termination and one-engine builds (`scripts/soak.py`) |

The scheduler (73,532 cells at full size) and the engine are past 40,000 cells, so
`make pnr` lays out the scheduler at a reduced size and the engine unit by unit at the
smaller mother code. Every other unit is laid out whole at full size, and every build
uses the one flow configuration and SDC.

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, `hnd_top.f` lists it in compile order, lint waivers in `rtl/lint/` |
| `dv/unit/`, `dv/top/` | unit testbenches, and the top-level testbench with folders for the build options and the figures runs |
| `dv/gate/` | gate-level benches and the simulation model of the SRAM macro |
| `dv/model/` | the Python reference model and the vector generators |
| `dv/tests/cases/` | vector and case files written by the generators |
| `formal/` | SymbiYosys harnesses |
| `syn/` | the elaboration check, the flow configuration and the one SDC |
| `doc/`, `sw/include/` | the specification, and the register header |

## Reference model and py3gpp

The reference model follows the decoder and interface specifications bit for bit and
writes the vector and case files that the testbenches replay. It takes the reliability
sequence, the input interleaver and the sub-block pattern from py3gpp at run time, and
builds candidates with py3gpp's `nrCRCEncode`, `nrPolarEncode` and `nrRateMatchPolar`
where they apply. Some py3gpp 0.6.0 functions cover only part of what the block needs,
and the model fills the gaps (Reference model):

- `nrPolarEncode` fixes N = 2^nmax and leaves out the pre-frozen positions of puncturing
  and shortening, so it is used for repetition codes at N = 512 only, and the model
  encodes every other code with the same transform.
- `nrRateMatchPolar` and `nrRateRecoverPolar` implement repetition only, so puncturing
  and shortening are done in the model.
- `nrPolarDecode` is a plain SC decoder, so the floating-point reference is the model's
  own CA-SCL decoder with L = 8 (`dv/model/float_scl.py`), and `nrPolarDecode` serves
  as a cross-check of repetition codes.

## Measured results

Cycle figures are clock cycles at 333 MHz. The synthesis figures are from the RTL of
release 1.0, and the layout figures from release 1.0, 1.1 or 1.2 by build. The method and
revision of each figure are given in Hunedoara-SCL Architecture (Measured figures,
Layout plan, Synthesis), Hunedoara-SCL Decoder (Measured figures) and Hunedoara-SCL
Verification.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| One engine decode, N = 512, every DCI K, early termination off | at most 800 | 326 to 790 | `make test`, `unit/engine_fast:cycles` |
| One engine decode, N = 128 | | 168 to 357 | `make test`, `unit/engine_fast:cycles` |
| One engine decode, N = 256 | | 244 to 566 | `make test`, `unit/engine_fast:cycles` |
| One engine decode, N = 512, plain build | at most 800 | 2,729 to 3,184 (misses) | `make test`, `unit/engine:cycles` |
| 64 decodes of N = 512, strobe to last status record | at most 41,600 | 18,074 | `make test`, `top:throughput` |
| The same, no-early-termination build | at most 41,600 | 18,074 | `make test`, `top/no_et:throughput` |
| The same, one-engine build | | 35,755 | `make test`, `top/one_engine:throughput` |
| The same, plain build | at most 41,600 | 94,402 (misses) | `make test`, `top/plain:throughput` |
| Strobe to first job offer, 64 entries x 4 sizes | 320 | 303 to 305 | `make test`, `unit/sched` |
| Rate recovery per job, AL 1, 2, 4, 8, 16 | 7 x AL + N/16 + 30 | 25, 41, 70, 98, 154 | `make test`, `unit/ratercv` |
| Code descriptor miss | about 140 | 45 to 138 | `make test`, `unit/code` |
| Block errors, K = 36, AL2, -3.60 dB, 20,000 frames | at most 1.25% | 1.15% | `make figures` |
| Block errors, K = 80, AL4, -3.27 dB, 20,000 frames | at most 1.25% | 1.08% | `make figures` |
| Block errors, K = 164, AL8, -2.88 dB, 20,000 frames | at most 1.25% | 1.12% | `make figures` |
| Block errors, PBCH, K = 56, AL8, -7.92 dB, 4,000 frames | at most 1.25% | 0.95% | `make figures` |
| Block errors, K = 100, AL4, -2.08 dB, which no table fit used, 4,000 frames | at most 1.25% | 0.80% | `scripts/rtl_figures.py --no-pbch` |
| False alarms, eight RNTIs, noise only | at most 2 in 20,000 | 0 in 20,000 | `make figures` |
| False PBCH results, noise only | at most 2 in 20,000 | 0 in 20,000 | `make figures` |
| Noise-only decode cycles, early termination on over off, over the three points | at most 40% | 62.4% (misses): 72.7%, 70.4%, 53.8% | `make figures` |
| The same at the PBCH point and at K = 100 with AL4 | | 81.0% and 94.4% | `make figures`, `scripts/rtl_figures.py --no-pbch` |
| Block errors at the three points and PBCH, class tables, model, 4,000 frames each | at most 1.25% | 1.00%, 0.97%, 1.00%, 1.10% | `make model` |
| False alarms, class tables, model, eight RNTIs | at most 1 in 10,000 | 0 in 201,000 | `python3 -m dv.model.figures --alarms` |
| Noise-only decode cycles, class tables, model, over the three points | at most 40% | 66.1% (misses): 73.7%, 70.6%, 54.2% | `make model` |
| The same at the PBCH point and at K = 100 with AL4, which no fit used, model | | 81.4% and 95.3% | `make model` |
| L = 2 pass of the adaptive list, N = 512, every DCI K, model estimate | at most 450 | 199 to 449 | `python3 -m dv.model.adaptive_study budget` |
| L = 2 pass of the adaptive list with gate and restart, N = 512, every DCI K, engine bench | at most 450 | 408 (K = 164) | `make test`, `unit/engine_fast:al_cycles` |
| 64 escalated decodes of N = 512, model estimate | at most 41,600 | 40,574 | `python3 -m dv.model.adaptive_study budget` |
| 64 escalated decodes of N = 512, noise only, early termination off, strobe to last status record | at most 41,600 | 40,531 | `make test`, `top:al_throughput` |
| Noise-only decode cycles with the adaptive list enabled and its reset gate, model, over the three points | at most 40% | 104.5% (misses), against 66.3% with it off | `python3 -m dv.model.adaptive_study gate --frames 4000 --noise 3000` |
| False alarms with the adaptive list enabled and its reset gate, model, eight RNTIs, early termination on and off | at most 1 in 10,000 | 0 in 20,000 each, a 95% bound of 1.5 in 10,000 that does not show the target | `python3 -m dv.model.adaptive_study alarms --noise 20000` |
| Worst setup slack at WC before placement, full default build | at least 0 | +1,043.6 ps | `make synth` |
| Cells and area, full default build | | 1,537,587 cells, 210,292 um2 | `make synth` |
| Layout builds that pass every check | all | 18 of 26 (misses); `csr` passed on the release 1.1 RTL | `make pnr` |
| Worst setup slack of the passing layouts, WC | at least 0 | +49.3 ps (`rank`) | `make pnr` |
| Worst hold slack of the passing layouts, BC | at least 0 | +6.5 ps (`sched`) | `make pnr` |
| Control outputs known after reset from X, reduced netlist of release 1.2 | all six | five, WVALID X (misses) | `make gate-reset` |
| Register reset values and read-back, reduced netlist of release 1.1 | nine registers | nine, and ten read back | `make gate-regs` |
| Top-level cases on the reduced netlist of release 1.2, same outputs as the RTL run | four | none of the two replayed (misses) | `make gate-top` |
| Scheduler completion bound in simulation | 26 cycles | 1 to 24 cycles over 96 slots | `make formal-sva`, `unit/sched:fair` |
| Line coverage | 90% | 99.6% | `make coverage` |
| Branch coverage | 90% | 99.9% | `make coverage` |
| Cover points hit | all | 86 of 86 | `make coverage` |
| Mutants killed | 30, at most two waived | 38 of 44, 4 proved equivalent, 2 waived | `make mutants` |
| Soak cases passed | all | 500 of 500, and 460 of 460 | `make soak` |
| `.ci/run` on a clean clone, two cores | about 60 minutes | 2,919 s | `.ci/run` (`make ci`) |

## Known issues

Every item is a failing test, a missed target or work not yet done.

- Early termination misses its target after two attempts. With the stop tables by code
  class, noise-only decodes take 62.4% of a full decode over the three points on the RTL
  (`make figures`; 85.7% in release 1.1 with one table per level), against 40%. A table
  that is safe for the smallest payload of its class fires only late in the code, and the
  adaptive list does not help at the accuracy points (Hunedoara-SCL Decoder, Fitting a
  class table, Results on the RTL, Adaptive list).
- The adaptive list is built but disabled at reset. At the four operating points of the
  gate study, no gate that kept the block errors within 1.25% on the model took fewer
  noise-only cycles than the single L = 8 pass (104.5% against 66.3% with the reset gate).
  `make figures` has not been run with it enabled, the engine with it has not been
  synthesized (`make synth SYNTH_BUILDS=engine`), and its engine units have not been laid
  out. With the PE sharing the LLR memory came to 45,762 cells after synthesis, past
  40,000, so it is now laid out as one of its two bit slices (`llrslice`, 22,621
  cells), which has not been laid out yet (Hunedoara-SCL Architecture, Layout plan).
- At K = 36 with AL1, which is not one of the three accuracy points, the model loses
  1.43% with or without the metric stop (`make model`). The demodulator model's gain
  control now holds the noise at 6 soft-bit units, which brought K = 36 with AL16 from
  2.10% to 1.15% (Hunedoara-SCL Decoder, Fixed-point loss at low Es/N0).
- The no-early-termination and plain builds have not been synthesized, and the one-engine
  build only at `HND_NMAX` = 128. A full-size synthesis takes over two hours and about 9 GB.
- The layout misses its pass. `ratercv`, `code`, `llrslice`, `chbuf`, `sclresult` and
  `beta` have no finished layout. The register block, past 40,000 cells in release 1.2,
  now has two layout builds, `csr` (23,149 cells) and `csrmstop` with the stop-table
  file (29,755), and neither has been laid out yet. Of the two parts of the CRC
  apply stage, `crcapply` passes and `crcpayload` (28,793 cells) has not been laid
  out, for the machine's memory or time (Hunedoara-SCL Architecture, Layout runs).
- Unit inputs still need thousands of hold buffers at BC. The minimum input delay now
  follows the earliest flop's clock at each corner, but the SDC's 50 ps clock
  uncertainty also applies to hold, and a port path gets none of it back as clock
  reconvergence pessimism (Hunedoara-SCL Architecture, Layout plan).
- On the release 1.2 netlist `make gate-reset` and `make gate-top` fail. WVALID goes X
  in the second cycle after reset, because the synthesized count logic of the result
  writer's W record FIFO meets the unreset `is_desc` bit of its head in a `wlast | !wlast`
  term, which four-state simulation cannot resolve (Hunedoara-SCL Architecture,
  Gate-level runs).
- The gate-level runs simulate only the reduced build (one engine, `HND_NMAX` = 128) on
  the synthesis netlist with zero-delay cell models. The full-size engine, the two-engine
  arbitration, timing, the layout netlist, PBCH and byte strobes have not run at gate
  level (Hunedoara-SCL Architecture, Gate-level runs).
- The plain build (`FastNodes = 0`) cannot meet the slot budget, so `unit/engine:cycles`
  and `top/plain:throughput` are listed as known failures.
- Line coverage stays below its release 1.0 figure, because an elaboration-time function
  (`banks_distinct` of `hnd_ratercv`) counts as unreached lines and has no waiver. From
  release 1.2 on Verilator places no coverage point in `hnd_pkg`, whose waiver now names
  the whole file (Hunedoara-SCL Verification, Coverage).
- The full-size scheduler check decides within a third of its 300 s limit only with a
  core to itself, so `make formal` runs one proof per two cores, and the simulation
  counterpart of the completion bound covers only tables of one entry with one size
  (Formal proofs).
- MARGIN_THRESH stays 0, because many correct decodes have a margin of 0 and a threshold
  of 1 loses 4 to 7 times as many blocks. The release 1.1 RTL counted 2 DCI false alarms in
  20,000, at the limit, and the release 1.2 RTL counts none in 20,000 and the model none in
  201,000 (Hunedoara-SCL Decoder, Threshold reset values).
- An all-zero block is a valid PBCH codeword, reported with payload 0 and margin 0, which
  passes MARGIN_THRESH at reset (Hunedoara-SCL Interface, PBCH soft bits).
- The mid-slot write cycles of the live-register runs (CTRL.ET_ENABLE and MARGIN_THRESH)
  were chosen from one run, so they hit their limits only while the design's timing stays
  as it is (Hunedoara-SCL Verification, Live registers). Likewise `top:mstop_classes`
  starts two jobs on both engines in one cycle, which only the register file's cover
  point `c_both_ask` shows, only at the present timing.
