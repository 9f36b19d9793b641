#!/usr/bin/env python3
"""Builds and runs the self-checking testbenches under dv/ and prints one summary line."""
import argparse
import concurrent.futures as cf
import os
import pathlib
import re
import subprocess
import sys
import threading
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"

# A bench that misses a cycle budget ends with one $fatal whose message starts with the
# marker, after every other check has passed. Verilator prints the $fatal and then its own
# $stop line on the same source line, and exits with 1.
BUDGET_MARK = "budget miss:"
FATAL_RE = re.compile(r"^\[\d+\] %Fatal: (?:\S*/)?([^/\s]+:\d+): Assertion failed in \S+: (.*)$")
STOP_RE = re.compile(r"^%Error: (?:\S*/)?([^/\s]+:\d+): Verilog \$stop$")
EXIT_RE = re.compile(r"^simulator exit code (-?\d+)$")

# A coverage build of a top-level bench takes up to about 5 GB while it compiles, so never
# more than three builds run at once, to stay within 24 GB. Above four cores one build runs
# per two cores. With two, two builds still run, because Verilator converts on one core and
# another build's compile then fills the other. Every build() waits for a slot, whoever
# calls it.
BUILD_LIMIT = 3
CORES = len(os.sched_getaffinity(0))

# Coverage settings: Verilator flags and the words of the build line
COVERAGE = {
    "on": (["--coverage-line", "--coverage-user"], "with coverage"),
    "points": (["--coverage-user"], "with cover points"),
    "off": ([], "without coverage"),
}


