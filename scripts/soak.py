#!/usr/bin/env python3
"""Random soak of the top level: fresh soak cases from the model, run on the top-level benches."""
import argparse
import concurrent.futures as cf
import os
import pathlib
import subprocess
import sys
import time

import run_tests

ROOT = run_tests.ROOT

# Bench and the model build whose expected values its cases carry
BENCHES = {"top": "default", "top/no_et": "no_et", "top/one_engine": "one_engine", "top/no_al": "no_al"}


def generate(build, seed, folder):
    """Writes the case of one seed, True if the model wrote it."""
    log = folder / f"gen_soak{seed}.log"
    with open(log, "w") as fh:
        result = subprocess.run([sys.executable, "-m", "dv.model.gen_top_cases", "--build", build,
                                 "--soak", str(seed), "--out", str(folder)],
                                cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def soak_one(bench, out, build, seed, folder, timeout):
    ok, log = generate(build, seed, folder)
    if not ok:
        return ok, log
    case = folder / f"top_soak{seed}.txt"
    return run_tests.run_one(bench, out, f"soak{seed}", [f"+case={case}"], timeout)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "soak"))
    parser.add_argument("--seeds", default="1-100", help="seeds of the default bench, e.g. 1-100")
    parser.add_argument("--option-seeds", default="1-30",
                        help="seeds of the no-early-termination, one-engine and no-adaptive-list benches")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    sys.path.insert(0, str(ROOT))
    from dv.model.gen_top_cases import seed_list

    start = time.monotonic()
    build_root = pathlib.Path(args.build)
    plan = {"top": seed_list(args.seeds) if args.seeds else []}
    for name in ("top/no_et", "top/one_engine", "top/no_al"):
        plan[name] = seed_list(args.option_seeds) if args.option_seeds else []

    # One build at a time, each on all the jobs, so that no more than --jobs processes run
    run_tests.limit_builds(1)
    built = {}
    failures = []
    for name, seeds in plan.items():
        if not seeds:
            continue
        ok, out, log = run_tests.build(ROOT / "dv" / name, build_root, args.jobs, "off", prepare=False)
        if not ok:
            failures.append((f"{name}:build", log))
            continue
        built[name] = out

    results = {name: [0, 0] for name in built}
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for name, out in built.items():
            folder = build_root / "cases" / BENCHES[name]
            folder.mkdir(parents=True, exist_ok=True)
            for seed in plan[name]:
                fut = pool.submit(soak_one, ROOT / "dv" / name, out, BENCHES[name], seed, folder, args.timeout)
                futures[fut] = (name, seed)
        for fut in cf.as_completed(futures):
            name, seed = futures[fut]
            ok, log = fut.result()
            results[name][0 if ok else 1] += 1
            if not ok:
                failures.append((f"{name}:soak{seed}", log))

    for name, (passed, failed) in results.items():
        print(f"{name}: {passed} passed, {failed} failed, seeds {args.seeds if name == 'top' else args.option_seeds}")
    for test, log in sorted(failures):
        print(f"FAIL  {test}  ({os.path.relpath(log, ROOT)})")
    print(f"soak: {sum(p for p, _ in results.values())} passed, {len(failures)} failed "
          f"in {time.monotonic() - start:.0f} s")
    return 1 if failures or not built else 0


if __name__ == "__main__":
    sys.exit(main())
