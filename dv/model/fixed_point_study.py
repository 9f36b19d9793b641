"""Block errors of the fixed-point chain with one stage at a time made ideal, against the floating-point CA-SCL."""
import argparse
import json
import math
import multiprocessing
import pathlib
import time
from dataclasses import dataclass, replace

import numpy as np

from . import float_scl
from .candidate import (FIGURES_NOISE, LLR_CLIP, exact_llr, figures_amplitude, qpsk_channel, quantize, random_payload,
                        transmit_bits)
from .code import MODE_PUNCTURE, MODE_REPEAT, build_code, rate_recover
from .decoder import LLR_MAX, PM_MAX, DecodeJob, decode
from .figures import LEVEL_POINTS_FILE, PBCH_POINTS_FILE, POINTS_FILE, SEEDS, TX_RNTI, read_points
from .tables import subblock_map

# Stands in for "no limit" wherever a stage is made ideal
UNLIMITED = 1 << 40


@dataclass(frozen=True)
class Chain:
    """One fixed-point chain from the received samples to the decision. The defaults are the design."""
    noise: float = FIGURES_NOISE
    scale: int = 1
    clip: int = LLR_CLIP
    combine_max: int = LLR_MAX
    combine_shift: int = 0
    llr_max: int = LLR_MAX
    pm_max: int = PM_MAX
    fast: bool = True

    def design(self):
        return self == Chain()


IDEAL = Chain(scale=64, clip=UNLIMITED, combine_max=UNLIMITED, llr_max=UNLIMITED, pm_max=UNLIMITED, fast=False)

# Each stage alone replaced by its ideal version, then the whole chain
STAGES = {
    "design": Chain(),
    "fine soft bits": Chain(scale=64),
    "no soft-bit clip": Chain(clip=UNLIMITED),
    "no combine saturation": Chain(combine_max=UNLIMITED),
    "wide engine LLR": Chain(llr_max=UNLIMITED),
    "wide path metric": Chain(pm_max=UNLIMITED),
    "plain build": Chain(fast=False),
    "every stage ideal": IDEAL,
    "every stage ideal, fast build": replace(IDEAL, fast=True),
}

# Cheap changes to the chain
CANDIDATES = {
    "design": Chain(),
    "noise at 10": Chain(noise=10),
    "noise at 8": Chain(noise=8),
    "noise at 6": Chain(noise=6),
    "noise at 5": Chain(noise=5),
    "noise at 4": Chain(noise=4),
    "9-bit engine LLR": Chain(llr_max=255),
    "repetition sum halved": Chain(combine_shift=1),
}


def _scaled(limit, chain):
    return limit * chain.scale if limit < UNLIMITED else UNLIMITED


def soft_bits(received, esn0, chain):
    """Demodulator output at the chain's gain and resolution, rounded and clipped."""
    amplitude = chain.noise * 10.0 ** (esn0 / 20.0) * chain.scale
    limit = chain.clip * chain.scale
    return np.rint(np.clip(np.asarray(received) * np.sqrt(2.0) * amplitude, -limit, limit)).astype(np.int64)


def recover(code, soft, chain):
    """Rate recovery with the chain's combine limit. A halved sum is rounded half away from zero."""
    n, e = code.n, code.e
    limit = _scaled(chain.combine_max, chain)
    saturated = 0
    if code.mode == MODE_REPEAT:
        y = np.zeros(n, dtype=np.int64)
        padded = np.concatenate([soft, np.zeros(-e % n, dtype=np.int64)])
        for block in padded.reshape(-1, n):
            total = y + block
            saturated += int((np.abs(total) > limit).sum())
            y = np.clip(total, -limit, limit)
        if chain.combine_shift:
            half = 1 << (chain.combine_shift - 1)
            y = np.sign(y) * ((np.abs(y) + half) >> chain.combine_shift)
    elif code.mode == MODE_PUNCTURE:
        y = np.concatenate([np.zeros(n - e, dtype=np.int64), soft])
    else:
        shortened = _scaled(chain.llr_max, chain)
        y = np.concatenate([soft, np.full(n - e, shortened, dtype=np.int64)])
    ch = np.zeros(n, dtype=np.int64)
    ch[subblock_map(n)] = y
    return ch, saturated


def chain_decode(code, received, esn0, chain, rntis, want):
    soft = soft_bits(received, esn0, chain)
    ch, saturated = recover(code, soft, chain)
    if chain.design():
        assert np.array_equal(soft, quantize(received, figures_amplitude(esn0)))
        assert np.array_equal(ch, rate_recover(code, soft))
    job = DecodeJob(code.n_log, code.k, code.k - 24, code.info_mask, ch, rntis, 0xFF, fast=chain.fast,
                    llr_max=_scaled(chain.llr_max, chain), pm_max=_scaled(chain.pm_max, chain))
    res = decode(job, record_events=False)
    ok = any(m.rnti_idx == 0 and m.payload == want for m in res.matches)
    return ok, saturated


