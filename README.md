# Hunedoara-SCL

Hunedoara-SCL is a 5G NR PDCCH blind decoder in SystemVerilog. It takes the descrambled
soft bits of up to four component carriers, builds every distinct (CCE set, payload size)
of a slot's candidate table once, decodes it with a CRC-aided successive-cancellation list
decoder (L = 8), tests every configured RNTI against that one decode, and writes a result
descriptor for each DCI found and a status record for each table entry into two rings in
system memory. The soft bits of slot n are decoded during slot n+1 while slot n+1 streams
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
  syndromes through the input interleaver, distributed-CRC marks and a metric stop.
- A 128-bit AXI4 write master for 64-byte descriptors and 16-byte status records, ring
  overflow accounting, a reliability-margin threshold and one interrupt.
- Build options of `hnd_top`: `NumEngines` (1 or 2), `FastNodes` and `EarlyTerm`.

The specification is in `doc/`: the interface (`doc/interface.rst`), the decoder algorithm
(`doc/decoder.rst`), the architecture (`doc/architecture.rst`) and the design review table
(`doc/design_review.rst`). Software sees the block through `sw/include/hnd_regs.h`.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with NumPy and
py3gpp 0.6.0, and SymbiYosys for the proofs. The test command is

```
make ci
```

which runs, in order: `make tables-check` (the generated constant tables match their
generator), `make lint` (Verilator `-Wall` and slang on the four shipped builds),
`make elab` (Yosys elaborates each build and finds no latch, combinational loop,
undriven or multiply driven net), `make model-test` (the reference model's self-tests),
`make test` (every unit and top-level testbench) and `make mutants` (the deliberate test
bugs of `dv/mutants/table.tsv`). `.ci/run` installs the Python packages and calls it.

Other targets: `make formal` (SymbiYosys proofs, see `formal/README.rst`), `make model`
(accuracy, false-alarm and early-termination figures of the model, about 45 minutes on
eight cores), `make tables` (regenerates `rtl/hnd_tables.sv` from py3gpp's tables).

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, `hnd_top.f` lists it in compile order, lint waivers in `rtl/lint/` |
| `dv/unit/` | unit testbenches (ingest, csr, sched, code, ratercv, engine, pmsort, crc, result) |
| `dv/top/` | top-level testbench of the default build, `dv/top/plain/` of the plain-decoder build |
| `dv/model/` | the Python reference model and the vector generators |
| `dv/tests/cases/` | vector and case files written by the generators |
| `formal/` | SymbiYosys harnesses |
| `syn/` | the elaboration check |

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
clock cycles at the one 333 MHz clock. No figure here comes from synthesis or layout,
because neither has been run yet.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| One engine decode, N = 512, any DCI K, early termination off, default build | at most 800 | 326 to 790 (worst at K = 164) | `make test`, `unit/engine_fast` run `cycles` |
| One engine decode, N = 128 and 256, default build | | 168 to 357 and 244 to 566 | `make test`, `unit/engine_fast` run `cycles` |
| One engine decode, N = 512, plain build (`FastNodes = 0`) | | 2,729 to 3,184 | `make test`, `unit/engine` run `cycles` |
| 64 decodes of N = 512, early termination off, strobe to last status record, default build | at most 41,600 | 18,074 | `make test`, `top` case `throughput` |
| The same with the plain build | | 95,362 (misses the target) | `make test`, `top/plain` case `throughput` |
| Strobe to first job offer, 64 entries x 4 sizes | 320 | 303 | `make test`, `unit/sched` |
| Rate recovery per job, AL 1, 2, 4, 8, 16 | 7 x AL + N/16 + 30 | 25, 41, 70, 98, 154 | `make test`, `unit/ratercv` |
| Code descriptor miss | about 140 | 45 to 138 | `make test`, `unit/code` |
| Mutants killed | 30, at most two waived | 28 of 30 killed, 2 waived as equivalent | `make mutants` |

The accuracy, false-alarm and early-termination figures come from the reference model,
which is bit-exact with the engine on every committed engine vector, and not from an
RTL run (`make model`, 4,000 frames a point, 20,000 noise-only decodes with eight RNTIs):

| Point | Es/N0 | Floating-point CA-SCL | Model, plain build | Model, fast build (1,000 frames) |
|---|---|---|---|---|
| K = 36, AL2 | -3.68 dB | 0.98% | 1.02% | 1.00% |
| K = 80, AL4 | -3.06 dB | 0.50% | 0.55% | 0.70% |
| K = 164, AL8 | -2.93 dB | 1.30% | 1.28% | 1.50% (at -2.95 dB) |

No noise-only decode gave a match (target: at most 1 in 10,000), so MARGIN_THRESH resets
to 0. With MSTOP_THRESH at its reset value of 1,792, noise-only decodes still run through
about 88% of their bit positions on the plain model, and an estimated 68% to 74% of the
fast build's cycles, against a target of 40%.

The proofs (`make formal`, details in `formal/README.rst`): the sorter (best 4 of 8
under the tie rule) is proved by k-induction, soft-bit store ownership and path-pointer
validity are proved unbounded with abc pdr, and the scheduler's job conservation,
status order, record count and completion bound hold in bounded model checks to depth
20 at full size and 26 to 29 at reduced table sizes.

## Known issues

Every item is a failing test, a missed target or a feature not yet built.

- Early termination misses its target: noise-only decodes use about 88% of their bit
  positions on the model (estimated 68% to 74% of fast-build cycles) against 40%,
  because no metric stop of the specified form keeps the accuracy at the same time
  (`make model`). No RTL run measures early-termination cycles yet.
- The accuracy and false-alarm targets are shown on the model only. The engine matches
  the model bit for bit on the committed vectors, but no 4,000-frame RTL run exists.
- The plain build (`FastNodes = 0`) takes up to 3,184 cycles a decode and 95,362 cycles
  for 64 decodes of N = 512, so it cannot meet the slot budget. It ships for the build
  option, and its figures are reported as measured.
- `make synth`, `make pnr` and the gate-level run from X are not built. No timing figure
  exists, and two fast-build paths are known to be deep: the placement that ends a node
  goes into the partial-sum and pointer update in the same cycle, and the ranking of a
  node's 32 positions does 32 compares and a 31-input count in one cycle.
- The coverage target (90% of lines and branches with the test plan's cover points) is
  not built.
- The scheduler proofs are bounded (depth 20 at full size), so a whole slot of a full
  table is not covered by a proof. An unbounded attempt did not finish in eight minutes.
- No top-level case loses a descriptor at a full descriptor ring (`lost_desc`), because
  which job loses it depends on engine timing. Framing errors reach the top level only
  through the packet that straddles a strobe.
- The one-engine and no-early-termination builds are linted and elaborated, but have no
  top-level test. The engine's `EarlyTerm = 0` build has no unit run either.
- The descriptor's et_enabled bit reports CTRL.ET_ENABLE when the result writer builds
  the descriptor, not the value the decode ran with.
- CI takes about half an hour, longer than the ten minutes aimed at for lint, test and
  elaboration alone.
