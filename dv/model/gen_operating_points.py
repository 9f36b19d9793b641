"""Finds the Es/N0 of 1% block errors of the floating-point CA-SCL at the accuracy points."""
import argparse
import multiprocessing
import pathlib
import re
import time

import numpy as np

from . import float_scl
from .candidate import PBCH_A, PBCH_K, exact_llr, pbch_transmit_bits, qpsk_channel, random_payload, transmit_bits
from .code import build_code

ROOT = pathlib.Path(__file__).resolve().parents[2]
OUT = ROOT / "dv" / "tests" / "cases" / "operating_points.txt"
OUT_PBCH = ROOT / "dv" / "tests" / "cases" / "operating_points_pbch.txt"
OUT_LEVELS = ROOT / "dv" / "tests" / "cases" / "operating_points_levels.txt"
OUT_CLASSES = ROOT / "dv" / "tests" / "cases" / "operating_points_classes.txt"
COMMAND = "python3 -m dv.model.gen_operating_points"

# K, AL and a starting Es/N0 (dB) near the 1% point
POINTS = ((36, 2, -3.68), (80, 4, -3.25), (164, 8, -2.88))
PBCH_POINTS = ((PBCH_K, 8, -7.8),)
# Smallest DCI payload at the levels without an accuracy point, where the metric-stop tables are fitted
LEVEL_POINTS = ((36, 1, -0.35), (36, 4, -7.05), (36, 8, -9.95), (36, 16, -12.9))
# Smallest K of the candidate code classes, where the stop tables by class are fitted. The starting
# Es/N0 comes from Eb/N0 = 0.717 + 1.648 K/E + 0.028 log2 K dB, fitted to the points above.
CLASS_POINTS = ((56, 4, -4.77), (80, 8, -6.28), (120, 8, -4.42), (120, 4, -1.19), (164, 4, 0.35), (100, 4, -2.06),
                (56, 2, -1.55), (80, 2, 0.20), (120, 2, 2.28), (164, 2, 3.99), (56, 16, -10.95), (80, 16, -9.36),
                (120, 16, -7.55), (164, 16, -6.14), (56, 1, 1.89), (80, 1, 3.82))
TX_RNTI = 0x4E21
TARGET = 0.01
SEARCH_STEP = 0.2
SEARCH_FRAMES = 5000
FINAL_FRAMES = 20000
CHUNK = 250
WORKERS = 3
Z95 = 1.959964


def _chunk(args):
    k, e, esn0, frames, seed, pbch = args
    rng = np.random.default_rng(seed)
    code = build_code(k, e)
    errors = 0
    for _ in range(frames):
        if pbch:
            payload = random_payload(PBCH_A, rng)
            received = qpsk_channel(pbch_transmit_bits(payload), esn0, rng)
        else:
            payload = random_payload(k - 24, rng)
            received = qpsk_channel(transmit_bits(payload, TX_RNTI, k, e), esn0, rng)
        out = float_scl.decode(code, exact_llr(received, esn0), None if pbch else TX_RNTI)
        errors += out is None or not np.array_equal(out, payload)
    return errors


def run_batch(pool, requests, pbch=False):
    """requests: (k, al, esn0, frames, seed) tuples. Returns the error count of each."""
    tasks, owner = [], []
    for index, (k, al, esn0, frames, seed) in enumerate(requests):
        for start in range(0, frames, CHUNK):
            tasks.append((k, 108 * al, esn0, min(CHUNK, frames - start), seed * 1000003 + start, pbch))
            owner.append(index)
    counts = [0] * len(requests)
    for index, errors in zip(owner, pool.map(_chunk, tasks)):
        counts[index] += errors
    return counts


def wilson(errors, frames):
    p = errors / frames
    scale = 1.0 + Z95 * Z95 / frames
    centre = (p + Z95 * Z95 / (2 * frames)) / scale
    half = Z95 * np.sqrt(p * (1 - p) / frames + Z95 * Z95 / (4 * frames * frames)) / scale
    return centre - half, centre + half


def fit_target(samples):
    """Weighted fit of log10(BLER) against Es/N0 over (esn0, errors, frames), solved for 1%."""
    used = [(s, e, f) for s, e, f in samples if e > 0]
    x = np.array([s for s, _, _ in used])
    y = np.log10([e / f for _, e, f in used])
    w = np.array([e for _, e, _ in used], dtype=np.float64)
    slope, offset = np.polyfit(x, y, 1, w=np.sqrt(w))
    return (np.log10(TARGET) - offset) / slope


