"""Accuracy, false-alarm and early-termination figures of the model against the floating-point CA-SCL."""
import argparse
import json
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


def _float_chunk(args):
    k, e, esn0, frames, seed = args
    rng = np.random.default_rng(seed)
    code = build_code(k, e)
    errors = 0
    for _ in range(frames):
        payload = random_payload(k - 24, rng)
        received = qpsk_channel(transmit_bits(payload, TX_RNTI, k, e), esn0, rng)
        out = float_scl.decode(code, exact_llr(received, esn0), TX_RNTI)
        errors += out is None or not np.array_equal(out, payload)
    return errors


def _signal_chunk(args):
    """Paired frames: float CA-SCL and the model on the same received samples."""
    k, e, esn0, frames, seed = args
    rng = np.random.default_rng(seed)
    code = build_code(k, e)
    rntis = (TX_RNTI,) + tuple(int(v) for v in rng.integers(0, 0x10000, 7))
    rows = []
    for _ in range(frames):
        payload = random_payload(k - 24, rng)
        received = qpsk_channel(transmit_bits(payload, TX_RNTI, k, e), esn0, rng)
        ref = float_scl.decode(code, exact_llr(received, esn0), TX_RNTI)
        ch = rate_recover(code, quantize(received))
        job = DecodeJob(code.n_log, k, k - 24, code.info_mask, ch, rntis, 0xFF, True, 0xFFFF, False)
        res = decode(job, record_events=False, record_norm=True)
        want = sum(int(b) << i for i, b in enumerate(payload))
        hit = [m for m in res.matches if m.rnti_idx == 0 and m.payload == want]
        wrong = [m.margin for m in res.matches if not (m.rnti_idx == 0 and m.payload == want)]
        rows.append(dict(float_ok=ref is not None and np.array_equal(ref, payload), ok=bool(hit),
                         margin=hit[0].margin if hit else -1, wrong=wrong, early=res.early,
                         mean=res.mean, trace=np.array(res.norm_trace, dtype=np.uint16)))
    return rows


def _noise_chunk(args):
    k, e, esn0, frames, seed = args
    rng = np.random.default_rng(seed)
    code = build_code(k, e)
    rows = []
    for _ in range(frames):
        rntis = tuple(int(v) for v in rng.integers(0, 0x10000, 8))
        ch = rate_recover(code, quantize(noise_only(e, esn0, rng)))
        job = DecodeJob(code.n_log, k, k - 24, code.info_mask, ch, rntis, 0xFF, True, 0xFFFF, False)
        res = decode(job, record_events=False, record_norm=True)
        rows.append(dict(n=code.n, early=res.early, margins=[m.margin for m in res.matches], mean=res.mean,
                         trace=np.array(res.norm_trace, dtype=np.uint16)))
    return rows


def _split(pool, fn, k, e, esn0, frames, seed, chunk=50):
    jobs = [(k, e, esn0, min(chunk, frames - start), seed * 100003 + start) for start in range(0, frames, chunk)]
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
        if coarse[esn0] < 0.03:
            break
        esn0 += 1.0
    fine = {}
    for step in (-1.0, -0.75, -0.5, -0.25, 0.0):
        s = esn0 + step
        fine[s] = float_bler(pool, k, e, s, 2000, seed + 7 + int(s * 100))
        log(f"  fine {s:+.2f} dB: {fine[s]:.4f}")
    points = sorted((s, b) for s, b in fine.items() if b > 0)
    for (s0, b0), (s1, b1) in zip(points, points[1:]):
        if b0 >= TARGET_BLER >= b1:
            t = (np.log10(b0) - np.log10(TARGET_BLER)) / (np.log10(b0) - np.log10(b1))
            return s0 + t * (s1 - s0), fine
    return min(fine, key=lambda s: abs(np.log10(max(fine[s], 1e-4)) - np.log10(TARGET_BLER))), fine


def stop_step(trace, mean, mstop):
    """First step whose normalization sum passes T = (mstop x mean) / 16, or None."""
    over = np.flatnonzero(trace > ((mstop * mean) >> 4))
    return int(over[0]) + 1 if over.size else None


