# Reference model

The model is the transaction-level reference for Hunedoara-SCL. It is written from the
decoder specification (Hunedoara-SCL Decoder) and the interface specification
(Hunedoara-SCL Interface), and it gives the expected decisions, metrics, payloads,
matches, margins, CRC events, status records and descriptors that the testbenches
compare against. It needs Python 3.11 with numpy and py3gpp 0.6.0.

| Module | Contents |
|---|---|
| `tables` | reliability sequence, input interleaver, sub-block pattern and CRC24C columns, all read from py3gpp at run time |
| `code` | mother code length, rate-matching mode, frozen set and rate recovery |
| `decoder` | the list decoder of both builds, CRC state, early termination, final check and the engine's CRC events |
| `sched` | table walk, validation, job merging, CCE and job energies and the pre-screen, dispatch order, entry outcomes, status records, descriptors, rings and the slot queue |
| `candidate` | transmitted DCI and PBCH candidates, QPSK over AWGN and the 6-bit demodulator output |
| `float_scl` | floating-point CA-SCL (L = 8), the accuracy reference |
| `vectors`, `gen_vectors` | the engine and CRC vector files in `dv/tests/cases/` |
| `gen_operating_points` | the Es/N0 of 1% block errors of the floating-point decoder at the three accuracy points (`dv/tests/cases/operating_points.txt`), at the PBCH point (`operating_points_pbch.txt`) and at K = 36 for AL1, AL4, AL8 and AL16 (`operating_points_levels.txt`) |
| `cycles` | fast-build engine cycles of a decode from the decoder's node account, and its check against the engine bench |
| `crc_queue` | the most events that the queue of `hnd_crc` can hold, for every K, against a controller at its fastest (Hunedoara-SCL Architecture, Decoding engine) |
| `test_model` | self-tests |
| `figures` | accuracy, false-alarm and early-termination figures (`make model`) |
| `et_study` | curves of the early-termination rule families and the fit of the per-level metric-stop tables (`make et-study`) |
| `fixed_point_study` | block errors of the fixed-point chain with one stage at a time made ideal, and of cheaper changes to it, against the floating-point decoder on the check frames (Hunedoara-SCL Decoder, Fixed-point loss at low Es/N0) |
| `gen_figures` | frames, top-level cases and engine vectors of the same figures measured on the RTL (`make figures`) |
| `adaptive` | the two-pass decode of the adaptive list (a first pass with L = 2, the escalation gate and a second pass with L = 8), with the gates as plain functions |
| `adaptive_study` | the cycle budget of an L = 2 pass on the real frozen sets, the CRC queue fill at L = 2, the gate curves and the false alarms at the reset gate (Hunedoara-SCL Decoder, Adaptive list) |
| `screen_study` | reset thresholds of the CCE-energy pre-screen from the exact distribution of a candidate's energy, their screen rates and the check on counted candidates (`make screen-study`, Hunedoara-SCL Decoder, CCE-energy pre-screen) |

All commands run from the repository root:

```
python3 -m dv.model.gen_vectors     # rewrites dv/tests/cases/engine_*.txt and crc_*.txt
python3 -m dv.model.gen_top_cases   # rewrites dv/tests/cases/top_*.txt
python3 -m dv.model.gen_top_cases --build no_fast --out dv/tests/cases/plain
python3 -m dv.model.gen_top_cases --build no_al --out dv/tests/cases/no_al
python3 -m dv.model.gen_top_cases --build reduced --out dv/tests/cases/reduced   # N_MAX = 128, make gate-top
python3 -m dv.model.gen_top_cases --soak 1-100 --out build/soak/cases/default   # soak cases, make soak
python3 -m dv.model.gen_operating_points   # rewrites dv/tests/cases/operating_points.txt
python3 -m dv.model.gen_operating_points --pbch   # rewrites dv/tests/cases/operating_points_pbch.txt
python3 -m dv.model.gen_operating_points --levels --search-frames 3000 --final-frames 10000
                                    # rewrites dv/tests/cases/operating_points_levels.txt
python3 -m dv.model.test_model      # or: python3 -m pytest dv/model/test_model.py
python3 -m dv.model.sched           # one small slot, records and descriptors as bytes
python3 -m dv.model.crc_queue       # worst fill of the CRC unit's event queue, every K, 30 s
python3 -m dv.model.figures         # 45 minutes on 8 shared cores, see below
python3 -m dv.model.et_study        # stop-rule curves on the tuning frames, see below
python3 -m dv.model.fixed_point_study   # stage losses at K = 36, AL16, AL1 and AL2, 20 minutes on 2 workers
python3 -m dv.model.adaptive_study budget   # L = 2 and L = 8 pass cycles for every DCI K at N = 512
python3 -m dv.model.adaptive_study gate --frames 4000 --noise 3000 --workers 3 --save build/gate_rows.pkl
                                    # escalation gates on the tuning frames, 20 minutes on 3 workers
python3 -m dv.model.adaptive_study gate --rows build/gate_rows.pkl --summary   # every gate against the reset values
python3 -m dv.model.adaptive_study alarms --noise 20000 --workers 3 --save build/alarm_rows.pkl
                                    # false alarms at the reset gate, list on and off, noise seeds 900 to 903
python3 -m dv.model.screen_study    # pre-screen thresholds and the counted check, see below
```