def _name(k, al, levels):
    return f"K = {k}, AL{al}" if levels else f"K = {k}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(OUT))
    parser.add_argument("--workers", type=int, default=WORKERS)
    parser.add_argument("--search-log", help="take the search runs from the output of an earlier run")
    parser.add_argument("--pbch", action="store_true", help="the PBCH point (K = 56, E = 864) instead")
    parser.add_argument("--levels", action="store_true", help="K = 36 at AL1, AL4, AL8 and AL16 instead")
    parser.add_argument("--classes", action="store_true", help="the smallest K of the candidate code classes instead")
    parser.add_argument("--only", nargs="*", help="K,AL pairs of --classes to run, each keeping its own seeds")
    parser.add_argument("--search-frames", type=int, default=SEARCH_FRAMES)
    parser.add_argument("--final-frames", type=int, default=FINAL_FRAMES)
    args = parser.parse_args()
    begin = time.time()
    points = PBCH_POINTS if args.pbch else LEVEL_POINTS if args.levels else CLASS_POINTS if args.classes else POINTS
    out = args.out
    if args.out == str(OUT):
        out = OUT_PBCH if args.pbch else OUT_LEVELS if args.levels else OUT_CLASSES if args.classes else OUT
    # PBCH, level and class seeds sit apart from the DCI ones so that no frame is shared
    seed_base = 50000 if args.pbch else 70000 if args.levels else 90000 if args.classes else 0
    slot = {(k, al): index for index, (k, al, _) in enumerate(points)}
    if args.only:
        wanted = [tuple(int(v) for v in pair.split(",")) for pair in args.only]
        points = tuple(p for p in points if (p[0], p[1]) in wanted)

    with multiprocessing.Pool(args.workers) as pool:
        samples = {(k, al): [] for k, al, _ in points}
        requests = []
        for k, al, start in points:
            for step in (-1, 0, 1):
                requests.append((k, al, round(start + step * SEARCH_STEP, 2), args.search_frames,
                                 seed_base + 5000 + 10 * slot[k, al] + step + 1))
        if args.search_log:
            found = re.findall(r"K = (\d+)(?:, AL(\d+))?: ([-+.\d]+) dB, (\d+) errors in (\d+) frames",
                               pathlib.Path(args.search_log).read_text())
            results = {(int(k), int(al) if al else None, float(s)): int(e) for k, al, s, e, _ in found}
            counts = [results.get((k, al, esn0), results.get((k, None, esn0))) for k, al, esn0, _, _ in requests]
        else:
            counts = run_batch(pool, requests, args.pbch)
        for (k, al, esn0, frames, _), errors in zip(requests, counts):
            samples[k, al].append((esn0, errors, frames))
            print(f"{_name(k, al, args.levels or args.classes)}: {esn0:+.2f} dB, {errors} errors in {frames} frames", flush=True)

        # Final runs on fresh seeds, one refinement when the interval misses 1%
        final = {}
        pending = [(k, al, round(fit_target(samples[k, al]), 2)) for k, al, _ in points]
        for attempt in range(2):
            requests = [(k, al, esn0, args.final_frames,
                         seed_base + 6000 + 10 * attempt + (slot[k, al] if args.classes else index))
                        for index, (k, al, esn0) in enumerate(pending)]
            retry = []
            for (k, al, esn0, frames, _), errors in zip(requests, run_batch(pool, requests, args.pbch)):
                samples[k, al].append((esn0, errors, frames))
                low, high = wilson(errors, frames)
                final[k, al] = (al, esn0, errors, frames, low, high)
                print(f"{_name(k, al, args.levels or args.classes)}: final {esn0:+.2f} dB, {errors} errors in {frames} frames, "
                      f"95% interval {low:.4f} to {high:.4f}", flush=True)
                if not low <= TARGET <= high:
                    retry.append((k, al, round(fit_target(samples[k, al]), 2)))
            if not retry:
                break
            pending = retry

    options = " --pbch" if args.pbch else " --levels" if args.levels else " --classes" if args.classes else ""
    if args.only:
        options += " --only " + " ".join(args.only)
    if args.search_frames != SEARCH_FRAMES or args.final_frames != FINAL_FRAMES:
        options += f" --search-frames {args.search_frames} --final-frames {args.final_frames}"
    lines = [f"# generated by {COMMAND}" + options,
             "# Es/N0 (dB) where the floating-point CA-SCL decoder (L = 8) gives 1% block errors",
             ("# PBCH (A = 32, CRC over the payload alone, no RNTI), QPSK over AWGN, exact LLRs, fresh seeds"
              " for the final run" if args.pbch else
              f"# QPSK over AWGN, exact LLRs, transmitted RNTI 0x{TX_RNTI:04X}, fresh seeds for the final run"),
             "# FLOAT_BLER is a fraction over FRAMES frames at ESN0_DB; the 95% Wilson interval follows",
             "# K AL ESN0_DB FLOAT_BLER FRAMES"]
    for k, al, _ in points:
        _, esn0, errors, frames, low, high = final[k, al]
        search = ", ".join(f"{s:+.2f} dB {e}/{f}" for s, e, f in samples[k, al][:-1])
        lines.append(f"# {_name(k, al, args.levels or args.classes)}: earlier runs {search}; 95% interval {low:.4f} to {high:.4f}")
        lines.append(f"{k} {al} {esn0:.2f} {errors / frames:.4f} {frames}")
    pathlib.Path(out).write_text("\n".join(lines) + "\n")
    print(f"wrote {out} in {time.time() - begin:.0f} s")


if __name__ == "__main__":
    main()
