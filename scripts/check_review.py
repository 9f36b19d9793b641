#!/usr/bin/env python3
"""Fails when the design review names a test, run, proof, target or assertion that is missing."""
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
REVIEW = ROOT / "doc" / "design_review.rst"
MAKEFILES = [ROOT / "Makefile", ROOT / "formal" / "formal.mk", ROOT / "syn" / "pnr.mk",
             ROOT / "dv" / "gate" / "gate.mk"]
ASSERT_SOURCES = sorted((ROOT / "rtl").glob("*.sv")) + sorted((ROOT / "formal").glob("*/*.sv"))
NOT_COVERED = "not covered"

BENCH = re.compile(r"^((?:unit|top)(?:/\w+)?)(?::(\w+))?$")
PROOF = re.compile(r"^formal/(\w+)(?::(\w*))?$")
TARGET = re.compile(r"^make ([\w-]+)$")
LABEL = re.compile(r"^[A-Za-z_]\w*$")


def table_rows(text):
    """Cells of every list-table row, each cell as one string."""
    rows = []
    for line in text.splitlines():
        if line.startswith("   * - "):
            rows.append([line[len("   * - "):]])
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[len("     - "):])
        elif line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
    return [r for r in rows if r[0] != "Case"]


def run_names(bench):
    runs = bench / "runs"
    if not runs.exists():
        return {"default"}
    names = set()
    for line in runs.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.add(line.split()[0])
    return names


def make_targets():
    targets = set()
    for path in MAKEFILES:
        for line in path.read_text().splitlines():
            match = re.match(r"^([\w-]+)\s*:(?!=)", line)
            if match:
                targets.add(match.group(1))
    return targets


def formal_runs():
    text = (ROOT / "formal" / "formal.mk").read_text()
    match = re.search(r"^FORMAL_RUNS\s*:=\s*(.*)$", text, re.M)
    return set(match.group(1).split()) if match else set()


def labels():
    found = set()
    pattern = re.compile(
        r"`HND_(?:ASSERT\w*|COVER|ASSUME)\(\s*(\w+)|^\s*(\w+)\s*:\s*(?:assert|cover)\b", re.M)
    for path in ASSERT_SOURCES:
        for match in pattern.finditer(path.read_text()):
            found.add(match.group(1) or match.group(2))
    return found


def check(reference, targets, proofs, known_labels):
    """An error message, or None when the reference exists and runs."""
    match = TARGET.match(reference)
    if match:
        return None if match.group(1) in targets else f"no make target {match.group(1)}"
    match = BENCH.match(reference)
    if match:
        bench = ROOT / "dv" / match.group(1)
        if not (bench / "files.f").exists():
            return f"no testbench dv/{match.group(1)}"
        if match.group(2) and match.group(2) not in run_names(bench):
            return f"testbench {match.group(1)} has no run {match.group(2)}"
        return None
    match = PROOF.match(reference)
    if match:
        proof, task = match.group(1), match.group(2)
        if not (ROOT / "formal" / proof / f"{proof}.sby").exists():
            return f"no proof formal/{proof}"
        if task is not None and f"{proof}:{task}" not in proofs:
            return f"make formal runs no task {proof}:{task}"
        if task is None and not any(r.startswith(proof + ":") for r in proofs):
            return f"make formal does not run formal/{proof}"
        return None
    if LABEL.match(reference):
        return None if reference in known_labels else f"no assertion or cover point {reference}"
    return "not a testbench, run, proof, make target or assertion"


def main():
    rows = table_rows(REVIEW.read_text())
    targets, proofs, known_labels = make_targets(), formal_runs(), labels()
    errors = []
    for row in rows:
        case, covering = row[0], row[-1]
        references = re.findall(r"``([^`]+)``", covering)
        if not references and NOT_COVERED not in covering.lower():
            errors.append(f"{case}: names no covering test and does not say it is not covered")
        for reference in references:
            error = check(reference, targets, proofs, known_labels)
            if error:
                errors.append(f"{case}: ``{reference}``: {error}")
    for error in errors:
        print(f"{REVIEW.relative_to(ROOT)}: {error}")
    if not rows:
        print(f"{REVIEW.relative_to(ROOT)}: no review table found")
        return 1
    if errors:
        return 1
    print(f"{REVIEW.relative_to(ROOT)}: {len(rows)} cases, every named test exists")
    return 0


if __name__ == "__main__":
    sys.exit(main())
