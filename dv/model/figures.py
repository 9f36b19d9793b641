"""Accuracy, false-alarm and early-termination figures of the model against the floating-point CA-SCL."""
import argparse
import functools
import json
import multiprocessing
import pathlib
import pickle
import time

import numpy as np

from . import adaptive, candidate, cycles, float_scl
from .candidate import (PBCH_E, PBCH_K, exact_llr, figures_amplitude, noise_only, pbch_transmit_bits, qpsk_channel,
                        quantize, random_payload, transmit_bits)
from .code import build_code, rate_recover
from .decoder import (LIST_SIZE, MSTOP_BOUNDS_RESET, MSTOP_CODE_CLASSES, MSTOP_ENTRY_MAX, MSTOP_FRAC,
                      MSTOP_LEVELS, MSTOP_STEPS, MSTOP_TABLE_RESET, MSTOP_TABLES_RESET, DecodeJob, decode,
                      mstop_step, mstop_table_index)

ROOT = pathlib.Path(__file__).resolve().parents[2]
POINTS_FILE = ROOT / "dv" / "tests" / "cases" / "operating_points.txt"
PBCH_POINTS_FILE = ROOT / "dv" / "tests" / "cases" / "operating_points_pbch.txt"
LEVEL_POINTS_FILE = ROOT / "dv" / "tests" / "cases" / "operating_points_levels.txt"
TX_RNTI = 0x4E21
WORKERS = 3
ACCURACY_LIMIT = 0.0125

# Frame sets: tuning, checking and reporting never share a seed
SEEDS = {"tune": (300, 400), "check": (500, 600), "report": (77, 91), "alarm": (700, 800)}


def read_point_file(path, pbch=False):
    """(k, al, esn0, float_bler, frames) of every point in an operating-point file."""
    path = pathlib.Path(path)
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        if len(fields) != 5:
            raise ValueError(f"{path}:{number}: expected K AL ESN0_DB FLOAT_BLER FRAMES, got {line!r}")
        k, al, esn0, bler, frames = int(fields[0]), int(fields[1]), float(fields[2]), float(fields[3]), int(fields[4])
        if pbch and (k, 108 * al) != (PBCH_K, PBCH_E):
            raise ValueError(f"{path}:{number}: the PBCH point is K = {PBCH_K}, AL8")
        if al not in MSTOP_LEVELS or not 36 <= k <= min(164, 108 * al) or frames <= 0:
            raise ValueError(f"{path}:{number}: no DCI candidate for K = {k}, AL{al}, {frames} frames")
        rows.append((k, al, esn0, bler, frames))
    if not rows:
        raise ValueError(f"{path}: no operating point")
    return rows


def read_points(path=POINTS_FILE, pbch_path=PBCH_POINTS_FILE, extra_paths=()):
    """DCI points, then the PBCH point when pbch_path is given, then the DCI points of extra_paths:
    (k, e, esn0, name, pbch, extra). Extra points come last so that the others keep their seeds."""
    points = []
    files = [(path, False, False), (pbch_path, True, False)] + [(f, False, True) for f in extra_paths]
    for file, pbch, extra in files:
        if file is None:
            continue
        for k, al, esn0, _, _ in read_point_file(file, pbch):
            name = f"PBCH, K = {k}, AL{al}" if pbch else f"K = {k}, AL{al}"
            points.append((k, 108 * al, esn0, name, pbch, extra))
    return points


def _job(k, e, ch, rntis, tables, al=0, pbch=False, bounds=MSTOP_BOUNDS_RESET):
    """Fast build with early termination on. Without tables only the distributed-CRC stop applies,
    so every normalization of the decode is recorded. A PBCH job is named by PBCH entries alone."""
    code = build_code(k, e)
    valid = 0 if pbch else 0xFF
    if tables is None:
        return DecodeJob(code.n_log, k, k - 24, code.info_mask, ch, rntis, valid, True, None, True, not pbch, pbch)
    return DecodeJob(code.n_log, k, k - 24, code.info_mask, ch, rntis, valid, True, fast=True, dci=not pbch,
                     pbch=pbch, al=al, mstop_tables=tables, mstop_bounds=bounds)


