"""Stop-rule study: noise-only cycle share against block errors for each family of early-termination rule."""
import argparse
import json
import pathlib
import pickle
import time

import numpy as np

from . import cycles
from .code import build_code
from .decoder import MSTOP_ENTRY_MAX, mstop_step
from .figures import ACCURACY_LIMIT, WORKERS, read_points, simulate


class Point:
    """Per-normalization statistics of one point, signal and noise-only decodes in flat arrays."""

    def __init__(self, point):
        code = build_code(point["k"], point["e"])
        self.name, self.n_log = point["name"], code.n_log
        self.full = cycles.decode_cycles(cycles.full_acct(point["k"], point["e"]))
        sig, noise = point["signal"], point["noise"]
        self.ok = np.array([r["ok"] for r in sig])
        self.sig = self._flatten(sig)
        self.noise = self._flatten(noise)
        self.noise_matches = np.array([len(r["margins"]) for r in noise])
        self.noise_end = np.array([cycles.decode_cycles(r["final"], early=r["early"]) for r in noise])
        self.noise["at_stop"] = np.concatenate([cycles.stop_cycles(r["acct"]) for r in noise])

    def _flatten(self, rows):
        lengths = np.array([len(r["norm"]) for r in rows])
        out = dict(lengths=lengths, offsets=np.concatenate([[0], np.cumsum(lengths)[:-1]]),
                   frame=np.repeat(np.arange(len(rows)), lengths))
        out["norm"] = np.concatenate([r["norm"] for r in rows]).astype(np.int64)
        out["step"] = np.concatenate([[mstop_step(int(x), self.n_log) for x in r["end"]] for r in rows]).astype(
            np.int64)
        out["mean"] = np.repeat([r["mean"] for r in rows], lengths).astype(np.int64)
        stats = np.concatenate([r["stats"] for r in rows]).astype(np.int64)
        out["pen"], out["mag"], out["unmarked"], out["live"] = stats.T
        out["pos"] = np.concatenate([r["end"] for r in rows]).astype(np.int64)
        return out


# Rule components: a score per normalization, stop when it exceeds the entry of its column
def _metric(d, n_log):
    return d["norm"] * 16.0 / np.maximum(d["mean"], 1), d["step"]


def _metric_raw(d, n_log):
    return d["norm"].astype(float), d["step"]


def _ratio(mag_min, per_step):
    def score(d, n_log):
        value = np.where(d["mag"] >= mag_min, d["pen"] / np.maximum(d["mag"], 1), -1.0)
        return value, d["step"] if per_step else np.zeros_like(d["step"])
    return score


def _ratio_metric(mag_min, per_step):
    def score(d, n_log):
        value = np.where(d["mag"] >= mag_min, d["norm"] / np.maximum(d["mag"], 1), -1.0)
        return value, d["step"] if per_step else np.zeros_like(d["step"])
    return score


def _gap(per_step):
    def score(d, n_log):
        return d["unmarked"].astype(float), d["step"] if per_step else np.zeros_like(d["step"])
    return score


def _gap_mean(d, n_log):
    return d["unmarked"] * 16.0 / np.maximum(d["mean"], 1), d["step"]


FAMILIES = {
    "metric": [_metric],
    "metric_raw": [_metric_raw],
    "ratio": [_ratio(256, False)],
    "ratio_step": [_ratio(128, True)],
    "ratio_metric": [_ratio_metric(256, False)],
    "ratio_metric_step": [_ratio_metric(128, True)],
    "gap": [_gap(False)],
    "gap_step": [_gap(True)],
    "gap_mean": [_gap_mean],
    "metric+gap": [_metric, _gap(True)],
    "ratio+gap": [_ratio(256, False), _gap(True)],
    "ratio_step+gap": [_ratio(128, True), _gap(True)],
    "metric+ratio": [_metric, _ratio(256, False)],
    "metric+ratio+gap": [_metric, _ratio(256, False), _gap(True)],
}
STEPS = 16


