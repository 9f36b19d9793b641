"""Accuracy, false-alarm and early-termination figures of the model against the floating-point CA-SCL."""
import argparse
import json
import pickle
import multiprocessing
import pathlib
import time

import numpy as np

from . import float_scl
from .candidate import exact_llr, noise_only, noise_sigma, qpsk_channel, quantize, random_payload, transmit_bits
from .code import build_code, rate_recover
from .decoder import DecodeJob, decode

POINTS = ((36, 216, "K = 36, AL2"), (80, 432, "K = 80, AL4"), (164, 864, "K = 164, AL8"))
TARGET_BLER = 0.01
TX_RNTI = 0x4E21
WORKERS = 8
MSTOP_GRID = tuple(range(0, 4096, 8))
STOP_LOSS = 0.001


def _float_chunk(args):
    k, e, esn0, frames, seed, _ = args
    rng = np.random.default_rng(seed)
    code = build_code(k, e)
    errors = 0
    for _ in range(frames):
        payload = random_payload(k - 24, rng)
        received = qpsk_channel(transmit_bits(payload, TX_RNTI, k, e), esn0, rng)
        out = float_scl.decode(code, exact_llr(received, esn0), TX_RNTI)
        errors += out is None or not np.array_equal(out, payload)
    return errors


def _full_work(code, fast):
    job = DecodeJob(code.n_log, code.k, code.k - 24, code.info_mask, np.zeros(code.n, dtype=np.int64),
                    fast=fast)
    return decode(job, record_events=False).work


def _signal_chunk(args):
    """Paired frames: float CA-SCL and the model on the same received samples."""
    k, e, esn0, frames, seed, fast = args
    rng = np.random.default_rng(seed)
    code = build_code(k, e)
    rntis = (TX_RNTI,) + tuple(int(v) for v in rng.integers(0, 0x10000, 7))
    rows = []
    for _ in range(frames):
        payload = random_payload(k - 24, rng)
        received = qpsk_channel(transmit_bits(payload, TX_RNTI, k, e), esn0, rng)
        ref = float_scl.decode(code, exact_llr(received, esn0), TX_RNTI)
        ch = rate_recover(code, quantize(received))
        job = DecodeJob(code.n_log, k, k - 24, code.info_mask, ch, rntis, 0xFF, True, 0xFFFF, fast)
        res = decode(job, record_events=False, record_norm=True)
        want = sum(int(b) << i for i, b in enumerate(payload))
        hit = [m for m in res.matches if m.rnti_idx == 0 and m.payload == want]
        wrong = [m.margin for m in res.matches if not (m.rnti_idx == 0 and m.payload == want)]
        rows.append(dict(float_ok=ref is not None and np.array_equal(ref, payload), ok=bool(hit),
                         margin=hit[0].margin if hit else -1, wrong=wrong, early=res.early,
                         mean=res.mean, trace=np.array(res.norm_trace, dtype=np.uint16)))
    return rows


def _noise_chunk(args):
    k, e, esn0, frames, seed, fast = args
    rng = np.random.default_rng(seed)
    code = build_code(k, e)
    full = _full_work(code, fast)
    rows = []
    for _ in range(frames):
        rntis = tuple(int(v) for v in rng.integers(0, 0x10000, 8))
        ch = rate_recover(code, quantize(noise_only(e, esn0, rng)))
        job = DecodeJob(code.n_log, k, k - 24, code.info_mask, ch, rntis, 0xFF, True, 0xFFFF, fast)
        res = decode(job, record_events=False, record_norm=True)
        rows.append(dict(n=code.n, early=res.early, margins=[m.margin for m in res.matches], mean=res.mean,
                         trace=np.array(res.norm_trace, dtype=np.uint16), full_work=full,
                         work=np.array(res.work_trace, dtype=np.uint32)))
    return rows


def _split(pool, fn, k, e, esn0, frames, seed, chunk=50, fast=False):
    jobs = [(k, e, esn0, min(chunk, frames - start), seed * 100003 + start, fast)
            for start in range(0, frames, chunk)]
    return pool.map(fn, jobs)


def float_bler(pool, k, e, esn0, frames, seed):
    return sum(_split(pool, _float_chunk, k, e, esn0, frames, seed)) / frames


