#!/usr/bin/env python3
"""Random soak of the top level: fresh soak cases from the model, run on the top-level benches."""
import argparse
import collections
import concurrent.futures as cf
import os
import pathlib
import re
import subprocess
import sys
import time

import run_tests

ROOT = run_tests.ROOT

# Bench and the model build whose expected values its cases carry
BENCHES = {"top": "default", "top/no_et": "no_et", "top/one_engine": "one_engine", "top/no_al": "no_al"}


# Case name prefix of each kind of soak case
PREFIX = {"plain": "soak", "screen": "soak_screen"}


def generate(build, name, seed, folder, kind):
    """Writes the case of one seed, True if the model wrote it."""
    log = folder / f"gen_{name}.log"
    option = ["--screen"] if kind == "screen" else []
    with open(log, "w") as fh:
        result = subprocess.run([sys.executable, "-m", "dv.model.gen_top_cases", "--build", build,
                                 "--soak", str(seed), "--out", str(folder)] + option,
                                cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def soak_one(bench, out, build, kind, seed, folder, timeout):
    name = f"{PREFIX[kind]}{seed}"
    ok, log = generate(build, name, seed, folder, kind)
    if not ok:
        return ok, log
    case = folder / f"top_{name}.txt"
    return run_tests.run_one(bench, out, name, [f"+case={case}"], timeout)


def screen_points(log):
    """Hits of the testbench's pre-screen cover points in one run."""
    hits = collections.Counter()
    for line in log.read_text(errors="replace").splitlines():
        if line.startswith("cover: pre-screen points"):
            for point, count in re.findall(r"(\w+)=(\d+)", line):
                hits[point] += int(count)
    return hits


def screened_levels(case):
    """(carrier, AL code) of every job that a case expects screened."""
    found = collections.Counter()
    for line in case.read_text().splitlines():
        match = re.match(r"JOB \d+ \d+ S (\d+) \d+ (\d+) ", line)
        if match:
            found[(int(match[1]), int(match[2]))] += 1
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "soak"))
    parser.add_argument("--seeds", default="1-100", help="seeds of the default bench, e.g. 1-100")
    parser.add_argument("--option-seeds", default="1-30",
                        help="seeds of the no-early-termination, one-engine and no-adaptive-list benches")
    parser.add_argument("--screen-seeds", default="1-100", help="seeds of the default bench with the pre-screen")
    parser.add_argument("--screen-option-seeds", default="1-30",
                        help="seeds of the other benches with the pre-screen")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    sys.path.insert(0, str(ROOT))
    from dv.model.gen_top_cases import seed_list

    start = time.monotonic()
    build_root = pathlib.Path(args.build)
    texts = {("top", "plain"): args.seeds, ("top", "screen"): args.screen_seeds}
    for name in ("top/no_et", "top/one_engine", "top/no_al"):
        texts[(name, "plain")] = args.option_seeds
        texts[(name, "screen")] = args.screen_option_seeds
    plan = {run: seed_list(text) if text else [] for run, text in texts.items()}

    # One build at a time, each on all the jobs, so that no more than --jobs processes run
    run_tests.limit_builds(1)
    built = {}
    failures = []
    for name in BENCHES:
        if not plan[(name, "plain")] and not plan[(name, "screen")]:
            continue
        ok, out, log = run_tests.build(ROOT / "dv" / name, build_root, args.jobs, "off", prepare=False)
        if not ok:
            failures.append((f"{name}:build", log))
            continue
        built[name] = out

    results = {run: [0, 0] for run, seeds in plan.items() if run[0] in built and seeds}
    screened = collections.Counter()
    points = collections.Counter()
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for name, kind in results:
            folder = build_root / "cases" / BENCHES[name]
            folder.mkdir(parents=True, exist_ok=True)
            for seed in plan[(name, kind)]:
                fut = pool.submit(soak_one, ROOT / "dv" / name, built[name], BENCHES[name], kind, seed, folder,
                                  args.timeout)
                futures[fut] = (name, kind, seed, folder)
        for fut in cf.as_completed(futures):
            name, kind, seed, folder = futures[fut]
            ok, log = fut.result()
            results[(name, kind)][0 if ok else 1] += 1
            if not ok:
                failures.append((f"{name}:{PREFIX[kind]}{seed}", log))
            elif kind == "screen":
                screened += screened_levels(folder / f"top_{PREFIX[kind]}{seed}.txt")
                points.update(screen_points(log))

    for (name, kind), (passed, failed) in results.items():
        print(f"{name} {kind}: {passed} passed, {failed} failed, seeds {texts[(name, kind)]}")
    if screened:
        missing = [f"{c}/AL{1 << al}" for c in range(4) for al in range(5) if not screened[(c, al)]]
        print(f"screened jobs in passed cases: {sum(screened.values())}, "
              f"carrier and level without one: {', '.join(missing) or 'none'}")
        print("pre-screen cover points in passed cases: " + " ".join(f"{k}={v}" for k, v in sorted(points.items())))
    for test, log in sorted(failures):
        print(f"FAIL  {test}  ({os.path.relpath(log, ROOT)})")
    print(f"soak: {sum(p for p, _ in results.values())} passed, {len(failures)} failed "
          f"in {time.monotonic() - start:.0f} s")
    return 1 if failures or not built else 0


if __name__ == "__main__":
    sys.exit(main())