class Rule:
    """Columns of one family on one point: per-frame needs of the signal frames, noise scores."""

    def __init__(self, point, family):
        self.point = point
        needs, scores, cols = [], [], []
        for index, component in enumerate(family):
            value, step = component(point.sig, point.n_log)
            need = np.full((len(point.ok), STEPS), -np.inf)
            np.maximum.at(need, (point.sig["frame"], step), value)
            needs.append(need)
            value, step = component(point.noise, point.n_log)
            scores.append(value)
            cols.append(step + STEPS * index)
        self.need = np.concatenate(needs, axis=1)
        self.score = np.stack(scores)
        self.col = np.stack(cols)
        self.width = STEPS * len(family)
        self.index = np.arange(len(point.noise["norm"]))
        self.stop_next = np.append(point.noise["offsets"][1:], len(self.index))

    def lost(self, table):
        return ~self.point.ok | (self.need > table[None, :]).any(axis=1)

    def noise(self, table):
        """Share of a full decode's cycles of each noise-only decode, and which decodes stopped."""
        p = self.point
        fire = (self.score > table[self.col]).any(axis=0)
        first = np.minimum.reduceat(np.where(fire, self.index, len(self.index)), p.noise["offsets"])
        fired = first < self.stop_next
        used = np.where(fired, p.noise["at_stop"][np.minimum(first, len(self.index) - 1)], p.noise_end)
        return used / p.full, fired


def fit(rules, budgets, select):
    """Greedy fit shared by the given rules: every entry at the largest need of the frames kept,
    then frames given up one column at a time where that saves the most noise-only cycles."""
    width = rules[0].width
    kept = [r.point.ok & s for r, s in zip(rules, select)]
    spent = [0] * len(rules)

    def table_of(kept):
        need = np.concatenate([r.need[k] for r, k in zip(rules, kept)])
        table = need.max(axis=0) if len(need) else np.full(width, -np.inf)
        return np.where(np.isfinite(table), table, np.inf)

    def share(table):
        return float(np.mean(np.concatenate([r.noise(table)[0] for r in rules])))

    table = table_of(kept)
    current = share(table)
    while True:
        best = None
        for j in range(width):
            if not np.isfinite(table[j]):
                continue
            trial = [k & ~(r.need[:, j] >= table[j]) for r, k in zip(rules, kept)]
            cost = [int(k.sum() - t.sum()) for k, t in zip(kept, trial)]
            if not sum(cost) or any(s + c > b for s, c, b in zip(spent, cost, budgets)):
                continue
            candidate = table_of(trial)
            gain = (current - share(candidate)) / sum(cost)
            if best is None or gain > best[0]:
                best = (gain, trial, cost, candidate)
        if best is None or best[0] <= 0:
            return table
        _, kept, cost, table = best
        spent = [s + c for s, c in zip(spent, cost)]
        current = share(table)


def raise_table(table, margin):
    """Raise every entry by margin/64 of its value, and never below the entry of an earlier step."""
    table = np.asarray(table, dtype=float)
    out = table.copy()
    for start in range(0, len(out), STEPS):
        block = table[start:start + STEPS]
        finite = np.isfinite(block)
        raised = np.maximum.accumulate(np.where(finite, block * (64 + margin) / 64.0, -np.inf))
        out[start:start + STEPS] = np.where(finite, raised, block)
    return out


def curve(points, family, added, shared, margins=(0,), rules=None):
    """Fit on the even frames with each point allowed `added` extra block errors, raise the entries
    by each margin and check on the odd ones."""
    rules = rules or [Rule(p, FAMILIES[family]) for p in points]
    even = [np.arange(len(p.ok)) % 2 == 0 for p in points]
    budgets = [int(added * e.sum()) for e in even]
    if shared:
        tables = [fit(rules, budgets, even)] * len(rules)
    else:
        tables = [fit([r], [b], [e]) for r, b, e in zip(rules, budgets, even)]
    results = []
    for margin in margins:
        out = []
        raised = [raise_table(t, margin) for t in tables]
        for r, t, e in zip(rules, raised, even):
            share, fired = r.noise(t)
            alarms = int((r.point.noise_matches * ~fired).sum())
            out.append(dict(bler=float(r.lost(t)[~e].mean()), base=float((~r.point.ok)[~e].mean()),
                            share=float(share.mean()), alarms=alarms, shares=share))
        mix = float(np.mean(np.concatenate([o.pop("shares") for o in out])))
        results.append((margin, out, mix, raised))
    return results


def integer_table(table):
    """Metric-stop entries: rounded up, steps without a need take the next step's entry, clipped."""
    table = np.ceil(np.asarray(table, dtype=float))
    for j in reversed(range(STEPS - 1)):
        if not np.isfinite(table[j]) or table[j] <= 0:
            table[j] = table[j + 1]
    table = np.where(np.isfinite(table), table, MSTOP_ENTRY_MAX)
    return tuple(int(v) for v in np.minimum(np.maximum.accumulate(table), MSTOP_ENTRY_MAX))