def _chunk(args):
    """The frames of one chunk of the figures run, drawn from the same seed in the same order."""
    k, e, esn0, frames, seed, chains = args
    rng = np.random.default_rng(seed)
    code = build_code(k, e)
    rntis = (TX_RNTI,) + tuple(int(v) for v in rng.integers(0, 0x10000, 7))
    ok = {name: [] for name in chains}
    ok["floating-point decoder"] = []
    saturated = 0
    for _ in range(frames):
        payload = random_payload(k - 24, rng)
        received = qpsk_channel(transmit_bits(payload, TX_RNTI, k, e), esn0, rng)
        ref = float_scl.decode(code, exact_llr(received, esn0), TX_RNTI)
        ok["floating-point decoder"].append(ref is not None and np.array_equal(ref, payload))
        want = sum(int(b) << i for i, b in enumerate(payload))
        for name, chain in chains.items():
            hit, sat = chain_decode(code, received, esn0, chain, rntis, want)
            ok[name].append(hit)
            if chain.design():
                saturated += sat
    return ok, saturated


def wilson(errors, frames, z=1.96):
    p = errors / frames
    centre = (p + z * z / (2 * frames)) / (1 + z * z / frames)
    half = z * math.sqrt(p * (1 - p) / frames + z * z / (4 * frames * frames)) / (1 + z * z / frames)
    return max(0.0, centre - half), centre + half


def run_point(pool, point, index, frames, frame_set, chains, first=0, chunk=100):
    k, e, esn0, name = point[:4]
    seed = SEEDS[frame_set][0] + index
    jobs = [(k, e, esn0, min(chunk, first + frames - start), seed * 100003 + start, chains)
            for start in range(first, first + frames, chunk)]
    ok = {}
    saturated = 0
    for part, sat in pool.map(_chunk, jobs):
        saturated += sat
        for key, values in part.items():
            ok.setdefault(key, []).extend(values)
    return {key: np.array(values) for key, values in ok.items()}, saturated


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--set", choices=tuple(SEEDS), default="check")
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--first", type=int, default=0, help="first frame, a multiple of 100")
    parser.add_argument("--points", nargs="*", default=["K = 36, AL16", "K = 36, AL1", "K = 36, AL2"],
                        help="point names as the figures run prints them")
    parser.add_argument("--chains", choices=("stages", "candidates"), default="stages")
    parser.add_argument("--only", nargs="*", help="chain names to run, the design chain always among them")
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--out", default="build/model/fixed_point")
    args = parser.parse_args()
    start = time.time()
    chains = STAGES if args.chains == "stages" else CANDIDATES
    if args.only:
        chains = {name: chain for name, chain in chains.items() if name == "design" or name in args.only}
    assert args.first % 100 == 0
    points = read_points(POINTS_FILE, PBCH_POINTS_FILE, [LEVEL_POINTS_FILE])
    index = {p[3]: i for i, p in enumerate(points)}
    results = {}
    with multiprocessing.Pool(args.workers) as pool:
        for name in args.points:
            point = points[index[name]]
            ok, saturated = run_point(pool, point, index[name], args.frames, args.set, chains, args.first)
            base = ok["design"]
            print(f"{name}, {point[2]:+.2f} dB, frames {args.first} to {args.first + args.frames - 1} of the "
                  f"{args.set} set ({saturated} saturated combine sums in the design chain)", flush=True)
            rows = {}
            for key, values in ok.items():
                errors = int((~values).sum())
                low, high = wilson(errors, len(values))
                gained, lost = int((values & ~base).sum()), int((~values & base).sum())
                rows[key] = dict(errors=errors, low=low, high=high, gained=gained, lost=lost)
                print(f"  {key:30s} {errors:4d}  {errors / len(values):6.2%}  ({low:.2%} to {high:.2%})  "
                      f"{gained} gained and {lost} lost against the design", flush=True)
            results[name] = dict(esn0=point[2], first=args.first, frames=args.frames, saturated=saturated, rows=rows)
    print(f"run time {time.time() - start:.0f} s on {args.workers} workers")
    out = pathlib.Path(f"{args.out}_{args.chains}_{args.set}_{args.first}.json")
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(json.dumps(results, indent=1))


if __name__ == "__main__":
    main()