def build_limit(jobs):
    return max(min(jobs, 2), min(jobs // 2, BUILD_LIMIT))


build_slot_count = build_limit(CORES)
BUILD_SLOTS = threading.BoundedSemaphore(build_slot_count)


def limit_builds(jobs):
    """Resizes the build slots for a caller given fewer jobs than there are cores. Call it
    before the first build starts."""
    global build_slot_count, BUILD_SLOTS
    build_slot_count = build_limit(min(jobs, CORES))
    BUILD_SLOTS = threading.BoundedSemaphore(build_slot_count)


def outcome(ok, listed, known_cause):
    """Status of a test or check against dv/known_failures.txt. A listed one is a known
    failure only when known_cause says that it failed for its listed reason alone, and it
    fails the run when it passes, so that the list and the known issues are brought up to
    date with the fix."""
    if ok:
        return "UNEXPECTED PASS" if listed else "PASS"
    return "KNOWN FAILURE" if listed and known_cause else "FAIL"


def budget_miss_only(log):
    """Whether a failed run ended on its budget verdict and nothing else."""
    text = log.read_text(errors="replace") if log.exists() else ""
    lines = text.splitlines()
    errors = [line for line in lines if "%Error" in line or "%Fatal" in line]
    codes = [match[1] for match in map(EXIT_RE.match, lines) if match]
    if PASS_MARK in text or "wall-clock time-out" in text or codes != ["1"] or len(errors) != 2:
        return False
    fatal, stop = FATAL_RE.match(errors[0]), STOP_RE.match(errors[1])
    return bool(fatal and stop and fatal[2].startswith(BUDGET_MARK) and fatal[1] == stop[1])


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


def carries_coverage(bench):
    """The coverage a bench is built with under --coverage: on (lines, branches and cover
    points), points (cover points alone) or off. Every run is judged either way, and make
    coverage merges what the builds record."""
    setting = read_list(bench / "coverage") or ["on"]
    if len(setting) != 1 or setting[0] not in COVERAGE:
        raise SystemExit(f"{bench_name(bench)}/coverage: expected one of {', '.join(COVERAGE)}, "
                         f"found {' '.join(setting)}")
    return setting[0]


def build(bench, build_root, jobs, coverage="off", prepare=True):
    # Flat output folders, since a bench folder may hold another bench
    out = build_root / bench_name(bench).replace("/", "-")
    out.mkdir(parents=True, exist_ok=True)
    for stale in out.glob("coverage_*.dat"):
        stale.unlink()

    # Inputs that a bench writes at test time, named in its prepare file
    log = out / "prepare.log"
    with open(log, "w") as fh:
        for line in read_list(bench / "prepare") if prepare else []:
            if subprocess.run(line, shell=True, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT).returncode:
                return False, out, log

    # The C++ is compiled at -O1 rather than Verilator's -Os, which halves the compile of the
    # top-level coverage build and leaves the run times unchanged
    # An elaboration-time $error of the RTL (a parameter or map check) stops the build, as it
    # does in slang and Yosys, although the other warnings stay non-fatal
    flags = read_list(bench / "flags")
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Werror-USERERROR",
           "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD", "--x-assign", "unique", "--x-initial", "unique",
           "-O2", "-j", str(jobs), "-I" + str(ROOT / "rtl" / "include"),
           "-f", str(bench / "files.f"), "--top-module", top_module(bench),
           "-Mdir", str(out), "-o", "sim", "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1"] + flags
    coverage_flags, words = COVERAGE[coverage]
    cmd += coverage_flags
    log = out / "build.log"
    start = time.monotonic()
    with BUILD_SLOTS, open(log, "w") as fh:
        result = subprocess.run(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT)
    print(f"built {bench_name(bench)} {words} in {time.monotonic() - start:.0f} s", flush=True)
    return result.returncode == 0, out, log


def run_one(bench, out, label, plusargs, timeout, name=None):
    name = name or label
    log = out / f"run_{name}.log"
    # Every run writes its own coverage file, and a build without coverage writes none
    plusargs = plusargs + [f"+verilator+coverage+file+{out / f'coverage_{name}.dat'}"]
    start = time.monotonic()
    cmd = [str(out / "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{zlib.crc32(label.encode()) % 100000 + 1}"] + plusargs
    try:
        with open(log, "w") as fh:
            result = subprocess.run(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT, timeout=timeout)
        text = log.read_text(errors="replace")
        ok = result.returncode == 0 and PASS_MARK in text and "%Error" not in text
        with open(log, "a") as fh:
            fh.write(f"\nsimulator exit code {result.returncode}\n")
    except subprocess.TimeoutExpired:
        ok = False
        with open(log, "a") as fh:
            fh.write("\nwall-clock time-out\n")
    print(f"ran {bench_name(bench)}:{name} in {time.monotonic() - start:.0f} s", flush=True)
    return ok, log


def bench_runs(bench, first=0, only=()):
    """Label and plusargs of each run a bench lists, only the first ones when first is set and
    only the named ones when only is given."""
    lines = read_list(bench / "runs") or ["default"]
    if only:
        lines = [line for line in lines if line.split()[0] in only]
    if first:
        lines = lines[:first]
    return [(line.split()[0], line.split()[1:]) for line in lines]


def source_count(files):
    count = 0
    for line in read_list(files):
        if line.startswith("-f "):
            count += source_count(ROOT / line[3:].strip())
        else:
            count += 1
    return count


def cost(bench, coverage):
    """Rough build cost, to start the longest builds first. Line coverage triples the
    generated code, so those builds go first."""
    top_level = not bench_name(bench).startswith("unit/")
    return (coverage == "on", top_level, source_count(bench / "files.f"))


def schedule(benches, build_root, args):
    # Builds wait for their slots on threads of their own, so the runs of a built bench fill
    # the cores while the larger benches still build. The pool is no larger than the slots,
    # so the builds start in order of cost.
    results = []
    with (cf.ThreadPoolExecutor(max_workers=build_slot_count) as builder,
          cf.ThreadPoolExecutor(max_workers=args.jobs) as pool):
        futures = {}
        coverage = {bench: carries_coverage(bench) if args.coverage else "off" for bench in benches}
        for bench in sorted(benches, key=lambda b: cost(b, coverage[b]), reverse=True):
            futures[builder.submit(build, bench, build_root, 2, coverage[bench])] = ("build", bench)
        while futures:
            done, _ = cf.wait(futures, return_when=cf.FIRST_COMPLETED)
            for fut in done:
                kind, item = futures.pop(fut)
                if kind == "run":
                    ok, log = fut.result()
                    results.append((item, ok, log))
                    continue
                ok, out, log = fut.result()
                name = bench_name(item)
                if not ok:
                    results.append((name + ":build", False, log))
                    continue
                for label, plusargs in bench_runs(item, args.first, args.runs):
                    run = pool.submit(run_one, item, out, label, plusargs + args.plusargs, args.timeout)
                    futures[run] = ("run", f"{name}:{label}")
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("benches", nargs="*", help="bench names to run (default: all)")
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--jobs", type=int, default=CORES)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--first", type=int, default=0, help="run only the first N runs of each bench")
    parser.add_argument("--run", dest="runs", action="append", default=[],
                        help="run only the runs of this label in each bench (repeatable)")
    parser.add_argument("--coverage", action="store_true", help="build with line, branch and cover-point coverage")
    parser.add_argument("--plusarg", dest="plusargs", action="append", default=[], help="added to every run")
    args = parser.parse_args()

    limit_builds(args.jobs)
    known = set(read_list(ROOT / "dv" / "known_failures.txt"))
    build_root = pathlib.Path(args.build)
    benches = discover(args.benches)
    if not benches:
        print("no testbench found")
        print("0 passed, 1 failed")
        return 1

    results = schedule(benches, build_root, args)

    passed = failed = known_failed = 0
    for test, ok, log in sorted(results):
        status = outcome(ok, test in known, not ok and budget_miss_only(log))
        passed += status == "PASS"
        known_failed += status == "KNOWN FAILURE"
        failed += status in ("FAIL", "UNEXPECTED PASS")
        print(f"{status:15s} {test}  ({os.path.relpath(log, ROOT)})")
    # The coverage checks are listed beside the tests and reported by scripts/coverage.py
    for test in sorted(known) if not args.benches else []:
        if not test.startswith("coverage:") and test not in {r[0] for r in results}:
            print(f"{'FAIL':15s} {test}  (listed as a known failure but not run)")
            failed += 1
    print(f"known failures (listed in dv/known_failures.txt): {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
