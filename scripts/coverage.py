#!/usr/bin/env python3
"""Merges the coverage files of the test runs and checks lines, branches and cover points."""
import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))

import run_tests  # noqa: E402

FILE_LIST = ROOT / "rtl" / "hnd_top.f"
# Testbench files whose cover points count beside those of the RTL
BENCH_LIST = ROOT / "dv" / "top" / "files.f"
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
KNOWN = ROOT / "dv" / "known_failures.txt"
FIGURE_CHECKS = ("coverage:lines", "coverage:branches", "coverage:cover_points")
# Generated constant tables, checked against their generator instead
NOT_SHIPPED_BY_HAND = {"rtl/hnd_tables.sv"}
THRESHOLD = 90.0


def shipped_files():
    files = [line for line in run_tests.read_list(FILE_LIST) if line.endswith(".sv")]
    return [f for f in files if f not in NOT_SHIPPED_BY_HAND]


def read_waivers():
    """Each line: file:line or file:first-last, a kind, and the reason. The kind is line (the
    lines and every branch on them), branch (the branches of the lines that no run takes) or
    file (a file that holds no coverage point)."""
    waivers = []
    errors = []
    for number, text in enumerate(WAIVERS.read_text().splitlines() if WAIVERS.exists() else [], 1):
        if not text.strip() or text.startswith("#"):
            continue
        match = re.match(r"(\S+):(\d+)(?:-(\d+))?\s+(line|branch|file)\s+(\S.*)$", text)
        if not match:
            errors.append(f"{WAIVERS.relative_to(ROOT)}:{number}: not file:line kind reason")
            continue
        first = int(match[2])
        waivers.append({"file": match[1], "first": first, "last": int(match[3] or first),
                        "kind": match[4], "reason": match[5], "number": number, "used": False})
    return waivers, errors


def waiver_for(waivers, file, line, kinds):
    for waiver in waivers:
        if waiver["file"] == file and waiver["kind"] in kinds and waiver["first"] <= line <= waiver["last"]:
            return waiver
    return None


def parse_lines(path):
    """Line counts per source file from the lcov export of verilator_coverage."""
    lines = collections.defaultdict(dict)
    current = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            current = text[3:]
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            lines[current][int(line)] = lines[current].get(int(line), 0) + int(count)
    return lines


def parse_points(path):
    """Branch arms and cover properties from the merged data file. An arm is named by its
    line, column and arm, so the copies of a module in several instances or parameter sets
    count as one."""
    branches = collections.defaultdict(collections.Counter)
    covers = collections.Counter()
    for text in path.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        if fields.get("t") == "branch":
            branches[fields["f"]][(int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))] += int(count)
        elif fields.get("t") == "user":
            covers[(fields.get("f", ""), fields.get("o", ""))] += int(count)
    return branches, covers


def bench_files():
    return [line for line in run_tests.read_list(BENCH_LIST) if line.startswith("dv/") and line.endswith(".sv")]


