#!/usr/bin/env python3
"""Builds and runs the self-checking testbenches under dv/ and prints one summary line."""
import argparse
import concurrent.futures as cf
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"


def read_list(path):
    if not path.exists():
        return []
    lines = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            lines.append(line)
    return lines


def discover(selected):
    lists = (sorted((ROOT / "dv" / "unit").glob("*/files.f")) + sorted((ROOT / "dv").glob("top/files.f"))
             + sorted((ROOT / "dv" / "top").glob("*/files.f")))
    benches = []
    for bench in lists:
        name = bench_name(bench.parent)
        if selected and not any(name.endswith(s) for s in selected):
            continue
        benches.append(bench.parent)
    return benches


def bench_name(bench):
    return bench.relative_to(ROOT / "dv").as_posix()


def top_module(bench):
    named = read_list(bench / "top")
    return named[0] if named else "tb_" + bench.name


def build(bench, build_root, jobs, prepare=True):
    # Flat output folders, since a bench folder may hold another bench
    out = build_root / bench_name(bench).replace("/", "-")
    out.mkdir(parents=True, exist_ok=True)

    # Inputs that a bench writes at test time, named in its prepare file
    log = out / "prepare.log"
    with open(log, "w") as fh:
        for line in read_list(bench / "prepare") if prepare else []:
            if subprocess.run(line, shell=True, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT).returncode:
                return False, out, log

    flags = read_list(bench / "flags")
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "-Wno-TIMESCALEMOD", "--x-assign", "unique", "--x-initial", "unique",
           "-O2", "-j", str(jobs), "-I" + str(ROOT / "rtl" / "include"),
           "-f", str(bench / "files.f"), "--top-module", top_module(bench),
           "-Mdir", str(out), "-o", "sim"] + flags
    log = out / "build.log"
    with open(log, "w") as fh:
        result = subprocess.run(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT)
    return result.returncode == 0, out, log


def run_one(bench, out, label, plusargs, timeout):
    log = out / f"run_{label}.log"
    cmd = [str(out / "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{abs(hash(label)) % 100000 + 1}"] + plusargs
    try:
        with open(log, "w") as fh:
            result = subprocess.run(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT, timeout=timeout)
        text = log.read_text(errors="replace")
        ok = result.returncode == 0 and PASS_MARK in text and "%Error" not in text
    except subprocess.TimeoutExpired:
        ok = False
        with open(log, "a") as fh:
            fh.write("\nwall-clock time-out\n")
    return ok, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("benches", nargs="*", help="bench names to run (default: all)")
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--first", type=int, default=0, help="run only the first N runs of each bench")
    args = parser.parse_args()

    known = set(read_list(ROOT / "dv" / "known_failures.txt"))
    build_root = pathlib.Path(args.build)
    benches = discover(args.benches)
    if not benches:
        print("no testbench found")
        print("0 passed, 1 failed")
        return 1

    runs = []
    with cf.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        built = list(pool.map(lambda b: (b,) + build(b, build_root, 2), benches))
    for bench, ok, out, log in built:
        name = bench_name(bench)
        if not ok:
            runs.append((name, None, False, log))
            continue
        lines = read_list(bench / "runs") or ["default"]
        if args.first:
            lines = lines[:args.first]
        for line in lines:
            label, *plusargs = line.split()
            runs.append((name, (bench, out, label, plusargs), None, None))

    results = []
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for name, spec, ok, log in runs:
            if spec is None:
                results.append((name + ":build", ok, log))
                continue
            bench, out, label, plusargs = spec
            futures[pool.submit(run_one, bench, out, label, plusargs, args.timeout)] = f"{name}:{label}"
        for fut in cf.as_completed(futures):
            ok, log = fut.result()
            results.append((futures[fut], ok, log))

    passed = failed = known_failed = 0
    for test, ok, log in sorted(results):
        if ok:
            passed += 1
            status = "PASS"
        elif test in known:
            known_failed += 1
            status = "KNOWN FAILURE"
        else:
            failed += 1
            status = "FAIL"
        print(f"{status:14s} {test}  ({os.path.relpath(log, ROOT)})")
    for test in sorted(known) if not args.benches else []:
        if test not in {r[0] for r in results}:
            print(f"{'FAIL':14s} {test}  (listed as a known failure but not run)")
            failed += 1
    print(f"known failures (listed in dv/known_failures.txt): {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