def _trace(res, ch=None, rntis=None):
    """Channel and RNTIs are kept only for a single-frame chunk, the case of the stop check."""
    extra = {} if ch is None else dict(ch=ch, rntis=rntis)
    return dict(**extra, mean=res.mean, norm=np.array(res.norm_trace, dtype=np.int32),
                end=np.array(res.end_trace, dtype=np.int32),
                acct=np.array(res.acct_trace, dtype=np.int32).reshape(-1, len(res.acct)),
                stats=np.array(res.stat_trace, dtype=np.int32).reshape(-1, 4),
                final=np.array(res.acct, dtype=np.int32), early=res.early)


def _signal_frames(k, e, esn0, frames, seed, pbch):
    """RNTIs of the chunk, then the payload, received samples and recovered channel of each frame."""
    rng = np.random.default_rng(seed)
    code = build_code(k, e)
    rntis = (TX_RNTI,) + tuple(int(v) for v in rng.integers(0, 0x10000, 7))
    for _ in range(frames):
        payload = random_payload(k - 24, rng)
        bits = pbch_transmit_bits(payload) if pbch else transmit_bits(payload, TX_RNTI, k, e)
        received = qpsk_channel(bits, esn0, rng)
        yield rntis, payload, received, rate_recover(code, quantize(received, figures_amplitude(esn0)))


def _found(matches, want, pbch):
    """A PBCH job is named by PBCH entries alone, so only its PBCH hypothesis is checked."""
    return [m for m in matches if m.pbch == pbch and (pbch or m.rnti_idx == 0) and m.payload == want]


def _signal_chunk(args):
    """Paired frames: float CA-SCL and the model on the same received samples."""
    k, e, esn0, frames, seed, paired, pbch = args
    code = build_code(k, e)
    rows = []
    for rntis, payload, received, ch in _signal_frames(k, e, esn0, frames, seed, pbch):
        ref = float_scl.decode(code, exact_llr(received, esn0), None if pbch else TX_RNTI) if paired else None
        res = decode(_job(k, e, ch, rntis, None, pbch=pbch), record_events=False, record_norm=True)
        want = sum(int(b) << i for i, b in enumerate(payload))
        hit = _found(res.matches, want, pbch)
        wrong = [m.margin for m in res.matches if not hit or m is not hit[0]]
        rows.append(dict(float_ok=(ref is not None and np.array_equal(ref, payload)) if paired else None, ok=bool(hit),
                         margin=hit[0].margin if hit else -1, wrong=wrong,
                         **_trace(res, ch if frames == 1 else None, rntis)))
    return rows


def _noise_frames(k, e, esn0, frames, seed):
    """Eight random RNTIs and the recovered channel of each noise-only frame of a chunk."""
    rng = np.random.default_rng(seed)
    code = build_code(k, e)
    for _ in range(frames):
        rntis = tuple(int(v) for v in rng.integers(0, 0x10000, 8))
        yield rntis, rate_recover(code, quantize(noise_only(e, esn0, rng), figures_amplitude(esn0)))


def _noise_chunk(args):
    k, e, esn0, frames, seed, _, pbch = args
    rows = []
    for rntis, ch in _noise_frames(k, e, esn0, frames, seed):
        res = decode(_job(k, e, ch, rntis, None, pbch=pbch), record_events=False, record_norm=True)
        rows.append(dict(margins=[m.margin for m in res.matches], **_trace(res, ch if frames == 1 else None, rntis)))
    return rows


