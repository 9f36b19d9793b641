#!/usr/bin/env python3
"""Accuracy, false-alarm, early-termination and pre-screen figures of the RTL (make figures)."""
import argparse
import concurrent.futures as cf
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "scripts"))

import run_tests  # noqa: E402
from dv.model import gen_figures  # noqa: E402

# Targets of the requirements
BLER_TARGET = 0.0125
ALARM_RATE = 1e-4
ET_TARGET = 0.40

TOP_BENCH = ROOT / "dv" / "top" / "figures"
ENGINE_BENCH = ROOT / "dv" / "unit" / "engine_figures"
SIGNAL_RE = re.compile(r"^figures: signal point (\d+) frames (\d+) errors (\d+) wrong (\d+)$")
NOISE_RE = re.compile(r"^figures: noise point (\d+) decodes (\d+) false_alarms (\d+) detected (\d+) early (\d+)$")
CYCLES_RE = re.compile(r"^figures: cycles k (\d+) n (\d+) off jobs (\d+) early (\d+) rtl (\d+) own (\d+) "
                       r"on jobs (\d+) early (\d+) rtl (\d+) own (\d+)$")
PASSES_RE = re.compile(r"^passes job=\d+ N=\d+ E=\d+ K=(\d+) escalated=([01]) first=(\d+) \(L=(\d)\) second=(\d+) "
                       r"total=(\d+)$", re.M)
SCREENED_RE = re.compile(r"^figures: screened point (\d+) frames (\d+) noise (\d+)$")
SCREEN_RE = re.compile(r"^figures: screen point (\d+) candidates (\d+) screened (\d+) kept (\d+) on (\d+) off (\d+)$")
ADAPTIVE_RE = re.compile(r"^figures: adaptive point (\d+) (signal|noise) jobs (\d+) early (\d+) escalated (\d+) "
                         r"cycles (\d+) short (\d+) (\d+) (\d+) full (\d+) (\d+) (\d+)$")
HEX = r"([0-9a-f]{32})"
DESC_RE = re.compile(rf"descriptor \d+ not expected: {HEX} {HEX} {HEX} {HEX}")
EXPECTED_RE = re.compile(rf"^\s+job (\d+) used (\d): {HEX} {HEX} {HEX} {HEX}", re.M)


def simulate(sim, log, plusargs, timeout):
    if sim is None:
        text = log.read_text(errors="replace") if log.exists() else ""
        return run_tests.PASS_MARK in text and "%Error" not in text, text
    cmd = [str(sim), "+verilator+rand+reset+2", "+verilator+seed+1"] + plusargs
    try:
        with open(log, "w") as fh:
            result = subprocess.run(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT, timeout=timeout)
        text = log.read_text(errors="replace")
        ok = result.returncode == 0 and run_tests.PASS_MARK in text and "%Error" not in text
    except subprocess.TimeoutExpired:
        text, ok = f"wall-clock time-out after {timeout} s", False
    return ok, text


def engine_block(path, job):
    """Lines of job number job (0 first) of an engine vector file."""
    blocks, block = [], []
    for line in pathlib.Path(path).read_text().splitlines():
        if line.startswith("#"):
            continue
        block.append(line)
        if line == "END":
            blocks.append(block)
            block = []
    return blocks[job] if job < len(blocks) else []


def short_case(chunk, files, bench, text):
    """Stimulus, expected and seen values of a failed run, as far as its log names them."""
    lines = [f"  chunk {chunk.name}, seed {chunk.seed}, {bench} run on {files[bench]}"]
    tail = [t for t in text.splitlines() if t.strip() and not t.startswith("- ") and not EXPECTED_RE.match(t)][-8:]
    lines += ["  log: " + t for t in tail]
    if bench == "top":
        frames = set(re.findall(r"slot (\d+) entry (\d+)", text))
        for beats in DESC_RE.findall(text):
            beat0 = int(beats[0], 16)
            slot, entry = beat0 & 0xFFFF, (beat0 >> 16) & 0x3F
            frames.add((str(slot), str(entry)))
            lines.append(f"  seen descriptor of slot {slot} entry {entry}: {' '.join(beats)}")
            for job, used, *want in EXPECTED_RE.findall(text):
                if int(want[0], 16) & 0x3FFFFF == beat0 & 0x3FFFFF:
                    lines.append(f"  expected for that entry (job {job}): {' '.join(want)}")
        for slot, entry in sorted(frames)[:4]:
            for row in files["truth"].read_text().splitlines():
                if row.startswith(f"FRAME {slot} {entry} "):
                    lines.append(f"  transmitted: {row} (soft bits in the CCE lines of slot {slot})")
    else:
        for job in sorted({int(j) for j in re.findall(r"job (\d+)", text)})[:2]:
            setting = "on" if job % 2 == 0 else "off"
            lines.append(f"  engine job {job}: noise-only candidate {job // 2}, early termination {setting}, "
                         f"expected:")
            lines += ["    " + row[:160] for row in engine_block(files["engine"], job)]
    return "\n".join(lines)