## Vector files

| File | Jobs |
|---|---|
| `engine_plain.txt` | plain build, early termination off: every aggregation level with K = 36, 47, 48, 94, 95, 100 and 164 where K <= E, noiseless, moderate SNR, noise only, duplicate and unconfigured RNTIs, N = 32 and 64, all-zero input, and three decodes where the best path fails the CRC and a worse path is found |
| `engine_et.txt` | plain build, early termination on: marks only (every metric-stop entry at 0xFFF), ten jobs with flat, rising and falling tables, and eight with the reset table, on noise and at the accuracy points |
| `engine_fast.txt` | fast-node build, early termination off and on |
| `crc_plain.txt`, `crc_et.txt` | the CRC event traces of half of the plain jobs and of every early-termination job that the metric stop does not end |
| `engine_pbch.txt` | plain build, PBCH jobs (K = 56, E = 864) with early termination off, on with the stop off, and on with the reset table: noiseless PBCHs named by PBCH entries alone and by both kinds, 32-bit DCIs under both kinds and under DCI alone, noisy PBCHs from -7.8 to -5 dB, noise only, all-zero input, and the DCI flag with no valid RNTI |
| `engine_pbch_fast.txt` | the same jobs for the fast-node build, from another seed |
| `crc_pbch.txt` | the CRC event traces of every PBCH job that the metric stop does not end |
| `engine_directed.txt` | both builds: metric stops in the last sixteenth of shortened codes (AL1 K = 60, AL2 K = 120), each with the largest step-15 entry that the final normalization sum passes (in the fast build a stop on the last normalization) and with the next entry up, which decodes to the end, and an N = 128 code with every information bit in the upper half (K = 36 and 60), noiseless, noisy and noise only |
| `engine_table_copy.txt` | both builds: pairs of jobs of other levels and classes, the second loaded while the first decodes, with the boundaries in order and out of order |
| `engine_no_et.txt` | fast-node build without early termination (written by `gen_vectors_no_et.py`): every job asks for early termination, most with a metric stop that would fire at once, and expects the full decode |
| `engine_adaptive.txt` | fast-node build, adaptive list on and off (written by `gen_vectors_adaptive.py`): first passes that stand with every node kind, all candidate metrics tied, metric stops in the first pass, escalations, margin thresholds and gate entries on either side of their limits, and a mean channel magnitude of 0 |
| `engine_adaptive_no_et.txt`, `engine_adaptive_no_al.txt` | the jobs of `engine_adaptive.txt` as the builds without early termination and without the adaptive list decode them |
| `engine_share_pairs.txt` | fast-node build, adaptive list on (written by `gen_vectors_adaptive.py`): pair codes of N = 64 to 512 (K from 25 to 164), a REP node over the first 8 or 32 positions, frozen bits up to N/2 and the most reliable positions of the upper half, noiseless, noisy and noise only, with the first pass standing (gate entry 0) and the noise-only jobs once more with the gate open |

The jobs at N = 32 and 64 use payloads of 2 to 20 bits, below the table's range of 12
to 140, because no DCI size fits a 32-bit mother code. The all-zero jobs make all
sixteen candidate metrics equal at every fork once the list is full.

