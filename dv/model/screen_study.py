"""Reset thresholds of the CCE-energy pre-screen, from the exact distribution of a candidate's energy."""
import argparse
import math
import multiprocessing
import pathlib
import sys
import time
from dataclasses import dataclass

import numpy as np

from .candidate import (FIGURES_NOISE, LLR_CLIP, figures_amplitude, noise_only, qpsk_channel, quantize,
                        random_payload, transmit_bits)
from .decoder import MSTOP_BOUNDS_RESET, MSTOP_CODE_CLASSES, MSTOP_LEVELS, MSTOP_TABLE_COUNT, mstop_code_class
from .figures import read_point_file
from .sched import A_MAX, A_MIN, CCE_LLRS, SCREEN_THRESH_MAX, SCREEN_THRESH_RESET, cce_energy

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
POINT_FILES = ("operating_points.txt", "operating_points_levels.txt", "operating_points_classes.txt",
               "operating_points_classes_al2.txt", "operating_points_classes_al1_al16.txt")
PBCH_POINT_FILE = "operating_points_pbch.txt"
K_MIN, K_MAX = A_MIN + 24, A_MAX + 24

# Valid candidates screened at the reset thresholds, at most
TARGET = 1e-4
# Screen rate of the counted check, and the Wilson interval it must fall in
CHECK_RATE = 0.05
Z99 = 2.575829
CANDIDATES = 4000
WORKERS = 2
TX_RNTI = 0x4E21
CURVE_RATES = (1e-6, 1e-5, 1e-4, 1e-3, 1e-2, 1e-1)


# Soft-bit magnitude and candidate energy

def normal_cdf(x):
    return 0.5 * math.erfc(-x / math.sqrt(2.0))


def magnitude_pmf(mean, noise=FIGURES_NOISE):
    """P(min(|v|, 31) = m) for m = 0..31, v = round(clip(mean + noise x z, -31, 31)) as the
    demodulator model quantizes. The sign of the mean does not matter, so every soft bit of a
    candidate has the same magnitude distribution whatever bit it carries."""
    def below(x):
        return normal_cdf((x - mean) / noise)

    signed = {}
    for v in range(-LLR_CLIP + 1, LLR_CLIP):
        signed[v] = below(v + 0.5) - below(v - 0.5)
    signed[LLR_CLIP] = normal_cdf((mean - (LLR_CLIP - 0.5)) / noise)
    signed[-LLR_CLIP] = below(-LLR_CLIP + 0.5)
    pmf = np.zeros(LLR_CLIP + 1)
    for v, p in signed.items():
        pmf[abs(v)] += p
    return pmf


def energy_cdf(pmf, count, limit):
    """P(S <= x) for x = 0..limit-1, S the sum of count independent magnitudes of the given pmf.

    The convolutions are cut at limit, which is exact for the lower tail because every term is
    at least 0. All terms are positive, so small probabilities keep their relative precision.
    """
    result = np.zeros(limit)
    result[0] = 1.0
    base = np.zeros(limit)
    base[:min(limit, len(pmf))] = pmf[:limit]
    while count:
        if count & 1:
            result = np.convolve(result, base)[:limit]
        count >>= 1
        if count:
            base = np.convolve(base, base)[:limit]
    return np.cumsum(result)


def screen_rate(cdf, threshold, cces):
    """P(S < threshold x AL)."""
    if threshold == 0:
        return 0.0
    x = threshold * cces - 1
    assert x < len(cdf), "energy distribution cut below the threshold"
    return min(float(cdf[x]), 1.0)