def adaptive_line(chunk, text):
    """The list-on engine run of a chunk as one figures line: jobs, early ends, escalations, the
    cycles of all jobs, then count, sum and maximum of the L = 2 passes and of the L = 8 passes.
    The passes must add up to the cycles field that the testbench summed."""
    sums = [m for m in (CYCLES_RE.match(t) for t in text.splitlines()) if m]
    jobs = early = summed = 0
    for m in sums:
        counts = [int(v) for v in m.groups()]
        if counts[2]:
            raise ValueError(f"chunk {chunk.name}: list-on run with jobs of early termination off")
        jobs, early, summed = jobs + counts[6], early + counts[7], summed + counts[8]
    passes = {2: [0, 0, 0], 8: [0, 0, 0]}
    escalated = total = 0
    lines = PASSES_RE.findall(text)
    for _, up, first, size, second, cycles in lines:
        first, second, cycles = int(first), int(second), int(cycles)
        if up == "1":
            escalated += 1
            lengths = ((2, first), (8, second))
        else:
            lengths = ((int(size), first),)
        for size, length in lengths:
            row = passes[size]
            passes[size] = [row[0] + 1, row[1] + length, max(row[2], length)]
        total += cycles
    count = len(lines)
    if count != jobs or total != summed:
        raise ValueError(f"chunk {chunk.name}: {count} pass lines of {total} cycles against {jobs} jobs of {summed}")
    kind = "noise" if chunk.noise else "signal"
    return (f"figures: adaptive point {chunk.segments[0][0]} {kind} jobs {jobs} early {early} escalated {escalated} "
            f"cycles {total} short {' '.join(map(str, passes[2]))} full {' '.join(map(str, passes[8]))}")


def screen_lines(chunk, points, frames, top_lines, engine_text):
    """The screen's figures lines of a chunk. The screened counts that the top-level testbench
    took from the status records must equal those of the truth file, and the cycle sums of the
    join must equal those that the engine testbench printed."""
    counts = gen_figures.screen_counts(frames)
    for line in top_lines:
        if m := SCREENED_RE.match(line):
            p, signal, noise = (int(v) for v in m.groups())
            row = counts.get(p, [0, 0, 0, 0])
            if (signal, noise) != (row[1], row[3]):
                raise ValueError(f"chunk {chunk.name} point {p}: {signal} frames and {noise} noise-only candidates "
                                 f"screened in the records, {row[1]} and {row[3]} in the truth file")
    if engine_text is None:
        return []
    sums = {}
    for m in (CYCLES_RE.match(t) for t in engine_text.splitlines()):
        if m:
            values = [int(v) for v in m.groups()]
            sums[values[0]] = (values[4], values[8])
    tally = gen_figures.screen_cycles(frames, engine_text, {p: point.k for p, point in enumerate(points)})
    lines = []
    for p, (count, screened, kept, on, off) in sorted(tally.items()):
        if sums.get(points[p].k) != (off, on):
            raise ValueError(f"chunk {chunk.name} point {p}: {on} and {off} cycles joined, the engine testbench "
                             f"summed {sums.get(points[p].k)} (off, on)")
        lines.append(f"figures: screen point {p} candidates {count} screened {screened} kept {kept} on {on} off {off}")
    return lines