def cover_points():
    points = []
    for file in shipped_files() + bench_files():
        for number, text in enumerate((ROOT / file).read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            for match in re.finditer(r"`HND_COVER\(\s*(\w+)", code):
                points.append((file, number, match[1]))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "test"), help="folder of the test runs")
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    data = sorted(build.glob("*/coverage_*.dat"))
    checks = {}
    known = set(run_tests.read_list(KNOWN))

    def check(name, ok, detail):
        # Several findings of one check are reported on one line
        name = f"coverage:{name}"
        was_ok, details = checks.get(name, (True, []))
        checks[name] = (was_ok and ok, details + [detail])

    if not data:
        check("data", False, f"no coverage file under {build}")
        return report(checks, known)

    merged = out / "merged.dat"
    info = out / "merged.info"
    for cmd in (["verilator_coverage", "--write", str(merged)] + [str(d) for d in data],
                ["verilator_coverage", "--write-info", str(info), str(merged)]):
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            check("data", False, f"{' '.join(cmd[:3])} failed: {result.stderr.strip()[-300:]}")
            return report(checks, known)
    benches = sorted({d.parent.name for d in data})
    print(f"merged {len(data)} runs of {len(benches)} benches: {' '.join(benches)}")

    lines = parse_lines(info)
    branches, hits = parse_points(merged)
    waivers, errors = read_waivers()
    for error in errors:
        check("waivers", False, error)
    total_lines = hit_lines = total_branches = hit_branches = 0
    table = []
    uncovered = []
    for file in shipped_files():
        if file not in lines:
            waiver = waiver_for(waivers, file, 0, ("file",))
            if waiver:
                waiver["used"] = True
            else:
                check("data", False, f"{file} has no coverage point in any run")
            continue
        file_lines = file_hit = file_branches = file_branch_hit = 0
        for line, count in sorted(lines[file].items()):
            waiver = waiver_for(waivers, file, line, ("line",))
            if waiver:
                waiver["used"] |= count == 0
                continue
            file_lines += 1
            file_hit += count > 0
            if count == 0:
                uncovered.append(f"{file}:{line} line")
        for key, count in sorted(branches[file].items()):
            line = key[0]
            waiver = waiver_for(waivers, file, line, ("line", "branch"))
            if waiver and (waiver["kind"] == "line" or count == 0):
                waiver["used"] |= count == 0
                continue
            file_branches += 1
            file_branch_hit += count > 0
            if count == 0:
                uncovered.append(f"{file}:{line} branch {key[2]}")
        table.append((file, file_hit, file_lines, file_branch_hit, file_branches))
        total_lines += file_lines
        hit_lines += file_hit
        total_branches += file_branches
        hit_branches += file_branch_hit

    for waiver in waivers:
        if not waiver["used"]:
            check("waivers", False, f"{WAIVERS.relative_to(ROOT)}:{waiver['number']}: "
                  f"{waiver['file']}:{waiver['first']} waives nothing uncovered")

    (out / "uncovered.txt").write_text("".join(u + "\n" for u in uncovered))
    print(f"{'file':28s} {'lines':>15s} {'branches':>15s}")
    for file, fh, fl, bh, bl in table:
        print(f"{file:28s} {fh:6d}/{fl:<6d}{percent(fh, fl):5.1f}% {bh:6d}/{bl:<6d}{percent(bh, bl):5.1f}%")
    line_pct = percent(hit_lines, total_lines)
    branch_pct = percent(hit_branches, total_branches)
    print(f"{'total':28s} {hit_lines:6d}/{total_lines:<6d}{line_pct:5.1f}% "
          f"{hit_branches:6d}/{total_branches:<6d}{branch_pct:5.1f}%")
    print(f"{len(waivers)} waivers, uncovered points listed in {out / 'uncovered.txt'}")
    check("lines", line_pct >= THRESHOLD, f"{line_pct:.1f}% of lines, at least {THRESHOLD:.0f}% needed")
    check("branches", branch_pct >= THRESHOLD, f"{branch_pct:.1f}% of branches, at least {THRESHOLD:.0f}% needed")

    points = cover_points()
    missed = []
    for file, number, name in points:
        count = sum(c for (source, label), c in hits.items() if label == name and source.endswith(file))
        print(f"cover {name:32s} {count:10d}  {file}:{number}")
        if count == 0:
            missed.append(name)
    check("cover_points", not missed and bool(points),
          f"{len(points) - len(missed)} of {len(points)} cover points hit"
          + (f", never hit: {' '.join(missed)}" if missed else ""))
    return report(checks, known)


def report(checks, known):
    passed = failed = known_failed = 0
    for name, (ok, details) in checks.items():
        detail = "; ".join(details)
        # A figure check fails on its figure alone, while missing data or a stale waiver is
        # never a known failure
        status = run_tests.outcome(ok, name in known, name in FIGURE_CHECKS)
        passed += status == "PASS"
        known_failed += status == "KNOWN FAILURE"
        failed += status in ("FAIL", "UNEXPECTED PASS")
        print(f"{status:15s} {name}  {detail}")
    print(f"known failures (listed in dv/known_failures.txt): {known_failed}")
    print(f"coverage: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
