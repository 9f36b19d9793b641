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
| `sched` | table walk, validation, job merging, dispatch order, entry outcomes, status records, descriptors, rings and the slot queue |
| `candidate` | transmitted candidates, QPSK over AWGN and the 6-bit demodulator output |
| `float_scl` | floating-point CA-SCL (L = 8), the accuracy reference |
| `vectors`, `gen_vectors` | the engine and CRC vector files in `dv/tests/cases/` |
| `test_model` | self-tests |
| `figures` | accuracy, false-alarm and early-termination figures (`make model`) |
| `gen_figures` | frames, top-level cases and engine vectors of the same figures measured on the RTL (`make figures`) |

All commands run from the repository root:

```
python3 -m dv.model.gen_vectors     # rewrites dv/tests/cases/engine_*.txt and crc_*.txt
python3 -m dv.model.test_model      # or: python3 -m pytest dv/model/test_model.py
python3 -m dv.model.sched           # one small slot, records and descriptors as bytes
python3 -m dv.model.figures         # 45 minutes on 8 shared cores, see below
```

## Vector files

| File | Jobs |
|---|---|
| `engine_plain.txt` | plain build, early termination off: every aggregation level with K = 36, 47, 48, 94, 95, 100 and 164 where K <= E, noiseless, moderate SNR, noise only, duplicate and unconfigured RNTIs, N = 32 and 64, all-zero input, and three decodes where the best path fails the CRC and a worse path is found |
| `engine_et.txt` | plain build, early termination on: marks only (MSTOP_THRESH = 0xFFFF) and six jobs with a low MSTOP_THRESH where the metric stop fires |
| `engine_fast.txt` | fast-node build, early termination off and on |
| `crc_plain.txt`, `crc_et.txt` | the CRC event traces of half of the plain jobs and of every early-termination job that the metric stop does not end |

The jobs at N = 32 and 64 use payloads of 2 to 20 bits, below the table's range of 12
to 140, because no DCI size fits a 32-bit mother code. The all-zero jobs make all
sixteen candidate metrics equal at every fork once the list is full.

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
- The fast-node classes apply to the root too, so at N = 32 a code with K = 32 is one
  Rate-1 node and one with K = 31 one SPC node.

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
| `nrCRCEncode` | CRC of the candidates (24 ones prepended and stripped, RNTI as mask), the CRC24C polynomial for the column table, and the CRC check of the floating-point decoder |
| `nrPolarEncode` | polar encoding of repetition codes (N = 512) |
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

## Accuracy and early-termination figures

`figures` finds, for three (K, E) points, the Es/N0 at which the floating-point
CA-SCL reaches 1% block errors (a coarse scan of 400 frames a step, then 2,000 frames a
step at 0.25 dB, interpolated in log BLER). It then decodes 4,000 frames there with both
decoders on the same received samples, and 20,000 noise-only candidates (a third at
each point, eight random RNTIs each) with the plain build and early termination on.
Every frame keeps its normalization-sum trace, so any MARGIN_THRESH and MSTOP_THRESH can
be evaluated afterwards (`--rows`). `--fast` runs the fast-node build, and then the step
fraction is an engine cycle estimate (64 PEs per f or g stage, four cycles a fork, three
inside a Rate-1 or SPC node) rather than the fraction of bit positions. The last run
took 2,678 s for the plain build and 321 s for a 1,000-frame, 3,000-decode fast-build
run, on 8 workers of a machine shared with other jobs.

| Point | Es/N0 (dB) | Float CA-SCL | Model, plain | Model, fast (1,000 frames) |
|---|---|---|---|---|
| K = 36, AL2 (E = 216) | -3.68 | 0.98% | 1.02% | 1.00% |
| K = 80, AL4 (E = 432) | -3.06 | 0.50% | 0.55% | 0.70% |
| K = 164, AL8 (E = 864) | -2.93 | 1.30% | 1.28% | 1.50% (at -2.95 dB) |

The interpolated point of K = 80 landed where the floating-point decoder gives 0.50%
rather than 1%, and that of K = 164 where it gives 1.30%. The model stays within 0.1%
of the floating-point decoder on the same samples at all three points.

No noise-only decode gave a match in 20,000, so the 24-bit CRC alone meets the
false-alarm target. A margin threshold is costly at these SNRs, because the correct
path often wins by a few units (MARGIN_THRESH = 4 raises the block error rate to 8.0%,
3.7% and 5.6%). We therefore keep MARGIN_THRESH at 0.

The distributed CRC alone ends noise-only decodes after 91% of the bit positions on
average (82% of the estimated fast-build cycles). The metric stop in its present form,
T_job = MSTOP_THRESH x mean / 16, adds at most 0.1% to any point's block error rate
from MSTOP_THRESH = 1,712 up (1,648 in the shorter fast-build run), and there it saves
little: noise-only decodes use 88% of the positions, or 68% to 74% of the estimated
fast-build cycles for MSTOP_THRESH = 1,648 to 1,792. We propose a reset value of 1,792
(0x0700), which costs 0.05% at K = 80 and nothing at the other points. The binding
point is the AL4 code without repetition, whose correct path collects a larger metric
per unit of mean LLR than the AL2 and AL8 codes. A threshold that grows with the
decided positions (stop once normsum x 4096 > MSTOP_THRESH x mean x i after i
positions, evaluated on the plain build only) does no better (90%), and neither does
an affine form mean x (C0 + C1 x i / N) / 16 over a coarse grid (86%). The
early-termination target of 40% is therefore not reached at the accuracy SNR by a stop
on the best path's metric scaled by the mean LLR magnitude.

## RTL figures

`gen_figures` writes the inputs of `make figures` and of the sample that `make test`
runs (benches `top/figures` and `unit/engine_figures`). It reads the operating points
from `dv/tests/cases/operating_points.txt` and draws each chunk of up to 512 candidates
from its own seed. The frames go to the build folder only, never to the repository.

| File | Contents |
|---|---|
| `<chunk>.txt` | top-level case, one slot per 64 candidates (32 at AL8) on separate CCE sets of four carriers, eight random RNTIs per carrier and slot, expected results from `top_model` |
| `<chunk>_truth.txt` | one `FRAME` line per candidate: slot, entry, point, `S` with the transmitted RNTI and payload or `N` for noise only |
| `<chunk>_engine.txt` | noise-only chunks: the same candidates as engine vectors, each with early termination as after reset and again with it off |

Signal frames are built by `candidate.transmit_bits` and sent through QPSK over AWGN at
the point's Es/N0, and noise-only candidates are noise at the same Es/N0. Register reset
values, the build and every expected value are taken from the model as it stands, so a
change to the stop rule or a threshold reaches the figures without an edit here.

```
python3 -m dv.model.gen_figures --sample --out build/figures/sample     # the make test sample
python3 -m dv.model.gen_figures --chunk noise_p1_c03 --out build/x      # one chunk of make figures
```