def run_chunk(chunk, args, points, sims, deadline):
    if time.time() > deadline:
        return chunk, None, [], ""
    out = pathlib.Path(args.build) / "runs"
    cmd = [sys.executable, "-m", "dv.model.gen_figures", "--points", args.points, "--pbch-points", args.pbch_points,
           "--out", str(out), "--chunk", chunk.name, "--noise", str(args.noise), "--pbch-noise", str(args.pbch_noise),
           "--screen", args.screen]
    if args.no_pbch:
        cmd.append("--no-pbch")
    if args.only:
        cmd += ["--only", args.only]
    if args.frames:
        cmd += ["--frames", str(args.frames)]
    if args.adaptive:
        cmd.append("--adaptive")
    if args.from_logs:
        gen = subprocess.CompletedProcess(cmd, 0)
    else:
        gen = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if gen.returncode:
        return chunk, False, [], f"  chunk {chunk.name}: generator failed\n{gen.stdout}{gen.stderr}"
    files = dict(top=out / f"{chunk.name}.txt", truth=out / f"{chunk.name}_truth.txt",
                 engine=out / f"{chunk.name}_engine.txt")
    ok, text = simulate(sims["top"], out / f"{chunk.name}_top.log",
                        [f"+case={files['top']}", f"+truth={files['truth']}"], args.timeout)
    found = [t for t in text.splitlines() if t.startswith("figures:")]
    if not ok:
        return chunk, False, found, short_case(chunk, files, "top", text)
    engine_text = None
    if chunk.noise:
        # Every decode's cycles are printed, so that the screened candidates can be left out
        ok, engine_text = simulate(sims["engine"], out / f"{chunk.name}_engine.log",
                                   [f"+vectors={files['engine']}", "+serial", "+print_cycles", f"+seed={chunk.seed}"],
                                   args.timeout)
        found += [t for t in engine_text.splitlines() if t.startswith("figures:")]
        if not ok:
            return chunk, False, found, short_case(chunk, files, "engine", engine_text)
    try:
        frames = gen_figures.truth_frames(files["truth"].read_text())
        found += screen_lines(chunk, points, frames, found, engine_text)
    except ValueError as error:
        return chunk, False, found, f"  {error}"
    if args.adaptive:
        files["engine"] = out / f"{chunk.name}_engine_al.txt"
        ok, text = simulate(sims["engine"], out / f"{chunk.name}_engine_al.log",
                            [f"+vectors={files['engine']}", "+serial", "+print_cycles", f"+seed={chunk.seed}"],
                            args.timeout)
        if not ok:
            return chunk, False, found, short_case(chunk, files, "engine", text)
        found.append(adaptive_line(chunk, text))
    return chunk, True, found, ""


def verdict(met):
    return "met" if met else "MISSED"