def find_snr(pool, k, e, seed, log):
    """Es/N0 in dB where the floating-point CA-SCL reaches 1% block errors."""
    coarse = {}
    esn0 = 2.0 - 10.0 * np.log10(e / k)
    while True:
        coarse[esn0] = float_bler(pool, k, e, esn0, 400, seed + int(esn0 * 100))
        log(f"  coarse {esn0:+.2f} dB: {coarse[esn0]:.4f}")
        if coarse[esn0] < TARGET_BLER:
            break
        esn0 += 1.0
    fine = {}
    for step in (-1.0, -0.75, -0.5, -0.25, 0.0, 0.25):
        s = esn0 + step
        fine[s] = float_bler(pool, k, e, s, 2000, seed + 7 + int(s * 100))
        log(f"  fine {s:+.2f} dB: {fine[s]:.4f}")
    points = sorted((s, b) for s, b in fine.items() if b > 0)
    for (s0, b0), (s1, b1) in zip(points, points[1:]):
        if b0 >= TARGET_BLER >= b1:
            t = (np.log10(b0) - np.log10(TARGET_BLER)) / (np.log10(b0) - np.log10(b1))
            return s0 + t * (s1 - s0), fine
    (s0, b0), (s1, b1) = points[-2], points[-1]
    t = (np.log10(b0) - np.log10(TARGET_BLER)) / (np.log10(b0) - np.log10(b1))
    return s0 + t * (s1 - s0), fine


def _signal_arrays(rows):
    ok = np.array([r["ok"] for r in rows])
    margin = np.array([r["margin"] for r in rows])
    peak = np.array([int(r["trace"][-1]) if len(r["trace"]) else 0 for r in rows])
    mean = np.array([r["mean"] for r in rows])
    ramp = np.array([_ramp_peak(r["trace"], r["mean"], len(r["trace"])) for r in rows])
    return ok, margin, peak, mean, ramp


def _ramp_ratio(trace, mean, n):
    """Ramp form: stop once normsum x 4096 > MSTOP_THRESH x mean x i after i decided bit positions."""
    steps = np.arange(1, len(trace) + 1)
    return trace.astype(np.float64) * 4096.0 / (max(mean, 1) * steps)


def _ramp_peak(trace, mean, n):
    return float(_ramp_ratio(trace, mean, n).max()) if len(trace) else 0.0


def block_errors(arrays, margin_thresh, mstop, form="flat"):
    """Lost frames: not found, margin below the threshold, or cut by the metric stop."""
    ok, margin, peak, mean, ramp = arrays
    lost = ~ok | (margin < margin_thresh)
    if mstop is not None:
        lost |= (peak > ((mstop * mean) >> 4)) if form == "flat" else (ramp > mstop)
    return float(lost.mean())


class NoiseStats:
    def __init__(self, rows, grid):
        self.grid = np.asarray(grid)
        self.length = np.array([len(r["trace"]) for r in rows])
        self.n = np.array([r["n"] for r in rows])
        self.early = np.array([r["early"] for r in rows])
        self.margins = [np.array(r["margins"], dtype=np.int64) for r in rows]
        flat = np.empty((len(rows), len(grid)), dtype=np.int64)
        ramp = np.empty((len(rows), len(grid)), dtype=np.int64)
        for i, r in enumerate(rows):
            trace = r["trace"].astype(np.int64)
            limits = (self.grid * r["mean"]) >> 4
            flat[i] = np.searchsorted(trace, limits, side="right")
            over = _ramp_ratio(trace, r["mean"], r["n"])[None, :] > self.grid[:, None]
            ramp[i] = np.where(over.any(axis=1), over.argmax(axis=1), len(trace))
        self.flat, self.ramp = flat, ramp
        self.work = [r.get("work") for r in rows]
        self.full_work = np.array([r.get("full_work", 0) for r in rows])

    def figures(self, margin_thresh, column=None, form="flat"):
        """False alarms and mean fraction of steps; column None means no metric stop."""
        if column is None:
            stop = self.length
        else:
            stop = (self.flat if form == "flat" else self.ramp)[:, column]
        stopped = stop < self.length
        alarms = sum(int((m >= margin_thresh).sum()) for m, s, e in zip(self.margins, stopped, self.early)
                     if not s and not e)
        if self.work[0] is not None and self.full_work.all():
            used = np.array([w[i] if s else (w[-1] if e else f)
                             for w, i, s, e, f in zip(self.work, stop, stopped, self.early, self.full_work)])
            return alarms, float((used / self.full_work).mean())
        used = np.where(stopped, stop + 1, self.length)
        return alarms, float((used / self.n).mean())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--noise", type=int, default=20000)
    parser.add_argument("--out", default="build/model/figures.json")
    parser.add_argument("--rows", help="reuse the frames saved by an earlier run")
    parser.add_argument("--fast", action="store_true", help="decode with the fast-node build")
    parser.add_argument("--esn0", type=float, nargs=len(POINTS), help="skip the search and use these Es/N0 (dB)")
    args = parser.parse_args()
    start = time.time()
    lines = []

    def log(text):
        print(text, flush=True)
        lines.append(text)

    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    if args.rows:
        signal, noise, summary = pickle.loads(pathlib.Path(args.rows).read_bytes())
    else:
        signal, noise, summary = simulate(args, log)
        out.with_suffix(".pkl").write_bytes(pickle.dumps((signal, noise, summary)))
    report(signal, noise, log)
    log(f"run time {time.time() - start:.0f} s on {WORKERS} workers")
    out.write_text(json.dumps(dict(points=summary, log=lines), indent=1))


