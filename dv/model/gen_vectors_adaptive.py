"""Writes dv/tests/cases/engine_adaptive.txt, the engine vectors of jobs with the adaptive list, and
the same jobs as the builds without early termination (engine_adaptive_no_et.txt) and without the
adaptive list (engine_adaptive_no_al.txt) decode them."""
import argparse
import dataclasses
import pathlib

import numpy as np

from . import adaptive
from .candidate import PBCH_E, PBCH_K
from .code import MODE_REPEAT, Code
from .decoder import (LEAF, MSTOP_ENTRY_MAX, MSTOP_FRAC, MSTOP_STEPS, PM_MAX,
                      MSTOP_TABLE_RESET, RATE0, RATE1, REP, SPC, SPLIT, classify)
from .gen_vectors import AL_E, make_job, pair_jobs
from .vectors import engine_block

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
GENERATOR = "dv/model/gen_vectors_adaptive.py"


@dataclasses.dataclass
class Case:
    job: object
    settings: adaptive.Settings
    gate: int


def run(case, early_term=True, adaptive_list=True):
    """Both passes of a case. A build without early termination or without the adaptive list latches
    the enable but never acts on it."""
    settings = case.settings
    if not early_term:
        settings = dataclasses.replace(settings, et_enable=False)
    if not adaptive_list:
        settings = dataclasses.replace(settings, adaptive=False)
    return adaptive.decode_job(case.job, settings, adaptive.gate_rule(case.gate), record_events=False)


def block(case, res):
    last = res.last
    lines = engine_block(case.job, last)
    lines.insert(1, f"AL {int(case.settings.adaptive)} {case.settings.margin_thresh} {case.gate:03x} "
                    f"{int(res.escalated)} {res.list_sizes[-1]}")
    return lines