def tune_level(point, log, margins=range(0, 17), cap=None):
    """One table, fitted on one point. The point may add what separates its own block error rate on
    the tuning frames from ACCURACY_LIMIT, and at most cap. The entries are raised by the smallest margin
    that keeps the added losses within that budget when fitted on the even frames and checked on the odd ones."""
    rule = Rule(point, [_metric])
    even = np.arange(len(point.ok)) % 2 == 0
    base = float((~point.ok).mean())
    allowed = max(0.0, ACCURACY_LIMIT - base)
    if cap is not None:
        allowed = min(allowed, cap)
    half = fit([rule], [int(allowed * even.sum())], [even])
    chosen = margins[-1]
    for margin in margins:
        table = np.array(integer_table(raise_table(half, margin)), dtype=float)
        added = float((rule.lost(table) & point.ok)[~even].mean())
        if added <= allowed:
            chosen = margin
            break
    table = integer_table(raise_table(fit([rule], [int(allowed * len(point.ok))], [np.ones_like(even)]), chosen))
    share = float(rule.noise(np.array(table, dtype=float))[0].mean())
    log(f"{point.name}: model {base:.4f} on {len(point.ok)} tuning frames, may add {allowed:.4f}, "
        f"margin {chosen}/64, noise-only share {share:.3f}")
    log("  table " + " ".join(str(v) for v in table))
    return table


# The three accuracy points, whose noise-only decodes make the cycle-share mix
ACCURACY_POINTS = ((36, 2), (80, 4), (164, 8))
SMALLEST_K = 36


def class_start(k, bounds):
    """Smallest K of the class of k: the largest boundary at or below k, or the smallest DCI K."""
    return max([SMALLEST_K] + [b for b in bounds if b <= k])


def fit_even(point, cap, margin):
    """Table fitted on the even frames of a point with its budget capped, raised by margin/64."""
    rule = Rule(point, [_metric])
    even = np.arange(len(point.ok)) % 2 == 0
    allowed = max(0.0, min(cap, ACCURACY_LIMIT - float((~point.ok).mean())))
    half = fit([rule], [int(allowed * even.sum())], [even])
    return np.array(integer_table(raise_table(half, margin)), dtype=float)


def class_curves(points, choices, caps, margins, log):
    """Noise-only cycle share of the accuracy points against their block errors on the odd frames, for
    each set of class boundaries. Each point takes the table fitted at the smallest K of its class."""
    rules = {key: Rule(p, [_metric]) for key, p in points.items()}
    fits = {}
    for cap in caps:
        for margin in margins:
            for key, p in points.items():
                fits[key, cap, margin] = fit_even(p, cap, margin)
            for bounds in choices:
                starts = [(class_start(k, bounds), al) for k, al in ACCURACY_POINTS]
                if any(s not in points for s in starts) or any(a not in points for a in ACCURACY_POINTS):
                    log(f"bounds {bounds}: no tuning frames for {[s for s in starts if s not in points]}")
                    continue
                lost, shares = [], []
                for key, start in zip(ACCURACY_POINTS, starts):
                    rule, table = rules[key], fits[start, cap, margin]
                    odd = np.arange(len(rule.point.ok)) % 2 == 1
                    lost.append(float(rule.lost(table)[odd].mean()))
                    shares.append(rule.noise(table)[0])
                mix = float(np.concatenate(shares).mean())
                log(f"bounds {bounds[0]:3d} {bounds[1]:3d} {bounds[2]:3d} cap {100 * cap:.2f}% m{margin:<2d} "
                    f"mix {100 * mix:4.1f}% | " + " | ".join(
                        f"K = {k}, AL{al}: {100 * b:.2f}% {100 * sh.mean():4.1f}%"
                        for (k, al), b, sh in zip(ACCURACY_POINTS, lost, shares)))
    return fits


MIN_SAVING = 0.005


def class_tables(points, bounds, cap, log, min_margin=0):
    """Reset set: every (level, class) table fitted at the smallest K of its class where tuning frames
    exist, the others at 4095. A class that holds no K of its level copies the class below it."""
    from .decoder import MSTOP_CODE_CLASSES, MSTOP_LEVELS, MSTOP_TABLE_OFF
    tables = []
    for al in MSTOP_LEVELS:
        starts = [SMALLEST_K] + sorted(bounds)
        for cls, start in enumerate(starts):
            if start > min(164, 108 * al) and cls:
                tables.append(tables[-1])
                log(f"AL{al} class {cls}: no K of this level, copies class {cls - 1}")
            elif (start, al) in points:
                log(f"AL{al} class {cls}:")
                point = points[start, al]
                table = tune_level(point, log, range(min_margin, 17), cap)
                # A table that saves no cycles at its own point only adds risk, so it never stops
                with_stop = float(Rule(point, [_metric]).noise(np.array(table, dtype=float))[0].mean())
                without = float(np.mean(point.noise_end / point.full))
                if with_stop > without - MIN_SAVING:
                    log(f"  saves {100 * (without - with_stop):.1f}% of the cycles, never stops instead")
                    table = MSTOP_TABLE_OFF
                tables.append(table)
            else:
                tables.append(MSTOP_TABLE_OFF)
                log(f"AL{al} class {cls}: no tuning frames at K = {start}, never stops")
    assert len(tables) == len(MSTOP_LEVELS) * MSTOP_CODE_CLASSES
    return tables