The directed jobs reach two walks of the fast build that the other files miss. In a
shortened code of AL1 with K of 48 or more, or of AL2 with K of 95 or more, the last node
is a Rate-0 node over the shortened tail and the only node in the last sixteenth, so a
stop set by its deferred pass arrives after the controller has reached its end state. The
upper-half code freezes the lower 64 bits, so its first node is a Rate-0 node of 64 bits
that a single borrowed read leaves, and the controller asks for the second node one cycle
before the node sequencer has it. No code of the specification freezes the whole lower
half of N = 128 (checked for every K from 1 to 164 and E up to 1728), so the top level
never meets that case, but the engine takes any mask.

The pair codes exercise the PEs that the two paths of a list of 2 share. The REP node
forks first, the frozen bits up to N/2 add only Rate-0 nodes, and the upper half follows
the g at the root, so every stage from the root down is read and written four words a
path. The run `share_pairs` of the fast-node engine bench fails unless it saw shared
reads at the root, forwarded reads of both kinds and shared node words.

A job's DCI and PBCH flags follow the last token of its JOB line as `<dci> <pbch>` (engine
files after the fast-node bit, CRC files after the early-termination bit). They are written
only for jobs other than a plain DCI job, so a JOB line without them means DCI flag 1 and
PBCH flag 0, and the older files keep their form. A PBCH match is written as MATCH with
hypothesis index 8 and RNTI 0000, and in a CRC file a job with the PBCH flag has a line
`PBCH <hit> <path> <metric> <margin> <payload>` after FINAL (all 0 without a hit).

Fields that the specification leaves undefined are written as 0: the metric of an
inactive slot in LIST and ENDEVT, and the parent and bits of an inactive slot in FORK.
FAILED shows the marks of active slots only.

## Conventions of the model

- The margin is clamped at 0. It is negative when a path with a lower metric than the
  winner exists but fails the CRC, and the 12-bit field is unsigned.
- With early termination on, the all-failed test runs after every CRC event (fork or
  bits), so a fork that drops the last unmarked path ends the decode even when it
  applies a payload bit or no bit. The LIST of an early job is the list after that
  event, or after the normalization that fired the metric stop.
- All-zero soft bits are a valid PBCH codeword, because the PBCH CRC has no leading ones.
  A PBCH job over zeros therefore matches with payload 0 and margin 0, every path tied.
  The `zero` jobs of the PBCH vector files and `test_pbch_shared_job` hold this.
- The fast-node classes apply to the root too, so at N = 32 a code with K = 32 is one
  Rate-1 node and one with K = 31 one SPC node.
- A write of CTRL (ET_ENABLE or AL_ENABLE) or MARGIN_THRESH while a slot is pending gives
  every job of that slot two results, one with the old and one with the new value. A job
  latches all three when its engine takes it. The testbench demands the result that the
  live-register rule of the interface specification gives, from the cycles of the strobe,
  the write and the job's descriptors and records at the ports, and accepts either where
  the rule allows both. Only one such write per slot is modelled.
- `top_model` runs each job through `adaptive.decode_job` with the gate of
  `adaptive.gate_rule` and the GATE_THRESH entry of the job's own table, and takes the
  reset values of AL_ENABLE and the entries from `adaptive`. The gate entries are static
  configuration like the stop tables. A plain build leaves the adaptive list out.
- The metric-stop tables and class boundaries are static. `top_model` accepts a write of
  them only while the block is disabled and no slot is left unchecked, and answers any
  other with PSLVERR and no change. Each slot takes the tables and boundaries as they are
  at its strobe, which for a case are the ones written before the block was enabled. A
  case relies on an accepted write only after `WAITIDLE`, which reads STATUS until
  CFG_IDLE is set, or right after a reset.
- Descriptors that meet a full ring are known exactly when at most one job of the slot
  has descriptors, since a job's descriptors are taken in RNTI index order and the ring
  stays full to the end of the slot. Otherwise only their number is known.