def report(points, chunks, results, log, adaptive_list=False, screen=True):
    signal = {p: [0, 0, 0] for p in range(len(points))}
    noise = {p: [0, 0, 0, 0] for p in range(len(points))}
    screened = {p: [0, 0] for p in range(len(points))}
    joined = {p: [0] * 5 for p in range(len(points))}
    cycles = {}
    listed = {}
    for _, _, lines, _ in results:
        for line in lines:
            if m := SIGNAL_RE.match(line):
                p, *counts = (int(v) for v in m.groups())
                signal[p] = [a + b for a, b in zip(signal[p], counts)]
            elif m := NOISE_RE.match(line):
                p, *counts = (int(v) for v in m.groups())
                noise[p] = [a + b for a, b in zip(noise[p], counts)]
            elif m := SCREENED_RE.match(line):
                p, *counts = (int(v) for v in m.groups())
                screened[p] = [a + b for a, b in zip(screened[p], counts)]
            elif m := SCREEN_RE.match(line):
                p, *counts = (int(v) for v in m.groups())
                joined[p] = [a + b for a, b in zip(joined[p], counts)]
            elif m := CYCLES_RE.match(line):
                k, n, *counts = (int(v) for v in m.groups())
                old = cycles.get(k, [0] * 8)
                cycles[k] = [a + b for a, b in zip(old, counts)]
            elif m := ADAPTIVE_RE.match(line):
                p, kind, *counts = m.groups()
                counts = [int(v) for v in counts]
                old = listed.get((int(p), kind), [0] * 10)
                new = [a + b for a, b in zip(old, counts)]
                # maxima of the two kinds of pass
                new[6], new[9] = max(old[6], counts[6]), max(old[9], counts[9])
                listed[(int(p), kind)] = new
            else:
                raise ValueError(f"unparsed figures line: {line}")

    met = True
    settings = "CTRL.AL_ENABLE set, other registers" if adaptive_list else "registers"
    if not screen:
        settings = settings.replace("registers", "CTRL.SCREEN_ENABLE cleared, other registers", 1)
    log(f"Accuracy (top level, default build, {settings} at reset values; a frame is right when its DCI or "
        "PBCH is reported once with its kind, RNTI and payload and nothing else is reported for it"
        + (", so a screened frame is an error)" if screen else ")"))
    for p, point in enumerate(points):
        frames, errors, wrong = signal[p]
        seeds = sorted(c.seed for c in chunks if not c.noise and c.segments[0][0] == p)
        if not frames:
            log(f"  {point.label()}: no frame decoded")
            met = False
            continue
        rate = errors / frames
        met &= rate <= BLER_TARGET
        log(f"  {point.label()}: {errors} block errors in {frames} frames = {100 * rate:.2f}% "
            f"(floating-point CA-SCL {100 * point.float_bler:.2f}%, target 1.25%: {verdict(rate <= BLER_TARGET)}), "
            f"{wrong} wrong {'PBCHs' if point.pbch else 'DCIs'} reported, {screened[p][0]} frames screened, "
            f"seeds {seeds[0]} to {seeds[-1]}")

    # DCI decodes are judged together, and the PBCH decodes on their own
    for pbch in (False, True):
        kind = [p for p, point in enumerate(points) if point.pbch == pbch]
        if not kind:
            continue
        decodes = sum(noise[p][0] for p in kind)
        alarms = sum(noise[p][1] for p in kind)
        limit = int(decodes * ALARM_RATE)
        what = "PBCH entries" if pbch else "eight RNTIs per carrier"
        decoded = decodes - sum(screened[p][1] for p in kind)
        log(f"False alarms (top level, {what}, MARGIN_THRESH at reset{settings_note(adaptive_list, screen)}): "
            f"{alarms} in {decodes} noise-only candidates, {decoded} of them decoded by an engine "
            f"(target at most {limit}: {verdict(decodes > 0 and alarms <= limit)})")
        met &= decodes > 0 and alarms <= limit
    for p, point in enumerate(points):
        count, found, detected, early = noise[p]
        seeds = sorted(c.seed for c in chunks if c.noise and c.segments[0][0] == p)
        log(f"  {point.label()}: {found} in {count}, {count - screened[p][1]} decoded, status records {detected} "
            f"detected and {early} terminated early, seeds {seeds[0] if seeds else '-'} to "
            f"{seeds[-1] if seeds else '-'}")

    log(f"Early termination{' with the adaptive list off' if adaptive_list else ''} (engine testbench on the "
        "same noise-only candidates, every one decoded as with the screen off, default build, MSTOP_TABLE at "
        "reset; decode cycles with early termination on over off, from the engine's cycles field, with the "
        "testbench's own load-to-done count in brackets)")
    # With the list on, the list-off ratio is shown for comparison and the target is judged on the list
    judged = met
    total = [0, 0, 0, 0]
    for p, point in enumerate(points):
        row = cycles.get(point.k)
        if row is None or not row[0] or not row[4]:
            log(f"  {point.label()}: no decode cycles")
            met = False
            continue
        off_jobs, off_early, off_rtl, off_own, on_jobs, on_early, on_rtl, on_own = row
        ratio = (on_rtl / on_jobs) / (off_rtl / off_jobs)
        own = (on_own / on_jobs) / (off_own / off_jobs)
        # The 40% target is a DCI figure, so the PBCH point is shown beside it and left out of the mix
        target = "no target" if point.pbch else f"target 40%: {verdict(ratio <= ET_TARGET)}"
        log(f"  {point.label()}: {on_jobs} decodes, {on_early} ended early, mean {on_rtl / on_jobs:.1f} "
            f"cycles against {off_rtl / off_jobs:.1f} = {100 * ratio:.1f}% ({100 * own:.1f}%), {target}")
        if not point.pbch:
            total = [total[0] + on_rtl, total[1] + off_rtl, total[2] + on_own, total[3] + off_own]
    if total[1]:
        ratio = total[0] / total[1]
        met &= ratio <= ET_TARGET
        log(f"  mix of the DCI points: {100 * ratio:.1f}% ({100 * total[2] / total[3]:.1f}%), "
            f"target 40%: {verdict(ratio <= ET_TARGET)}")
    screen_ok = report_screen(points, screened, joined, log, screen)
    met &= screen_ok
    if adaptive_list:
        met = report_adaptive(points, cycles, listed, log) and judged and screen_ok
    return met