def study(points, log, added, margins):
    """Curves of every family on the tuning frames, per level and shared by every level."""
    for family in FAMILIES:
        rules = [Rule(p, FAMILIES[family]) for p in points]
        for shared in (False, True):
            for budget in added:
                for margin, out, mix, _ in curve(points, family, budget, shared, margins, rules):
                    log(f"{family:18s} {'shared' if shared else 'level':6s} +{100 * budget:.2f}% m{margin:<2d} "
                        f"mix {100 * mix:4.1f}% | " + " | ".join(
                            f"{100 * o['bler']:.2f}% {100 * o['share']:4.1f}% fa {o['alarms']}" for o in out))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=6000)
    parser.add_argument("--noise", type=int, default=3000, help="noise-only decodes a point")
    parser.add_argument("--workers", type=int, default=WORKERS)
    parser.add_argument("--rows", help="reuse the frames saved by an earlier run")
    parser.add_argument("--out", default="build/model/et_study")
    parser.add_argument("--added", default="0,0.1,0.2,0.3,0.5", help="added block errors in percent")
    parser.add_argument("--margins", default="0,1,2,4", help="raise of the fitted entries in 1/64")
    parser.add_argument("--class-rows", nargs="*", help="tuning frames saved by figures runs: curves of the class "
                        "boundaries and the tables by class instead")
    parser.add_argument("--choices", nargs="*", default=["56,80,164", "56,80,120", "80,120,164", "100,120,164",
                                                        "255,255,255"], help="class boundaries B1,B2,B3 to compare")
    parser.add_argument("--caps", default="0,0.1,0.2,0.3,1.25", help="caps of the added block errors in percent")
    parser.add_argument("--bounds", help="class boundaries B1,B2,B3 of the fitted reset set")
    parser.add_argument("--cap", type=float, default=1.25, help="cap of the added block errors of the reset set, %%")
    parser.add_argument("--min-margin", type=int, default=0, help="smallest raise of the reset set's entries, in 1/64")
    args = parser.parse_args()
    start = time.time()
    lines = []

    def log(text):
        print(text, flush=True)
        lines.append(text)

    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    if args.class_rows:
        points = {}
        for path in args.class_rows:
            for p in pickle.loads(pathlib.Path(path).read_bytes()):
                if not p.get("pbch"):
                    points[p["k"], p["e"] // 108] = Point(p)
        log("tuning frames at " + ", ".join(f"K = {k}, AL{al}" for k, al in sorted(points, key=lambda x: x[::-1])))
        choices = [tuple(int(v) for v in c.split(",")) for c in args.choices]
        class_curves(points, choices, [float(v) / 100 for v in args.caps.split(",")],
                     [int(v) for v in args.margins.split(",")], log)
        result = {}
        if args.bounds:
            bounds = tuple(int(v) for v in args.bounds.split(","))
            result = dict(bounds=bounds, tables=class_tables(points, bounds, args.cap / 100, log, args.min_margin))
        log(f"run time {time.time() - start:.0f} s")
        out.with_suffix(".json").write_text(json.dumps(dict(log=lines, **result), indent=1))
        return
    if args.rows:
        data = pickle.loads(pathlib.Path(args.rows).read_bytes())
    else:
        points = read_points(pbch_path=None)
        data = simulate(points, args.frames, args.noise * len(points), "tune", log, workers=args.workers)
        out.with_suffix(".pkl").write_bytes(pickle.dumps(data))
    points = [Point(p) for p in data]
    study(points, log, [float(v) / 100 for v in args.added.split(",")], [int(v) for v in args.margins.split(",")])
    for p in points:
        tune_level(p, log)
    log(f"run time {time.time() - start:.0f} s")
    out.with_suffix(".json").write_text(json.dumps(dict(log=lines), indent=1))


if __name__ == "__main__":
    main()