def node_kinds(job):
    """Kinds of the nodes that the fast build visits in a job's code tree."""
    mask = tuple(bool(b) for b in job.info_mask)
    n = len(mask)
    kinds = set()

    def walk(start, size):
        kind = classify(mask[start:start + size], True, n)
        if kind == LEAF:
            kinds.add("info" if mask[start] else "frozen")
        elif kind != SPLIT:
            kinds.add(kind)
        else:
            walk(start, size // 2)
            walk(start + size // 2, size // 2)

    walk(0, n)
    return kinds


def scattered_code(rng, k, n_log):
    """A mask with its information bits scattered at random, which leaves single bits for the
    fast build to decide one by one."""
    n = 1 << n_log
    info = set(int(q) for q in rng.choice(n, k, replace=False))
    return Code(k, n, n_log, MODE_REPEAT, tuple(q in info for q in range(n)))


def first_pass(job, settings):
    """First pass of a job that no match ends."""
    return adaptive.decode_job(job, dataclasses.replace(settings, margin_thresh=PM_MAX + 1),
                               adaptive.gate_never, record_events=False).last


def gate_entry_at(job, settings):
    """Smallest gate entry whose limit reaches the first pass's unnormalized best metric."""
    first = first_pass(job, settings)
    best = adaptive.unnormalized_best(first)
    if first.mean == 0:
        return None
    entry = -(-(best << MSTOP_FRAC) // first.mean)
    if entry < 1 or entry >= MSTOP_ENTRY_MAX:
        return None
    assert adaptive.gate_limit(entry, first.mean) >= best > adaptive.gate_limit(entry - 1, first.mean)
    return entry


def cases(seed):
    rng = np.random.default_rng(seed)
    out = []
    on = adaptive.Settings(et_enable=True, adaptive=True, margin_thresh=0)
    off_et = adaptive.Settings(et_enable=False, adaptive=True, margin_thresh=0)

    def add(job, settings, gate=MSTOP_ENTRY_MAX):
        out.append(Case(dataclasses.replace(job, fast=True, et_enable=settings.et_enable), settings, gate))

    # First pass stands: every node kind at L = 2, with the gate closed (entry 0)
    for al, k in ((1, 36), (2, 47), (4, 100), (8, 164), (16, 60), (4, 140)):
        add(make_job(rng, k, AL_E[al], valid=int(rng.integers(1, 256)) | 1, tx_index=0), on, 0)
    for al, k, esn0 in ((1, 36, 1.0), (2, 94, -1.0), (4, 36, -5.0), (8, 164, -4.5), (4, 100, -3.5)):
        add(make_job(rng, k, AL_E[al], kind="noisy", esn0=esn0, tx_index=int(rng.integers(0, 8))), on, 0)
    for al, k in ((1, 36), (2, 48), (4, 94), (8, 164), (16, 100)):
        add(make_job(rng, k, AL_E[al], kind="noise", esn0=0.0), on, 0)
        add(make_job(rng, k, AL_E[al], kind="noise", esn0=0.0), off_et, 0)
    for k, n_log in ((28, 5), (36, 6), (48, 6), (60, 7)):
        code = scattered_code(rng, k, n_log)
        for kind in ("clean", "noise"):
            add(make_job(rng, k, code.e, kind=kind, esn0=0.0, code=code), on, 0)
    for k in (28, 31):
        add(make_job(rng, k, 32, kind="noisy", esn0=1.0), off_et, 0)

    # All candidate metrics tie: the zero PBCH codeword stands with margin 0, a zero DCI escalates
    add(make_job(rng, PBCH_K, PBCH_E, kind="zero", valid=0, dci=False, pbch=True), on, 0)
    add(make_job(rng, 36, AL_E[4], kind="zero"), off_et, 0)
    add(make_job(rng, 28, 30, kind="zero"), on, 0)

    # Metric stop in the first pass, then the gate as for any other miss
    flat = (0x100,) * MSTOP_STEPS
    for al, k in ((1, 36), (4, 94), (8, 164)):
        job = make_job(rng, k, AL_E[al], kind="noise", esn0=0.0, mstop=flat)
        add(job, on)
    add(make_job(rng, 80, AL_E[4], kind="noise", esn0=0.0, mstop=MSTOP_TABLE_RESET), on)

    # Escalation with the gate open, a threshold that refuses matches, and a first pass that misses
    for al, k, esn0, thresh in ((2, 36, -3.6, 0), (4, 80, -3.2, 0), (8, 164, -2.9, 0), (1, 36, 2.0, 4095),
                                (2, 94, 0.0, 4095), (4, 48, -5.5, 0), (16, 36, -11.0, 0), (8, 100, -6.0, 0)):
        job = make_job(rng, k, AL_E[al], kind="noisy", esn0=esn0, tx_index=int(rng.integers(0, 8)))
        add(job, dataclasses.replace(on, margin_thresh=thresh))
        add(job, dataclasses.replace(off_et, margin_thresh=thresh))
    for al, k in ((1, 36), (2, 60), (4, 140), (8, 36)):
        add(make_job(rng, k, AL_E[al], kind="noise", esn0=0.0), off_et)
        add(make_job(rng, k, AL_E[al], kind="noise", esn0=0.0), on)

    # Margin thresholds around a first pass's own margin
    for al, k in ((1, 48), (2, 36), (4, 60)):
        job = make_job(rng, k, AL_E[al], kind="noisy", esn0=-1.0, tx_index=int(rng.integers(0, 8)))
        first = adaptive.decode_job(job, on, adaptive.gate_never).last
        for m in first.matches[:1]:
            for thresh in (m.margin, m.margin + 1):
                add(job, dataclasses.replace(on, margin_thresh=thresh), 0)
                add(job, dataclasses.replace(on, margin_thresh=thresh))

    # Gate entries on either side of the first pass's best metric
    for al, k, kind in ((1, 36, "noise"), (2, 48, "noise"), (4, 100, "noisy"), (8, 164, "noise"),
                        (16, 36, "noise")):
        for settings in (on, off_et):
            job = make_job(rng, k, AL_E[al], kind=kind, esn0=-5.0 if kind == "noisy" else 0.0)
            entry = gate_entry_at(dataclasses.replace(job, fast=True, et_enable=settings.et_enable), settings)
            if entry is not None:
                add(job, settings, entry)
                add(job, settings, entry - 1)

    # Mean channel magnitude 0 with a best metric of at least 1: entry 4095 escalates, 4094 does not
    found = 0
    while found < 2:
        job = make_job(rng, 48, AL_E[4], kind="noise", esn0=0.0)
        ch = np.zeros_like(job.ch)
        spots = rng.choice(len(ch), int(rng.integers(20, 60)), replace=False)
        ch[spots] = rng.choice((-3, -2, -1, 1, 2, 3), len(spots))
        job = dataclasses.replace(job, ch=ch, fast=True)
        settings = (off_et, on)[found]
        first = first_pass(job, settings)
        if first.mean == 0 and adaptive.unnormalized_best(first) >= 1 and not first.matches:
            for entry in (MSTOP_ENTRY_MAX, MSTOP_ENTRY_MAX - 1):
                add(job, settings, entry)
            found += 1

    # 16 U equal to entry x mean: the entry at the limit escalates and the one below does not
    found = 0
    while found < 3:
        al, k = ((1, 36), (4, 94), (8, 164))[found]
        job = dataclasses.replace(make_job(rng, k, AL_E[al], kind="noise", esn0=0.0), fast=True)
        first = first_pass(job, off_et)
        best = adaptive.unnormalized_best(first)
        if first.matches or first.mean == 0 or (best << MSTOP_FRAC) % first.mean:
            continue
        entry = (best << MSTOP_FRAC) // first.mean
        if 1 <= entry < MSTOP_ENTRY_MAX:
            assert entry * first.mean == best << MSTOP_FRAC
            add(job, off_et, entry)
            add(job, off_et, entry - 1)
            found += 1

    # The adaptive list off, mixed in
    off = adaptive.Settings(et_enable=True, adaptive=False, margin_thresh=0)
    for al, k, kind in ((2, 36, "noisy"), (4, 80, "noise"), (8, 164, "clean"), (1, 60, "noise")):
        add(make_job(rng, k, AL_E[al], kind=kind, esn0=-3.0), off)
        add(make_job(rng, k, AL_E[al], kind=kind, esn0=-3.0), dataclasses.replace(off, et_enable=False,
                                                                                    margin_thresh=20))
    return out


def pair_cases(seed):
    """Pair codes with the adaptive list on. The first pass stands (gate entry 0), and the noise-only
    jobs are decoded once more with the gate open, so that their second pass runs too."""
    out = []
    for job in pair_jobs(seed):
        settings = adaptive.Settings(et_enable=job.et_enable, adaptive=True, margin_thresh=0)
        out.append(Case(job, settings, 0))
        if not job.et_enable and job.rnti_valid and job.ch.any():
            out.append(Case(job, settings, MSTOP_ENTRY_MAX))
    return out


def check_kinds(items):
    """Every node kind must be decided in some first pass that stands, with and without early termination."""
    seen = set()
    for case, res in items:
        if case.settings.adaptive and not res.escalated:
            seen |= node_kinds(case.job)
    want = {"info", "frozen", RATE0, RATE1, REP, SPC}
    if not want <= seen:
        raise RuntimeError(f"node kinds not decided at L = 2: {sorted(want - seen)}")


def check_ties(items):
    """Some first pass that stands must see the four candidates of a list of 2 tie and still report
    a match, so that the engine's survivors are judged by the match's path as well as by its list."""
    if not any(case.settings.adaptive and not res.escalated and res.passes[0].tie16 and res.reported
               for case, res in items):
        raise RuntimeError("no first pass that stands with four equal metrics and a match")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(CASES))
    args = parser.parse_args()
    jobs = cases(seed=27)
    items = [(case, run(case)) for case in jobs]
    check_kinds(items)
    check_ties(items)
    lines = [f"# generated by {GENERATOR} (fast-node build, adaptive list on and off)"]
    for case, res in items:
        lines += block(case, res)
    path = pathlib.Path(args.out) / "engine_adaptive.txt"
    path.write_text("\n".join(lines) + "\n")

    lines = [f"# generated by {GENERATOR} (fast-node build without early termination, adaptive list on and off)"]
    for case in jobs:
        lines += block(case, run(case, early_term=False))
    (pathlib.Path(args.out) / "engine_adaptive_no_et.txt").write_text("\n".join(lines) + "\n")

    lines = [f"# generated by {GENERATOR} (fast-node build without the adaptive list)"]
    for case in jobs:
        lines += block(case, run(case, adaptive_list=False))
    (pathlib.Path(args.out) / "engine_adaptive_no_al.txt").write_text("\n".join(lines) + "\n")

    lines = [f"# generated by {GENERATOR} (fast-node build, pair codes with the adaptive list on)"]
    for case in pair_cases(seed=9):
        lines += block(case, run(case))
    (pathlib.Path(args.out) / "engine_share_pairs.txt").write_text("\n".join(lines) + "\n")
    summary = {
        "jobs": len(items),
        "adaptive": sum(1 for c, _ in items if c.settings.adaptive),
        "escalated": sum(1 for _, r in items if r.escalated),
        "gated": sum(1 for _, r in items if r.gated),
        "first_stands": sum(1 for c, r in items if c.settings.adaptive and not r.escalated),
        "detected": sum(1 for _, r in items if r.reported),
        "early": sum(1 for _, r in items if r.last.early),
        "metric_stop_first": sum(1 for _, r in items if r.passes[0].early_cause == "metric"),
        "held_back_below_4095": sum(1 for c, r in items if r.gated and c.gate < MSTOP_ENTRY_MAX),
    }
    print(f"{path}: {summary}")


if __name__ == "__main__":
    main()