def report_screen(points, screened, joined, log, screen):
    """Screened candidates, and the noise-only cycles with early termination and the screen on
    against a decode with early termination off. The figure has no target of its own, since the
    40% target is judged with the screen off."""
    if not screen:
        frames = sum(row[0] for row in screened.values())
        empty = sum(row[1] for row in screened.values())
        log(f"Pre-screen off (CTRL.SCREEN_ENABLE cleared): {frames} frames and {empty} noise-only candidates "
            "screened")
        return frames == 0 and empty == 0
    log("Pre-screen (top level and engine testbench, CTRL.SCREEN_ENABLE and SCREEN_THRESH at reset; noise-only "
        "cycles with early termination and the screen on, a screened candidate taking none, over a decode "
        "with early termination off, and in brackets the same with the screen off)")
    total = [0, 0, 0]
    complete = True
    for p, point in enumerate(points):
        count, empty, kept, on, off = joined[p]
        frames = screened[p][0]
        if not count or not off or empty != screened[p][1]:
            log(f"  {point.label()}: {frames} frames screened, no joined noise-only cycles")
            complete = False
            continue
        log(f"  {point.label()}: {frames} frames screened, {empty} of {count} noise-only candidates screened = "
            f"{100 * empty / count:.1f}%, mean {kept / count:.1f} cycles against {off / count:.1f} = "
            f"{100 * kept / off:.1f}% ({100 * on / off:.1f}%), no target")
        if not point.pbch:
            total = [total[0] + kept, total[1] + on, total[2] + off]
    if total[2]:
        log(f"  mix of the DCI points: {100 * total[0] / total[2]:.1f}% ({100 * total[1] / total[2]:.1f}%)")
    return complete


def settings_note(adaptive_list, screen=True):
    notes = ", adaptive list on, gate entries at reset" if adaptive_list else ""
    return notes + (", screen on at SCREEN_THRESH reset" if screen else ", screen off")


def pass_text(count, total, longest):
    return f"mean {total / count:.1f} max {longest}" if count else "none"