def largest_threshold(cdf, cces, target):
    """Largest T with P(S < T x AL) <= target, within the 12-bit entry."""
    below = int(np.searchsorted(cdf, target, side="right"))
    assert below < len(cdf), "energy distribution cut below the target"
    return min(below // cces, SCREEN_THRESH_MAX)


def mean_magnitude(pmf):
    return float(np.dot(np.arange(len(pmf)), pmf))


# Operating points

def class_start(cls, bounds=MSTOP_BOUNDS_RESET):
    """Smallest DCI K of a class, or None for an empty class."""
    for k in range(K_MIN, K_MAX + 1):
        if mstop_code_class(k, bounds) == cls:
            return k
    return None


def operating_points():
    """(K, AL) -> (Es/N0, file) of the float-1% points. The PBCH point stands for the DCI of
    K = 56 at AL8, which has the same code."""
    points = {}
    for name in POINT_FILES:
        for k, al, esn0, _, _ in read_point_file(CASES / name):
            points.setdefault((k, al), (esn0, name))
    for k, al, esn0, _, _ in read_point_file(CASES / PBCH_POINT_FILE, pbch=True):
        points.setdefault((k, al), (esn0, PBCH_POINT_FILE))
    return points


@dataclass
class Combination:
    index: int
    al: int
    cls: int
    k: int = None
    esn0: float = None
    source: str = None
    skip: str = None

    @property
    def e(self):
        return CCE_LLRS * self.al

    @property
    def name(self):
        return f"AL{self.al} class {self.cls}"


def combinations(bounds=MSTOP_BOUNDS_RESET, points=None):
    points = operating_points() if points is None else points
    out = []
    for level, al in enumerate(MSTOP_LEVELS):
        for cls in range(MSTOP_CODE_CLASSES):
            combo = Combination(MSTOP_CODE_CLASSES * level + cls, al, cls)
            k = class_start(cls, bounds)
            if k is None:
                combo.skip = "no DCI K in the class"
            elif k > combo.e:
                combo.k, combo.skip = k, f"K = {k} does not fit E = {combo.e}"
            elif (k, al) not in points:
                raise ValueError(f"no operating point for K = {k}, AL{al}")
            else:
                combo.k = k
                combo.esn0, combo.source = points[k, al]
            out.append(combo)
    return out


@dataclass
class Exact:
    threshold: int
    rate: float              # valid candidates screened at the threshold
    rate_above: float        # and at the next threshold up
    noise: float             # noise-only candidates screened at the threshold
    check_threshold: int
    check_rate: float
    check_noise: float
    curve: list              # (target, T, valid rate, noise share)
    mean_valid: float
    mean_noise: float


def exact(combo: Combination, target=TARGET):
    """Thresholds and screen rates of one (level, class) at its operating point."""
    count = CCE_LLRS * combo.al
    valid_pmf = magnitude_pmf(figures_amplitude(combo.esn0))
    noise_pmf = magnitude_pmf(0.0)
    # Cut both distributions a little above the valid mean, where the valid rate is near one half
    limit = int(count * mean_magnitude(valid_pmf)) + 2 * combo.al + 1
    valid = energy_cdf(valid_pmf, count, limit)
    noise = energy_cdf(noise_pmf, count, limit)

    threshold = largest_threshold(valid, combo.al, target)
    check = largest_threshold(valid, combo.al, CHECK_RATE)
    curve = []
    for rate in CURVE_RATES:
        t = largest_threshold(valid, combo.al, rate)
        curve.append((rate, t, screen_rate(valid, t, combo.al), screen_rate(noise, t, combo.al)))
    return Exact(threshold, screen_rate(valid, threshold, combo.al), screen_rate(valid, threshold + 1, combo.al),
                 screen_rate(noise, threshold, combo.al), check, screen_rate(valid, check, combo.al),
                 screen_rate(noise, check, combo.al), curve, count * mean_magnitude(valid_pmf),
                 count * mean_magnitude(noise_pmf))


def reset_thresholds(bounds=MSTOP_BOUNDS_RESET, target=TARGET):
    """The 20 thresholds of the study, 0 where no K of the class fits the level."""
    out = [0] * MSTOP_TABLE_COUNT
    for combo in combinations(bounds):
        if combo.skip is None:
            out[combo.index] = exact(combo, target).threshold
    return tuple(out)


# Counted check on the demodulator model

def candidate_energy(soft, cces):
    return sum(cce_energy(soft[CCE_LLRS * i:CCE_LLRS * (i + 1)]) for i in range(cces))


def count_screened(args):
    """Valid (or noise-only) candidates of one chunk whose energy is below threshold x AL."""
    k, al, esn0, threshold, count, seed, signal = args
    rng = np.random.default_rng(seed)
    amplitude = figures_amplitude(esn0)
    screened = 0
    for _ in range(count):
        if signal:
            received = qpsk_channel(transmit_bits(random_payload(k - 24, rng), TX_RNTI, k, CCE_LLRS * al), esn0, rng)
        else:
            received = noise_only(CCE_LLRS * al, esn0, rng)
        screened += candidate_energy(quantize(received, amplitude), al) < threshold * al
    return screened


def wilson(hits, count, z=Z99):
    if hits == count:
        return (1.0 + z * z / count) ** -1, 1.0
    p = hits / count
    scale = 1.0 + z * z / count
    centre = (p + z * z / (2 * count)) / scale
    half = z * math.sqrt(p * (1 - p) / count + z * z / (4 * count * count)) / scale
    return max(0.0, centre - half), min(1.0, centre + half)


def counted(pool, requests, chunk=250):
    """requests: (k, al, esn0, threshold, count, seed, signal). Returns the screened count of each."""
    tasks, owner = [], []
    for index, (k, al, esn0, threshold, count, seed, signal) in enumerate(requests):
        for start in range(0, count, chunk):
            tasks.append((k, al, esn0, threshold, min(chunk, count - start), seed * 1000003 + start, signal))
            owner.append(index)
    totals = [0] * len(requests)
    for index, hits in zip(owner, pool.map(count_screened, tasks)):
        totals[index] += hits
    return totals


# Report

def rate_text(p):
    if p == 0.0:
        return "0"
    if p < 1e-12:
        return "< 1e-12"
    if p > 0.9999:
        return "> 99.99%"
    if p >= 0.001:
        return f"{100 * p:.2f}%"
    return f"{p:.2e}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--candidates", type=int, default=CANDIDATES,
                        help="valid and noise-only candidates counted per (level, class), 0 for none")
    parser.add_argument("--workers", type=int, default=WORKERS)
    parser.add_argument("--seed", type=int, default=700, help="first seed of the counted candidates")
    args = parser.parse_args()
    begin = time.time()

    combos = combinations()
    results = {}
    for combo in combos:
        if combo.skip is None:
            results[combo.index] = exact(combo)
    exact_seconds = time.time() - begin
    thresholds = tuple(results[c.index].threshold if c.index in results else 0 for c in combos)

    print(f"Thresholds for a valid screen rate of at most {TARGET:g}, gain control at {FIGURES_NOISE} soft-bit units, "
          f"class boundaries {MSTOP_BOUNDS_RESET}")
    print(f"{'t':>2} {'level, class':<14} {'K':>3} {'E':>4} {'Es/N0':>6} {'T':>4} {'valid at T':>10} "
          f"{'at T + 1':>10} {'noise at T':>10} {'mean valid':>10} {'mean noise':>10}  point")
    for combo in combos:
        if combo.skip is not None:
            print(f"{combo.index:>2} {combo.name:<14} skipped, {combo.skip}; threshold 0")
            continue
        r = results[combo.index]
        print(f"{combo.index:>2} {combo.name:<14} {combo.k:>3} {combo.e:>4} {combo.esn0:>+6.2f} {r.threshold:>4} "
              f"{rate_text(r.rate):>10} {rate_text(r.rate_above):>10} {rate_text(r.noise):>10} "
              f"{r.mean_valid / combo.al:>10.1f} {r.mean_noise / combo.al:>10.1f}  {combo.source}")
    print("ScreenResetEntries: " + ", ".join(str(t) for t in thresholds))
    if thresholds != SCREEN_THRESH_RESET:
        print(f"differs from the model's reset values {SCREEN_THRESH_RESET}")

    print("\nCurve: threshold and noise-only share screened at valid screen rates up to each target")
    print(f"{'level, class':<14} " + " ".join(f"{f'T, noise at {r:g}':>22}" for r in CURVE_RATES))
    for combo in combos:
        if combo.skip is None:
            cells = [f"{t:>4} {rate_text(noise):>9} ({rate_text(valid):>8})" for _, t, valid, noise in
                     results[combo.index].curve]
            print(f"{combo.name:<14} " + " ".join(f"{c:>22}" for c in cells))
    print(f"exact part: {exact_seconds:.1f} s")

    if args.candidates:
        requests = []
        for combo in combos:
            if combo.skip is None:
                r = results[combo.index]
                seed = args.seed + 2 * combo.index
                requests.append((combo.k, combo.al, combo.esn0, r.check_threshold, args.candidates, seed, True))
                requests.append((combo.k, combo.al, combo.esn0, r.threshold, args.candidates, seed + 1, False))
        with multiprocessing.Pool(args.workers) as pool:
            counts = counted(pool, requests)
        print(f"\nCounted check, {args.candidates} candidates each from the demodulator model, 99% Wilson intervals")
        print(f"{'level, class':<14} {'T':>4} {'valid exact':>11} {'counted':>9} {'interval':>17}   "
              f"{'T':>4} {'noise exact':>11} {'counted':>9} {'interval':>17}")
        outside = 0
        position = iter(counts)
        for combo in combos:
            if combo.skip is not None:
                continue
            r = results[combo.index]
            cells = []
            for threshold, rate in ((r.check_threshold, r.check_rate), (r.threshold, r.noise)):
                hits = next(position)
                low, high = wilson(hits, args.candidates)
                inside = low <= rate <= high
                outside += not inside
                cells.append(f"{threshold:>4} {rate_text(rate):>11} {hits:>9} {rate_text(low):>8}-{rate_text(high):<8}"
                             + (" " if inside else "*"))
            print(f"{combo.name:<14} " + "  ".join(cells))
        print(f"{outside} of {len(counts)} exact rates outside their interval (marked *)")
    print(f"done in {time.time() - begin:.0f} s")
    return int(thresholds != SCREEN_THRESH_RESET)


if __name__ == "__main__":
    sys.exit(main())