def simulate(args, log):
    signal, noise, summary = {}, [], []
    with multiprocessing.Pool(WORKERS) as pool:
        for index, (k, e, name) in enumerate(POINTS):
            log(f"{name} (E = {e})")
            if args.esn0:
                esn0 = args.esn0[index]
            else:
                esn0, _ = find_snr(pool, k, e, 1000 * (index + 1), log)
            chunks = _split(pool, _signal_chunk, k, e, esn0, args.frames, 77 + index, fast=args.fast)
            rows = [row for chunk in chunks for row in chunk]
            signal[name] = rows
            float_rate = 1.0 - np.mean([r["float_ok"] for r in rows])
            model_rate = 1.0 - np.mean([r["ok"] for r in rows])
            log(f"  1% point {esn0:+.2f} dB, float CA-SCL {float_rate:.4f}, model {model_rate:.4f} "
                f"over {len(rows)} frames")
            share = args.noise // len(POINTS) + (1 if index < args.noise % len(POINTS) else 0)
            chunks = _split(pool, _noise_chunk, k, e, esn0, share, 91 + index, fast=args.fast)
            noise.extend(row for chunk in chunks for row in chunk)
            summary.append(dict(name=name, k=k, e=e, esn0=esn0, float_bler=float_rate, model_bler=model_rate))
    return signal, noise, summary


def report(signal, noise, log):
    arrays = {name: _signal_arrays(rows) for name, rows in signal.items()}
    stats = NoiseStats(noise, MSTOP_GRID)
    alarms, frac = stats.figures(0)
    log(f"noise-only decodes: {len(noise)}, false alarms {alarms} with MARGIN_THRESH 0, "
        f"distributed CRC alone uses {frac:.3f} of the steps")
    for margin in (0, 4, 16, 64):
        rates = [block_errors(a, margin, None) for a in arrays.values()]
        log(f"  MARGIN_THRESH {margin:3d}: block errors " + ", ".join(f"{r:.4f}" for r in rates)
            + f", false alarms {stats.figures(margin)[0]}")

    # A stop may add at most STOP_LOSS to the block error rate of any point.
    base = [block_errors(a, 0, None) for a in arrays.values()]
    for form in ("flat", "ramp"):
        log(f"metric stop, {form} form")
        best = None
        for column, mstop in enumerate(MSTOP_GRID):
            rates = [block_errors(a, 0, mstop, form) for a in arrays.values()]
            alarms, frac = stats.figures(0, column, form)
            fits = max(r - b for r, b in zip(rates, base)) <= STOP_LOSS
            if column % 32 == 0 or (best is None and fits):
                log(f"  MSTOP_THRESH {mstop:5d}: block errors " + ", ".join(f"{r:.4f}" for r in rates)
                    + f", false alarms {alarms}, noise steps {frac:.3f}")
            if best is None and fits:
                best = (mstop, rates, alarms, frac)
        if best:
            mstop, rates, alarms, frac = best
            log(f"  lowest MSTOP_THRESH adding at most {STOP_LOSS:.3f}: {mstop}, noise steps {frac:.3f}")


if __name__ == "__main__":
    main()