def _adaptive_chunk(args, noise, margin_thresh):
    """Frames or noise-only decodes of a chunk through both passes of the adaptive list, with the
    reset stop tables and the gate at its reset entry. A noise-only decode that did not escalate
    is decoded once more with L = 8 for its list-off cycles, which otherwise are its second pass."""
    k, e, esn0, frames, seed, _, pbch = args
    al = e // 108
    gate = adaptive.gate_rule(adaptive.GATE_ENTRIES_RESET[mstop_table_index(al, k, MSTOP_BOUNDS_RESET)])
    settings = adaptive.Settings(et_enable=True, adaptive=True, margin_thresh=margin_thresh)
    if noise:
        source = ((rntis, None, ch) for rntis, ch in _noise_frames(k, e, esn0, frames, seed))
    else:
        source = ((rntis, sum(int(b) << i for i, b in enumerate(payload)), ch)
                  for rntis, payload, _, ch in _signal_frames(k, e, esn0, frames, seed, pbch))
    rows = []
    for rntis, want, ch in source:
        job = _job(k, e, ch, rntis, MSTOP_TABLES_RESET, al, pbch)
        res = adaptive.decode_job(job, settings, gate)
        row = dict(ok=want is not None and bool(_found(res.reported, want, pbch)), reported=len(res.reported),
                   escalated=res.escalated, passes=[adaptive.pass_cycles(r) for r in res.passes],
                   total=res.total_cycles)
        if noise:
            full = res.passes[1] if res.escalated else decode(job, record_events=False, list_size=LIST_SIZE)
            row["list_off"] = adaptive.pass_cycles(full)
        rows.append(row)
    return rows