def evaluate(signal, noise, margin_thresh, mstop):
    errors = 0
    for row in signal:
        lost = not row["ok"] or row["margin"] < margin_thresh
        if mstop is not None and stop_step(row["trace"], row["mean"], mstop) is not None:
            lost = True
        errors += lost
    alarms, steps = 0, 0.0
    for row in noise:
        stop = stop_step(row["trace"], row["mean"], mstop) if mstop is not None else None
        used = stop if stop is not None else len(row["trace"])
        steps += used / row["n"]
        if stop is None and not row["early"]:
            alarms += sum(1 for m in row["margins"] if m >= margin_thresh)
    return errors / len(signal), alarms, steps / len(noise)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--noise", type=int, default=20000)
    parser.add_argument("--out", default="build/model/figures.json")
    args = parser.parse_args()
    start = time.time()
    lines = []

    def log(text):
        print(text, flush=True)
        lines.append(text)

    signal, noise, summary = {}, [], []
    with multiprocessing.Pool(WORKERS) as pool:
        for index, (k, e, name) in enumerate(POINTS):
            log(f"{name} (E = {e})")
            esn0, scan = find_snr(pool, k, e, 1000 * (index + 1), log)
            chunks = _split(pool, _signal_chunk, k, e, esn0, args.frames, 77 + index)
            rows = [row for chunk in chunks for row in chunk]
            signal[name] = rows
            float_rate = 1.0 - np.mean([r["float_ok"] for r in rows])
            model_rate = 1.0 - np.mean([r["ok"] for r in rows])
            log(f"  1% point {esn0:+.2f} dB, float CA-SCL {float_rate:.4f}, model {model_rate:.4f} "
                f"over {len(rows)} frames")
            share = args.noise // len(POINTS) + (1 if index < args.noise % len(POINTS) else 0)
            chunks = _split(pool, _noise_chunk, k, e, esn0, share, 91 + index)
            noise.extend(row for chunk in chunks for row in chunk)
            summary.append(dict(name=name, k=k, e=e, esn0=esn0, float_bler=float_rate, model_bler=model_rate))

    log(f"noise-only decodes: {len(noise)}")
    crc_only = evaluate([r for rows in signal.values() for r in rows], noise, 0, None)
    log(f"distributed CRC alone: false alarms {crc_only[1]}, mean fraction of steps {crc_only[2]:.3f}")

    # threshold sweep: every point must stay within 1.25% and the noise must stop early
    best = None
    for margin in (0, 1, 2, 4, 8, 16):
        for mstop in MSTOP_GRID:
            rates = [evaluate(signal[name], noise, margin, mstop)[0] for name in signal]
            if max(rates) > 0.0125:
                continue
            _, alarms, frac = evaluate(signal[POINTS[0][2]], noise, margin, mstop)
            key = (frac, -mstop, margin)
            if best is None or key < best[0]:
                best = (key, margin, mstop, rates, alarms, frac)
            break
    if best is not None:
        _, margin, mstop, rates, alarms, frac = best
        log(f"proposed MARGIN_THRESH {margin}, MSTOP_THRESH {mstop}: block error rates "
            + ", ".join(f"{r:.4f}" for r in rates) + f", false alarms {alarms}/{len(noise)}, "
            f"noise-only mean fraction of steps {frac:.3f}")
    for mstop in (64, 128, 192, 256, 384, 512, 768, 1024):
        rates = [evaluate(signal[name], noise, 0, mstop)[0] for name in signal]
        _, alarms, frac = evaluate(signal[POINTS[0][2]], noise, 0, mstop)
        log(f"  MSTOP_THRESH {mstop:5d}: block errors " + ", ".join(f"{r:.4f}" for r in rates)
            + f", false alarms {alarms}, noise steps {frac:.3f}")
    log(f"run time {time.time() - start:.0f} s on {WORKERS} workers")

    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(json.dumps(dict(points=summary, log=lines), indent=1))


if __name__ == "__main__":
    main()