- The pre-screen follows SCREEN_ENABLE (CTRL bit 3) as it is at each strobe, so a CTRL
  write never reaches a slot already struck. Its thresholds (`SCREEN_THRESH`) are static
  configuration under the same write rule as the stop tables. A screened job gets a
  `JobResult` with `screened` set, has no descriptor and counts in CNT_SCREENED, the tenth
  value of a slot's counters, and not in CNT_JOBS. In a cut slot each screened job may
  have retired as screened or been dropped, like any other job, and CNT_SCREENED is given
  as -1 (from the records seen). The reset thresholds are written down once, as
  `SCREEN_THRESH_RESET` in `sched`, and `test_screen_reset_copies` checks hnd_pkg against
  them.

## Demodulator model

Candidates are QPSK symbols of unit energy over AWGN at a given Es/N0. The soft bit of
each real component y is round(clip(8 x sqrt(2) x y, -31, 31)), so a noiseless bit gives
+8 or -8 whatever the SNR and noise keeps its natural spread up to the clip. The
floating-point reference gets the exact LLR 2 sqrt(2) y / N0 instead.

## Use of py3gpp

| Function | Use |
|---|---|
| `helper.frozen_pos_table` | reliability sequence |
| `helper.polar_precode_interleave` | input interleaver (the 164-entry pattern, truncated for K by the model and checked against py3gpp's own truncation) |
| `nrRateMatchPolar.subblock_interleaving` | sub-block pattern, from `subblock_interleaving(np.arange(32))` |
| `nrCRCEncode` | CRC of the candidates (24 ones prepended and stripped, RNTI as mask, or for a PBCH over the payload alone), the CRC24C polynomial for the column table, and the CRC check of the floating-point decoder |
| `nrCRCDecode` | cross-check of the model's zero-start syndrome on PBCH blocks in the self-tests |
| `nrPolarEncode` | polar encoding of repetition codes (N = 512), the PBCH code among them |
| `nrRateMatchPolar` | rate matching of repetition codes |
| `nrRateRecoverPolar` | rate recovery of repetition codes in the floating-point decoder, with `discardRepetition=False` |
| `nrPolarDecode`, `helper.generate_5g_ranking` | cross-checks in the self-tests at N = 512 |

Several functions cover only part of what we need, and the model fills the gaps.

- `nrPolarEncode` always uses N = 2^nmax and a frozen set without the pre-frozen
  positions of puncturing and shortening. It is used only for repetition at N = 512,
  where both agree. All other codes are encoded by the model with the same transform
  and the frozen set of the decoder specification.
- `nrRateMatchPolar` and `nrRateRecoverPolar` implement repetition only. Puncturing and
  shortening are done by the model. `nrRateRecoverPolar` discards the repeated LLRs
  unless told not to.
- `nrPolarDecode` is a plain SC decoder at N = 2^nmax, not CA-SCL, so it serves only as
  a cross-check of repetition codes. The accuracy reference is `float_scl`, a separate
  LLR-based CA-SCL decoder with L = 8, min-sum f, the metric update of |LLR| per
  decision against the hard decision, and the CRC check of the best path that passes
  with the transmitted RNTI.
- The comment in `nrCRCEncode` says the CRC is appended LSB first. It is appended MSB
  first, and the mask lands on the last 16 CRC bits, which the candidate builder checks
  for every candidate.

## Operating points

`gen_operating_points` finds, for the three accuracy points, the Es/N0 at which the
floating-point CA-SCL reaches 1% block errors. It decodes 5,000 frames at three Es/N0
0.2 dB apart, fits log BLER against Es/N0 weighted by the error counts, and decodes
20,000 fresh frames at the fitted value. When the 95% Wilson interval of that run
misses 1%, it refits with that run included and decodes 20,000 frames once more. The
result is `dv/tests/cases/operating_points.txt`, which `figures` and the RTL runs
read. The last run took 3,610 s on 2 to 3 workers of a shared machine.

| Point | Es/N0 (dB) | Float CA-SCL | 95% interval |
|---|---|---|---|
| K = 36, AL2 (E = 216) | -3.60 | 0.91% of 20,000 | 0.78% to 1.05% |
| K = 80, AL4 (E = 432) | -3.27 | 1.01% of 20,000 | 0.89% to 1.16% |
| K = 164, AL8 (E = 864) | -2.88 | 0.90% of 20,000 | 0.78% to 1.04% |
| PBCH, K = 56, AL8 (E = 864) | -7.92 | 1.14% of 20,000 | 1.00% to 1.29% |

The PBCH point (`--pbch`) was found the same way from -7.8 dB, in 3,259 s on 2 workers.
Its search runs gave 1.34%, 0.62% and 0.38% at -8.0, -7.8 and -7.6 dB, and the fitted
point landed above 1% inside its interval, so no refinement was run.

The level points (`--levels`) hold the smallest DCI payload, K = 36, at the four levels
that have no accuracy point, where we fit the metric-stop tables. They were searched with
fewer frames, 3,000 at each of three Es/N0 and 10,000 in each final run, from seeds of
their own (96,000 frames in all, 1,488 s on 2 workers). The final runs of AL4 and AL8
missed 1% with their intervals (1.20% at -6.90 dB and 1.22% at -9.87 dB) and were
refined once.

| Point | Es/N0 (dB) | Float CA-SCL | 95% interval |
|---|---|---|---|
| K = 36, AL1 (E = 108) | -0.32 | 1.06% of 10,000 | 0.88% to 1.28% |
| K = 36, AL4 (E = 432) | -6.85 | 0.92% of 10,000 | 0.75% to 1.13% |
| K = 36, AL8 (E = 864) | -9.81 | 0.99% of 10,000 | 0.81% to 1.20% |
| K = 36, AL16 (E = 1728) | -12.86 | 1.06% of 10,000 | 0.88% to 1.28% |

## Engine cycles

The early-termination figure is a share of engine cycles, so the model keeps a node
account of each decode (f and g words, Rate-0, REP, Rate-1 and SPC nodes, forks inside
a node) up to every normalization. `cycles` turns the account into fast-build cycles
with per-item weights fitted to the cycles that the engine bench prints. The bench
run is

```
build/test/unit-engine_fast/sim +seed=14 +vectors=dv/tests/cases/engine_fast.txt +serial \
    +grid=dv/tests/cases/code_masks.txt +k_step=8 +print_cycles > cycles.log
python3 -m dv.model.cycles cycles.log          # --fit prints new weights
```

On the 78 full decodes of the DCI grid the account is within 2.4% of the engine's
count (0.9% on average). The metric-stopped decodes of the vector file are short,
and there the account is off by up to 5 cycles.

## Accuracy and early-termination figures

`figures` reads the operating points, decodes frames there with the fast-build model
and early termination on (the distributed-CRC stop only, so every normalization is
recorded), and noise-only candidates with eight random RNTIs each. Any set of
metric-stop tables can then be evaluated from the recorded normalization sums, steps
and node accounts without decoding again (`--rows`). A few frames of every point are
decoded again with the stop on, and their stop must fall on the normalization that the
evaluation gives. Three frame sets never share a seed: `--set tune` (signal seeds 300
to 302, noise 400 to 402), `--set check` (from 500 and 600) and `--set report` (77 to 79
and 91 to 93, the default of `make model`). `--tune` fits the table of each point's
aggregation level on the frames it is given, as the decoder specification describes,
`--tables` evaluates the tables that an earlier run wrote into its JSON output instead
of the reset tables, and `--paired` also runs the floating-point decoder on every frame.

The PBCH point comes after the three DCI points (seeds 303 and 403 in the tuning set, 80
and 94 in the report set). Its jobs carry the PBCH flag alone, its noise-only decodes are
as many as one DCI point's, and it takes no part in tuning the tables or in the mean cycle
share, which are DCI figures. `--no-pbch` leaves it out. The level points follow it
(`--extra-points`, by default `operating_points_levels.txt`, seeds 81 to 84 and 95 to 98
in the report set). Each takes as many noise-only decodes as one DCI point, and they are
left out of tuning and of the mean cycle share, which the run prints once more with
them included. So the first four points keep the frames they had without them.

`et_study` (`make et-study`) decodes the tuning set, draws the curve of noise-only cycles
against held-out block errors for every rule family of the decoder specification
(Threshold reset values, Choice of the rule) and fits the (level, class) tables at the
smallest K of each class (Fitting a class table). Besides the normalization sums, the
decoder records at every normalization the best path's frozen penalty and frozen
magnitude, the lowest metric among unmarked paths and their number.

`--adaptive` decodes the same frames and noise-only candidates with the adaptive list on
(`adaptive.decode_job`, first pass L = 2, the gate at its reset entries, MARGIN_THRESH 0
unless `--margin-thresh` is given) and the reset stop tables, so no table can be evaluated
afterwards. For each point it prints the block errors, the false alarms, how many frames
and noise-only decodes escalated, the mean cycles of each pass, and the noise-only cycles
with the list on and off as a share of a full L = 8 decode with early termination off.
A noise-only decode that stops after its first pass is decoded once more with L = 8 for
the list-off share. The rows go to `build/model/figures_adaptive_report.pkl` after every
point, and `--rows` prints the report again from them. `make model MODEL_ARGS="--adaptive"`
runs it.

The soft bits come from the demodulator model with its gain control (`figures_amplitude`
in `candidate.py`), which holds the noise at a standard deviation of 6 soft-bit units at
every point. The figures of `make model` at the reset configuration, with their run, are
given once in Hunedoara-SCL Decoder (Metric-stop tables, Results).

## RTL figures

`gen_figures` writes the inputs of `make figures` and of the sample that `make test`
runs (benches `top/figures` and `unit/engine_figures`). It reads the operating points
from `dv/tests/cases/operating_points.txt` and the PBCH point from
`operating_points_pbch.txt`, and draws each chunk of up to 512 candidates from its own
seed. The frames go to the build folder only, never to the repository.

The three DCI points run the frames that their line names and share 20,000 noise-only
decodes. The PBCH point, placed after them, runs 4,000 frames and 20,000 noise-only
decodes of its own, with PBCH entries at AL8 (32 a slot), so its false-alarm figure is
judged on its own against 2 in 20,000. The sample of `make test` holds 100 frames of every
point, the PBCH point included, and 500 noise-only decodes shared by the four.

| File | Contents |
|---|---|
| `<chunk>.txt` | top-level case, one slot per 64 candidates (32 at AL8) on separate CCE sets of four carriers, eight random RNTIs per carrier and slot, expected results from `top_model` |
| `<chunk>_truth.txt` | one `FRAME` line per candidate: slot, entry, point, `S` with the transmitted RNTI and payload, `P` with RNTI 0 and the PBCH payload, or `N` for noise only, then 1 where the model screens the candidate and 0 otherwise |
| `<chunk>_engine.txt` | noise-only chunks: the same candidates as engine vectors, each with early termination as after reset and again with it off |
| `<chunk>_engine_al.txt` | with `--adaptive` only, every chunk: the same candidates as engine vectors with the adaptive list on and the other settings as after reset |

The case sets CTRL.SCREEN_ENABLE, as after reset, unless `--screen off` is given, and it
compares CNT_SCREENED in both settings. The screen verdicts of the frame list come from the
status records of `top_model`. `rtl_figures` runs the engine vectors of a noise-only chunk
with `+print_cycles` and pairs noise-only candidate i of the frame list with engine jobs 2i
(early termination on) and 2i + 1 (off), which `screen_cycles` sums per point.

With `--adaptive` the case sets CTRL.AL_ENABLE and reads back the reset gate entries, so
every job runs the two passes of `adaptive.decode_job`. The generator then keeps the
decodes of a chunk and runs each distinct one once, since the top-level model, the
list-off vectors and the list-on vectors share most of them (the second pass is the
list-off decode with early termination).

Signal frames are built by `candidate.transmit_bits` and sent through QPSK over AWGN at
the point's Es/N0, and noise-only candidates are noise at the same Es/N0. Register reset
values, the build and every expected value are taken from the model as it stands, so a
change to the stop rule or a threshold reaches the figures without an edit here.

```
python3 -m dv.model.gen_figures --sample --out build/figures/sample     # the make test sample
python3 -m dv.model.gen_figures --chunk noise_p1_c03 --out build/x      # one chunk of make figures
python3 -m dv.model.gen_figures --chunk noise_p1_c03 --adaptive --out build/x   # the same with the list on
python3 -m dv.model.gen_figures --chunk noise_p1_c03 --screen off --out build/x  # the same with the screen off
```