def _alarm_chunk(args):
    """Noise-only decodes with the metric stop on: the margin of every match, and whether the stop fired."""
    k, e, esn0, frames, seed, tables, bounds = args
    rows = []
    for rntis, ch in _noise_frames(k, e, esn0, frames, seed):
        res = decode(_job(k, e, ch, rntis, tables, e // 108, bounds=bounds), record_events=False)
        rows.append((res.early_cause == "metric", [m.margin for m in res.matches]))
    return rows


def count_alarms(points, decodes, tables, bounds, log, workers=WORKERS, first=0, thresholds=range(0, 9), chunk=500):
    """False alarms of noise-only decodes shared by the DCI points, against MARGIN_THRESH. Each point's
    decodes are numbered from first on, so that later runs can add decodes of their own."""
    dci = [p for p in points if not p[4] and not p[5]]
    _, noise_seed = SEEDS["alarm"]
    jobs = []
    for index, (k, e, esn0, name, _, _) in enumerate(dci):
        share = decodes // len(dci) + (1 if index < decodes % len(dci) else 0)
        jobs += [(k, e, esn0, min(chunk, first + share - start), (noise_seed + index) * 100003 + start, tables,
                  bounds) for start in range(first, first + share, chunk)]
    with multiprocessing.Pool(workers) as pool:
        rows = [row for result in pool.map(_alarm_chunk, jobs) for row in result]
    margins = np.array([m for _, found in rows for m in found], dtype=np.int64)
    stopped = sum(stop for stop, _ in rows)
    log(f"{len(rows)} noise-only decodes over {', '.join(p[3] for p in dci)}, {stopped} ended by the metric "
        f"stop, {len(margins)} matches, margins {sorted(margins.tolist())}")
    for thresh in thresholds:
        log(f"MARGIN_THRESH {thresh}: {int((margins >= thresh).sum())} false alarms in {len(rows)}")
    return margins, len(rows)


def _split(pool, fn, k, e, esn0, frames, seed, paired=False, pbch=False, chunk=100):
    jobs = [(k, e, esn0, min(chunk, frames - start), seed * 100003 + start, paired, pbch)
            for start in range(0, frames, chunk)]
    return [row for rows in pool.map(fn, jobs) for row in rows]


def simulate(points, frames, noise, frame_set, log, paired=False, workers=WORKERS, seed_offset=0,
             chunks=(_signal_chunk, _noise_chunk), save=None):
    signal_seed, noise_seed = (seed + seed_offset for seed in SEEDS[frame_set])
    signal_chunk, noise_chunk = chunks
    data = []
    dci = [p for p in points if not p[4] and not p[5]] or points
    with multiprocessing.Pool(workers) as pool:
        for index, (k, e, esn0, name, pbch, extra) in enumerate(points):
            rows = _split(pool, signal_chunk, k, e, esn0, frames, signal_seed + index, paired, pbch)
            # the PBCH point and every extra point take as many noise-only decodes as one DCI point
            share = noise // len(dci) + (1 if index < noise % len(dci) else 0)
            noise_rows = _split(pool, noise_chunk, k, e, esn0, share, noise_seed + index, pbch=pbch)
            data.append(dict(k=k, e=e, esn0=esn0, name=name, pbch=pbch, extra=extra, signal=rows, noise=noise_rows,
                             seed_offset=seed_offset, noise_units=candidate.FIGURES_NOISE))
            log(f"{name}: {esn0:+.2f} dB, {frames} frames and {share} noise-only decodes simulated")
            if save:
                save(data)
    return data


class Point:
    """Per-frame arrays of one point for evaluating a stop table quickly."""

    def __init__(self, point, index, frame_set):
        code = build_code(point["k"], point["e"])
        self.name, self.n_log = point["name"], code.n_log
        self.data, self.order, self.frame_set, self.al = point, index, frame_set, point["e"] // 108
        self.pbch, self.extra = point.get("pbch", False), point.get("extra", False)
        self.k = point["k"]
        self.full = cycles.decode_cycles(_full_acct(code))
        sig = point["signal"]
        self.ok = np.array([r["ok"] for r in sig])
        self.float_ok = np.array([bool(r["float_ok"]) for r in sig]) if sig[0]["float_ok"] is not None else None
        self.margin = np.array([r["margin"] for r in sig])
        self.need = np.stack([self._need(r) for r in sig])

        # Noise-only decodes, every normalization of every decode in one array
        noise = point["noise"]
        self.noise_margins = [np.array(r["margins"], dtype=np.int64) for r in noise]
        self.noise_end = np.array([cycles.decode_cycles(r["final"], early=r["early"]) for r in noise])
        lengths = np.array([len(r["norm"]) for r in noise])
        assert lengths.min() > 0
        self.offsets = np.concatenate([[0], np.cumsum(lengths)[:-1]])
        self.norm = np.concatenate([r["norm"] for r in noise]).astype(np.int64)
        self.step = np.concatenate([self._steps(r) for r in noise])
        self.mean = np.repeat([r["mean"] for r in noise], lengths)
        self.at_stop = np.concatenate([cycles.stop_cycles(r["acct"]) for r in noise])
        self.index = np.arange(len(self.norm))

    def table_index(self, bounds):
        return mstop_table_index(self.al, self.k, bounds)

    def _steps(self, row):
        return np.array([mstop_step(int(end), self.n_log) for end in row["end"]], dtype=np.int64)

    def _need(self, row):
        """Smallest table entry of each step that does not stop the decode."""
        need = np.zeros(MSTOP_STEPS, dtype=np.int64)
        if len(row["norm"]):
            norm = row["norm"].astype(np.int64) << MSTOP_FRAC
            want = -(-norm // row["mean"]) if row["mean"] else np.where(norm > 0, MSTOP_ENTRY_MAX + 1, 0)
            np.maximum.at(need, self._steps(row), want)
        return need

    def lost(self, table, margin_thresh=0):
        lost = ~self.ok | (self.margin < margin_thresh)
        if table is not None:
            lost |= (self.need > np.asarray(table)[None, :]).any(axis=1)
        return lost

    def noise_figures(self, table, margin_thresh=0):
        """False alarms and each noise-only decode's share of a full decode's cycles."""
        if table is None:
            fired = np.zeros(len(self.noise_end), dtype=bool)
            used = self.noise_end
        else:
            limit = (np.asarray(table)[self.step] * self.mean) >> MSTOP_FRAC
            first = np.minimum.reduceat(np.where(self.norm > limit, self.index, len(self.norm)), self.offsets)
            fired = first < np.append(self.offsets[1:], len(self.norm))
            used = np.where(fired, self.at_stop[np.minimum(first, len(self.norm) - 1)], self.noise_end)
        alarms = sum(int((m >= margin_thresh).sum()) for m, f in zip(self.noise_margins, fired) if not f)
        return alarms, used / self.full


def _full_acct(code):
    job = DecodeJob(code.n_log, code.k, code.k - 24, code.info_mask, np.zeros(code.n, dtype=np.int64), fast=True)
    return np.array(decode(job, record_events=False).acct)


def fit_tables(points, bounds, log, extra=False):
    """Tune the table that every DCI point selects; the other tables keep their reset values."""
    from .et_study import Point as StudyPoint, tune_level
    tables = list(MSTOP_TABLES_RESET)
    fitted = {}
    for p in points:
        if p.pbch or (p.extra and not extra):
            continue
        index = p.table_index(bounds)
        if index in fitted:
            raise ValueError(f"{p.name} and {fitted[index]} select the same table")
        fitted[index] = p.name
        tables[index] = tune_level(StudyPoint(p.data), log)
    return tuple(tables)


def check_exact(points, tables, bounds, log, count=3):
    """Decode the first frame of a few chunks again with the stop on and compare with the evaluation
    from the recorded normalizations."""
    checked = stopped = 0
    for p in points:
        table = tables[p.table_index(bounds)]
        d = p.data
        signal_seed, noise_seed = (seed + d.get("seed_offset", 0) for seed in SEEDS[p.frame_set])
        for chunk in range(count):
            for fn, seed, kind in ((_signal_chunk, signal_seed, "signal"), (_noise_chunk, noise_seed, "noise")):
                if 100 * chunk >= len(d[kind]):
                    continue
                args = (d["k"], d["e"], d["esn0"], 1, (seed + p.order) * 100003 + 100 * chunk, False, p.pbch)
                row = fn(args)[0]
                stop = row["norm"].astype(np.int64) > (np.asarray(table)[p._steps(row)] * row["mean"] >> MSTOP_FRAC)
                recorded = (d["signal"] if kind == "signal" else d["noise"])[100 * chunk]
                assert np.array_equal(recorded["norm"], row["norm"]), f"{p.name}: {kind} frame not reproduced"
                job = _job(d["k"], d["e"], row["ch"], row["rntis"], tables, p.al, p.pbch, bounds)
                res = decode(job, record_events=False)
                want_stop = bool(stop.any())
                if (res.early_cause == "metric") != want_stop or (
                        want_stop and res.steps != int(np.argmax(stop)) + 1):
                    raise AssertionError(f"{p.name}: {kind} chunk {chunk} stops differently from the evaluation")
                checked += 1
                stopped += want_stop
    log(f"metric stop decoded again on {checked} frames and checked against the evaluation "
        f"({stopped} stopped by it)")


def report(points, tables, bounds, log, margin_thresh=0):
    """The mean cycle shares are over the DCI points, as the early-termination target is."""
    for p in points:
        table = tables[p.table_index(bounds)]
        base = p.lost(None, margin_thresh).mean()
        lost = p.lost(table, margin_thresh).mean()
        alarms, share = p.noise_figures(table, margin_thresh)
        paired = "" if p.float_ok is None else f"float CA-SCL {1 - p.float_ok.mean():.4f}, "
        log(f"{p.name}: {paired}model {base:.4f}, with the metric stop "
            f"{lost:.4f} over {len(p.ok)} frames; {len(share)} noise-only decodes, {alarms} false alarms, "
            f"cycle share {share.mean():.3f} (without the stop {p.noise_figures(None)[1].mean():.3f})")
    dci = [p for p in points if not p.pbch and not p.extra]
    if not dci:
        return
    groups = [("all noise-only DCI decodes", dci)]
    if any(p.extra for p in points):
        groups.append(("with the extra points", [p for p in points if not p.pbch]))
    for name, group in groups:
        figures = [p.noise_figures(tables[p.table_index(bounds)], margin_thresh) for p in group]
        shares = np.concatenate([f[1] for f in figures])
        log(f"{name}: mean cycle share {shares.mean():.3f}, {sum(f[0] for f in figures)} false alarms in "
            f"{len(shares)}")
    shared = np.concatenate([p.noise_figures(MSTOP_TABLE_RESET)[1] for p in dci])
    log("single table of release 1.0 instead: " + ", ".join(f"{p.name} {p.lost(MSTOP_TABLE_RESET).mean():.4f}"
                                                          for p in dci) + f", mean cycle share {shared.mean():.3f}")


def report_adaptive(data, log):
    """Figures with the adaptive list on. The cycle shares are over a full L = 8 decode with early
    termination off, and the mean over the DCI points weighs every noise-only decode alike."""
    groups = {"dci": [], "all": []}
    for point in data:
        full = cycles.decode_cycles(_full_acct(build_code(point["k"], point["e"])))
        signal, noise = point["signal"], point["noise"]
        lost = sum(not r["ok"] for r in signal)
        alarms = sum(r["reported"] for r in noise)
        up = [r for r in signal if r["escalated"]]
        noise_up = [r for r in noise if r["escalated"]]
        share = np.array([r["total"] for r in noise]) / full
        share_off = np.array([r["list_off"] for r in noise]) / full

        def mean(rows, index):
            return f"{np.mean([r['passes'][index] for r in rows]):.1f}" if rows else "-"

        log(f"{point['name']}: list on {lost / len(signal):.4f} ({lost} of {len(signal)} frames), "
            f"{len(up)} escalated, mean cycles of a frame {np.mean([r['total'] for r in signal]):.1f}; "
            f"{len(noise)} noise-only decodes, {alarms} false alarms, {len(noise_up)} escalated, "
            f"cycle share {share.mean():.3f} (list off {share_off.mean():.3f})")
        log(f"{point['name']}: mean pass cycles, L = 2 {mean(signal, 0)} on frames and {mean(noise, 0)} on "
            f"noise, L = 8 {mean(up, 1)} on escalated frames and {mean(noise_up, 1)} on noise; full L = 8 "
            f"decode {full:.1f}")
        if not point.get("pbch"):
            groups["all"].append((share, share_off, alarms))
            if not point.get("extra"):
                groups["dci"].append((share, share_off, alarms))
    names = {"dci": "all noise-only DCI decodes", "all": "with the extra points"}
    for key, group in groups.items():
        if not group or (key == "all" and len(group) == len(groups["dci"])):
            continue
        share = np.concatenate([g[0] for g in group])
        share_off = np.concatenate([g[1] for g in group])
        log(f"{names[key]}: mean cycle share {share.mean():.3f} (list off {share_off.mean():.3f}), "
            f"{sum(g[2] for g in group)} false alarms in {len(share)}")


def run_adaptive(args, log, lines, start):
    """Frames and noise-only decodes of the point files through the adaptive list, saved after
    every point so that a stopped run keeps what it finished."""
    out = pathlib.Path(f"{args.out}_adaptive_{args.set}")
    out.parent.mkdir(parents=True, exist_ok=True)
    if args.rows:
        data = pickle.loads(pathlib.Path(args.rows).read_bytes())
        candidate.FIGURES_NOISE = data[0].get("noise_units", candidate.FIGURES_NOISE)
    else:
        points = read_points(args.points, None if args.no_pbch else args.pbch_points, args.extra_points)
        chunks = tuple(functools.partial(_adaptive_chunk, noise=noise, margin_thresh=args.margin_thresh)
                       for noise in (False, True))
        data = simulate(points, args.frames, args.noise, args.set, log, False, args.workers, args.seed_offset,
                        chunks, lambda done: out.with_suffix(".pkl").write_bytes(pickle.dumps(done)))
    log(f"adaptive list on: first pass L = {adaptive.FIRST_LIST}, reset stop tables, class boundaries "
        + " ".join(str(v) for v in MSTOP_BOUNDS_RESET) + f", gate rule {adaptive.GATE_RULE} with its reset "
        f"entries, MARGIN_THRESH {args.margin_thresh}")
    report_adaptive(data, log)
    log(f"run time {time.time() - start:.0f} s on {args.workers} workers")
    out.with_suffix(".json").write_text(json.dumps(dict(log=lines), indent=1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--noise", type=int, default=20000)
    parser.add_argument("--set", choices=tuple(SEEDS), default="report")
    parser.add_argument("--out", default="build/model/figures")
    parser.add_argument("--rows", help="reuse the frames saved by an earlier run")
    parser.add_argument("--tune", action="store_true", help="tune the stop table on these frames")
    parser.add_argument("--points", default=str(POINTS_FILE), help="operating points file")
    parser.add_argument("--extra-points", nargs="*", default=[str(LEVEL_POINTS_FILE)],
                        help="more DCI points, simulated after the others and left out of the cycle-share mix")
    parser.add_argument("--tables", help="take the stop tables and class boundaries from the output of an earlier run")
    parser.add_argument("--bounds", type=int, nargs=3, help="class boundaries B1 B2 B3 instead of the reset values")
    parser.add_argument("--tune-extra", action="store_true", help="tune the tables of the extra points as well")
    parser.add_argument("--margin-thresh", type=int, default=0, help="MARGIN_THRESH of the figures")
    parser.add_argument("--alarms", type=int, help="only count the false alarms of this many noise-only decodes "
                        "with the stop on, shared by the DCI points, from seeds of their own")
    parser.add_argument("--alarm-first", type=int, default=0, help="number of each point's first decode, "
                        "a multiple of 500")
    parser.add_argument("--paired", action="store_true", help="also run the floating-point decoder on each frame")
    parser.add_argument("--pbch-points", default=str(PBCH_POINTS_FILE), help="PBCH operating point file")
    parser.add_argument("--no-pbch", action="store_true", help="leave the PBCH point out")
    parser.add_argument("--workers", type=int, default=WORKERS)
    parser.add_argument("--seed-offset", type=int, default=0, help="added to the set's signal and noise seeds")
    parser.add_argument("--noise-units", type=float, help="noise level of the demodulator's gain control in soft-bit "
                        "units, instead of the model's")
    parser.add_argument("--adaptive", action="store_true", help="decode with the adaptive list on, the gate and "
                        "stop tables at their reset values")
    args = parser.parse_args()
    if args.adaptive and (args.paired or args.tune or args.tables or args.bounds or args.alarms):
        parser.error("--adaptive takes the reset tables and gate, and no --paired, --tune, --tables, --bounds "
                     "or --alarms")
    if args.noise_units:
        candidate.FIGURES_NOISE = args.noise_units
    start = time.time()
    lines = []

    def log(text):
        print(text, flush=True)
        lines.append(text)

    if args.adaptive:
        run_adaptive(args, log, lines, start)
        return

    out = pathlib.Path(args.out + f"_{args.set}")
    out.parent.mkdir(parents=True, exist_ok=True)
    if args.alarms:
        saved = json.loads(pathlib.Path(args.tables).read_text()) if args.tables else {}
        tables = tuple(tuple(t) for t in saved.get("tables", MSTOP_TABLES_RESET))
        bounds = tuple(saved.get("bounds", MSTOP_BOUNDS_RESET))
        points = read_points(args.points, None, ())
        margins, decodes = count_alarms(points, args.alarms, tables, bounds, log, args.workers, args.alarm_first)
        log(f"run time {time.time() - start:.0f} s on {args.workers} workers")
        out = pathlib.Path(args.out + f"_alarms_{args.alarm_first}")
        out.with_suffix(".json").write_text(json.dumps(dict(log=lines, margins=margins.tolist(), decodes=decodes,
                                                            noise_units=candidate.FIGURES_NOISE), indent=1))
        return
    if args.rows:
        data = pickle.loads(pathlib.Path(args.rows).read_bytes())
        candidate.FIGURES_NOISE = data[0].get("noise_units", candidate.FIGURES_NOISE)
    else:
        points = read_points(args.points, None if args.no_pbch else args.pbch_points, args.extra_points)
        data = simulate(points, args.frames, args.noise, args.set, log, args.paired, args.workers, args.seed_offset)
        out.with_suffix(".pkl").write_bytes(pickle.dumps(data))
    points = [Point(p, index, args.set) for index, p in enumerate(data)]
    if args.tables:
        saved = json.loads(pathlib.Path(args.tables).read_text())
        tables = tuple(tuple(t) for t in saved["tables"])
        bounds = tuple(saved["bounds"])
    else:
        bounds = tuple(args.bounds) if args.bounds else MSTOP_BOUNDS_RESET
        tables = fit_tables(points, bounds, log, args.tune_extra) if args.tune else MSTOP_TABLES_RESET
    log("class boundaries " + " ".join(str(v) for v in bounds))
    for index, table in enumerate(tables):
        log(f"AL{MSTOP_LEVELS[index // MSTOP_CODE_CLASSES]} class {index % MSTOP_CODE_CLASSES} table "
            + " ".join(str(v) for v in table))
    check_exact(points, tables, bounds, log)
    report(points, tables, bounds, log, args.margin_thresh)
    log(f"run time {time.time() - start:.0f} s on {args.workers} workers")
    out.with_suffix(".json").write_text(json.dumps(dict(log=lines, tables=tables, bounds=bounds), indent=1))


if __name__ == "__main__":
    main()