def report_adaptive(points, cycles, listed, log):
    """Noise-only cycles with the list on against a full L = 8 decode with early termination off,
    and the cycles of each kind of pass."""
    met = True
    log("Adaptive list (engine testbench on the same candidates, list on, early termination, MSTOP_TABLE and "
        "GATE_THRESH at reset; noise-only cycles of both passes over a decode with L = 8 and early termination "
        "off, from the engine's cycles field)")
    total = [0, 0]
    for p, point in enumerate(points):
        row = listed.get((p, "noise"))
        off = cycles.get(point.k)
        if not row or not off or not off[0]:
            log(f"  {point.label()}: no list-on noise-only decodes")
            met = False
            continue
        jobs, early, escalated, used = row[:4]
        if jobs != off[0]:
            raise ValueError(f"point {p}: {jobs} list-on noise-only decodes against {off[0]} with the list off")
        ratio = used / off[2]
        target = "no target" if point.pbch else f"target 40%: {verdict(ratio <= ET_TARGET)}"
        log(f"  {point.label()}: {jobs} decodes, {escalated} escalated, {early} ended early, mean "
            f"{used / jobs:.1f} cycles against {off[2] / off[0]:.1f} = {100 * ratio:.1f}% "
            f"(list off {100 * off[6] / off[2]:.1f}%), {target}")
        if not point.pbch:
            total = [total[0] + used, total[1] + off[2]]
    if total[1]:
        ratio = total[0] / total[1]
        met &= ratio <= ET_TARGET
        off_on = sum(cycles[pt.k][6] for pt in points if not pt.pbch and pt.k in cycles)
        log(f"  mix of the DCI points: {100 * ratio:.1f}% (list off {100 * off_on / total[1]:.1f}%), "
            f"target 40%: {verdict(ratio <= ET_TARGET)}")
    else:
        met = False

    log("Cycles a job with the list on (engine testbench, cycles field; the L = 2 pass includes the gate and "
        "the restart when the job escalates)")
    for p, point in enumerate(points):
        for kind, what in (("signal", "frames"), ("noise", "noise-only decodes")):
            row = listed.get((p, kind))
            if not row:
                log(f"  {point.label()}, {what}: none")
                continue
            jobs, early, escalated, used, short, short_sum, short_max, full, full_sum, full_max = row
            log(f"  {point.label()}, {what}: {jobs} jobs, {escalated} escalated, mean {used / jobs:.1f} cycles, "
                f"L = 2 pass {pass_text(short, short_sum, short_max)}, L = 8 pass {pass_text(full, full_sum, full_max)}")
    return met


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--points", default=str(gen_figures.POINTS_FILE), help="operating points file")
    parser.add_argument("--build", default=str(ROOT / "build" / "figures"))
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--frames", type=int, help="frames a point instead of the points file's")
    parser.add_argument("--noise", type=int, default=gen_figures.NOISE_DECODES)
    parser.add_argument("--pbch-points", default=str(gen_figures.PBCH_POINTS_FILE), help="PBCH operating point file")
    parser.add_argument("--pbch-noise", type=int, default=gen_figures.PBCH_NOISE_DECODES)
    parser.add_argument("--no-pbch", action="store_true", help="DCI points only")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds a simulation may take")
    parser.add_argument("--adaptive", action="store_true", help="adaptive list enabled (CTRL.AL_ENABLE = 1)")
    parser.add_argument("--screen", choices=("on", "off"), default="on",
                        help="CCE-energy pre-screen (CTRL.SCREEN_ENABLE), on as after reset")
    parser.add_argument("--only", help="DCI points of the points file to run, as K,AL pairs, e.g. \"100,4\"")
    parser.add_argument("--stop-after", type=int, help="seconds after which no further chunk is started")
    parser.add_argument("--from-logs", action="store_true",
                        help="report from the logs of an earlier run in the build folder, simulating nothing")
    args = parser.parse_args()
    start = time.time()
    deadline = start + args.stop_after if args.stop_after else float("inf")

    def log(text):
        print(text, flush=True)

    only = gen_figures.point_list(args.only) if args.only else None
    points = gen_figures.read_points(args.points, None if args.no_pbch else args.pbch_points, only)
    chunks = gen_figures.plan(points, args.frames, args.noise, pbch_noise=args.pbch_noise)
    build = pathlib.Path(args.build)
    log(f"operating points from {args.points}:")
    for p, point in enumerate(points):
        log(f"  point {p}: {point.label()}, floating-point CA-SCL {100 * point.float_bler:.2f}%")
    log(f"{len(chunks)} chunks of at most {gen_figures.CHUNK_FRAMES} candidates, {args.jobs} at a time"
        + (", adaptive list on" if args.adaptive else "") + f", screen {args.screen}")

    sims = {}
    for name, bench in () if args.from_logs else (("top", TOP_BENCH), ("engine", ENGINE_BENCH)):
        ok, out, build_log = run_tests.build(bench, build / "sim", min(args.jobs, 2), prepare=False)
        if not ok:
            log(f"build of {run_tests.bench_name(bench)} failed, see {build_log}")
            return 1
        sims[name] = out / "sim"

    # Chunk c of every point and kind runs before chunk c + 1 of any, so a stopped run leaves
    # every figure with a share of its candidates
    order = sorted(chunks, key=lambda c: int(c.name.rsplit("_c", 1)[1]))
    results, skipped = [], []
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_chunk, chunk, args, points, sims if sims else dict(top=None, engine=None), deadline)
                   for chunk in order]
        for future in cf.as_completed(futures):
            chunk, ok, lines, failure = future.result()
            if ok is None:
                skipped.append(chunk)
                continue
            results.append((chunk, ok, lines, failure))
            log(f"{'PASS' if ok else 'FAIL'} {chunk.name} (seed {chunk.seed}, {time.time() - start:.0f} s)")
            if failure:
                log(failure)

    failed = [r for r in results if not r[1]]
    log(f"runs: {len(results) - len(failed)} passed, {len(failed)} failed, every decode compared with the model")
    if skipped:
        log(f"stopped after {args.stop_after} s: {len(skipped)} chunks not run "
            f"({', '.join(sorted(c.name for c in skipped))}), so the figures below cover part of the plan")
    ran = [c for c in chunks if c not in skipped]
    met = report(points, ran, [r for r in results if r[1]], log, args.adaptive, args.screen == "on")
    log(f"run time {time.time() - start:.0f} s with {args.jobs} jobs")
    if failed:
        log("figures FAILED: a run did not match the model")
        return 1
    if skipped:
        log("figures INCOMPLETE: the run was stopped")
        return 1
    if not met:
        log("figures FAILED: a target is missed")
        return 1
    log("figures PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
