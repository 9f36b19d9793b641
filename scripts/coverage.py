#!/usr/bin/env python3
"""Merges the coverage files of the test runs and checks lines, branches and cover points."""
import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
FILE_LIST = ROOT / "rtl" / "hnd_top.f"
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
KNOWN = ROOT / "dv" / "known_failures.txt"
# Generated constant tables, checked against their generator instead
NOT_SHIPPED_BY_HAND = {"rtl/hnd_tables.sv"}
THRESHOLD = 90.0


def read_list(path):
    if not path.exists():
        return []
    return [line.split("#", 1)[0].strip() for line in path.read_text().splitlines()
            if line.split("#", 1)[0].strip()]


def shipped_files():
    files = [line for line in read_list(FILE_LIST) if line.endswith(".sv")]
    return [f for f in files if f not in NOT_SHIPPED_BY_HAND]


def read_waivers():
    """Each line: file:line kind reason, where kind is line (the line and its branches) or branch."""
    waivers = {}
    errors = []
    for number, text in enumerate(WAIVERS.read_text().splitlines() if WAIVERS.exists() else [], 1):
        if not text.strip() or text.startswith("#"):
            continue
        match = re.match(r"(\S+):(\d+)\s+(line|branch)\s+(\S.*)$", text)
        if not match:
            errors.append(f"{WAIVERS.relative_to(ROOT)}:{number}: not file:line kind reason")
            continue
        waivers[(match[1], int(match[2]))] = (match[3], match[4], number)
    return waivers, errors


def parse_info(path):
    """lcov records of verilator_coverage: lines and branch arms per source file."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    arm = collections.Counter()
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            current = text[3:]
            arm = collections.Counter()
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            lines[current][int(line)] = lines[current].get(int(line), 0) + int(count)
        elif text.startswith("BRDA:"):
            line, block, name, count = text[5:].split(",")
            key = (int(line), block, name, arm[(line, block, name)])
            arm[(line, block, name)] += 1
            branches[current][key] = branches[current].get(key, 0) + (0 if count == "-" else int(count))
    return lines, branches


def parse_user_points(path):
    """Cover-property counts from the merged data file, by the cover's own name."""
    hits = collections.Counter()
    for text in path.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        if fields.get("t") != "user":
            continue
        hits[(fields.get("f", ""), fields.get("o", ""))] += int(count)
    return hits


def cover_points():
    points = []
    for file in shipped_files():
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
    known = set(read_list(KNOWN))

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

    lines, branches = parse_info(info)
    waivers, errors = read_waivers()
    for error in errors:
        check("waivers", False, error)
    used = set()
    total_lines = hit_lines = total_branches = hit_branches = 0
    table = []
    uncovered = []
    for file in shipped_files():
        if file not in lines:
            check("data", False, f"{file} has no coverage point in any run")
            continue
        file_lines = file_hit = file_branches = file_branch_hit = 0
        for line, count in sorted(lines[file].items()):
            waiver = waivers.get((file, line))
            if waiver and waiver[0] == "line":
                if count == 0:
                    used.add((file, line))
                continue
            file_lines += 1
            file_hit += count > 0
            if count == 0:
                uncovered.append(f"{file}:{line} line")
        for key, count in sorted(branches[file].items()):
            line = key[0]
            waiver = waivers.get((file, line))
            if waiver and (waiver[0] == "line" or count == 0):
                if count == 0:
                    used.add((file, line))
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

    for (file, line), (_, _, number) in sorted(waivers.items()):
        if (file, line) not in used:
            check("waivers", False, f"{WAIVERS.relative_to(ROOT)}:{number}: {file}:{line} waives nothing uncovered")

    (out / "uncovered.txt").write_text("".join(u + "\n" for u in uncovered))
    print(f"{'file':28s} {'lines':>15s} {'branches':>15s}")
    for file, fh, fl, bh, bl in table:
        print(f"{file:28s} {fh:6d}/{fl:<6d}{percent(fh, fl):5.1f}% {bh:6d}/{bl:<6d}{percent(bh, bl):5.1f}%")
    line_pct = percent(hit_lines, total_lines)
    branch_pct = percent(hit_branches, total_branches)
    print(f"{'total':28s} {hit_lines:6d}/{total_lines:<6d}{line_pct:5.1f}% "
          f"{hit_branches:6d}/{total_branches:<6d}{branch_pct:5.1f}%")
    print(f"{len(waivers)} waived points, uncovered points listed in {out / 'uncovered.txt'}")
    check("lines", line_pct >= THRESHOLD, f"{line_pct:.1f}% of lines, at least {THRESHOLD:.0f}% needed")
    check("branches", branch_pct >= THRESHOLD, f"{branch_pct:.1f}% of branches, at least {THRESHOLD:.0f}% needed")

    hits = parse_user_points(merged)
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
        if ok:
            passed += 1
            status = "PASS" if name not in known else "PASS (listed as a known failure)"
        elif name in known:
            known_failed += 1
            status = "KNOWN FAILURE"
        else:
            failed += 1
            status = "FAIL"
        print(f"{status:14s} {name}  {detail}")
    print(f"known failures (listed in dv/known_failures.txt): {known_failed}")
    print(f"coverage: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
