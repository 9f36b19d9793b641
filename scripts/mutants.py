#!/usr/bin/env python3
"""Draws, runs and proves the one-line RTL mutants listed in dv/mutants/table.tsv."""
import argparse
import collections
import concurrent.futures as cf
import importlib.util
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))

import run_tests  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "table.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "state"]
EQUIV_SCRIPT = ROOT / "dv" / "mutants" / "equiv.tcl"

# Units by kind, with the bench that must catch a mutant in them
CONTROL_UNITS = {"ingest": "unit/ingest", "csr": "unit/csr", "sched": "unit/sched",
                 "result": "unit/result", "code": "unit/code"}
DATAPATH_UNITS = {"ratercv": "unit/ratercv", "scl": "unit/engine", "pmsort": "unit/pmsort",
                  "pathmem": "unit/engine", "crc": "unit/crc"}

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!\-])>(?![>=])", ">="),
    (r"(?<![<])<(?![<=])", "<="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|^~])~(?=[\w(])", ""),
    (r"!(?=[\w(])", ""),
    (r"\s&\s", " | "),
    (r"\s\|\s", " & "),
    (r"\^", "&"),
]


def unit_of(path):
    name = path.stem.removeprefix("hnd_")
    for unit in list(CONTROL_UNITS) + list(DATAPATH_UNITS):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return None


def changed_lines(rev):
    """file:line of every RTL line added or rewritten since rev, from git's zero-context diff."""
    diff = subprocess.run(["git", "diff", "-U0", rev, "--", "rtl"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    lines = set()
    file = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            file = text[len("+++ b/"):] if text != "+++ /dev/null" else None
        elif text.startswith("@@") and file:
            start, _, count = re.match(r"@@ -\S+ \+(\d+)(,(\d+))? @@", text).groups()
            count = 1 if count is None else int(count)
            lines.update(f"{file}:{n}" for n in range(int(start), int(start) + count))
    return lines


def candidate_lines(units):
    lines = []
    for path in sorted((ROOT / "rtl").glob("hnd_*.sv")):
        unit = unit_of(path)
        if unit not in units:
            continue
        source = path.read_text().splitlines()
        open_parens = 0
        for number, text in enumerate(source, 1):
            code = text.split("//", 1)[0]
            # Declarations, loop headers and the reset branch give faults that do not build
            # or that any reset kills, so they are not drawn. Neither are the continuation
            # lines of such a statement or of an assertion macro, nor the condition of an
            # elaboration check, whose $error only stops the build
            continued = open_parens > 0
            if continued or "`HND_" in code or re.match(r"\s*(localparam|parameter|assert)", code):
                open_parens = max(0, open_parens + code.count("(") - code.count(")"))
            following = " ".join(line.split("//", 1)[0] for line in source[number:number + 2])
            if (continued or not code.strip() or "`HND_" in code or "rst_ni" in code
                    or re.match(r"\s*(input|output|localparam|parameter|typedef|for\b|assert|\$)", code)
                    or (re.match(r"\s*if\b", code) and re.match(r"\s*\$(error|fatal)", following))):
                continue
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                lines.append(f"{path.relative_to(ROOT)}:{number}")
    return lines


def mutate(text):
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return new_code + sep + comment
    return None


def shuf(items, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt", "-pbkdf2"], input=b"\0" * 65536, capture_output=True,
                            check=True).stdout
    src = ROOT / "build" / "mutants" / f"random_{seed}"
    src.parent.mkdir(parents=True, exist_ok=True)
    src.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={src}"],
                         input="\n".join(items) + "\n", capture_output=True, text=True,
                         check=True).stdout
    return out.split()


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(rows):
    header = ("# Generated by scripts/mutants.py draw: one-line RTL mutants, each applied to a copy\n"
              "# of the tree and run against the named test. Rows are only added by later draws.\n"
              "# state: active (in CI), equivalent (in CI, proved by dv/mutants/equiv.tcl), pending, waived.\n")
    # Reasons for waived and removed rows are kept
    if TABLE.exists():
        header += "".join(line + "\n" for line in TABLE.read_text().splitlines()[3:]
                          if line.startswith("#"))
    body = "\t".join(COLUMNS) + "\n"
    for row in rows:
        body += "\t".join(str(row[c]) for c in COLUMNS) + "\n"
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    TABLE.write_text(header + body)


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    half = args.count // 2
    picks = []
    changed = changed_lines(args.changed_since) if args.changed_since else None
    for units, count, seed in ((CONTROL_UNITS, half, args.seed), (DATAPATH_UNITS, args.count - half, args.seed + 1)):
        pool = [c for c in candidate_lines(units) if tuple(c.split(":")) not in taken
                and (changed is None or c in changed)]
        picks += shuf(pool, count, seed)
    # Ids of rows that left the table are named in its comments and never reused
    used = [int(r["id"][1:]) for r in rows]
    if TABLE.exists():
        used += [int(m) for m in re.findall(r"^# M(\d+) ", TABLE.read_text(), re.M)]
    next_id = max(used + [0]) + 1
    for pick in picks:
        file, line = pick.split(":")
        text = (ROOT / file).read_text().splitlines()[int(line) - 1]
        unit = unit_of(pathlib.Path(file))
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": line,
                     "old": text.strip(), "new": mutate(text).strip(),
                     "test": {**CONTROL_UNITS, **DATAPATH_UNITS}[unit], "state": "pending"})
        next_id += 1
    write_table(rows)
    print(f"drew {len(picks)} mutants into {TABLE.relative_to(ROOT)}")
    return 0


# A bench's mutants share one build where their lines allow it: each mutated line becomes
# a choice between the old and the new text on a run-time number, in a copy of the tree.
# Lines that cannot carry the choice, and a shared build that does not build or fails its
# run with no mutant chosen, fall back to one copy and one build per mutant.
SELECT_PACKAGE = """// Run-time choice of the mutant in a shared mutant build, written by scripts/mutants.py
package hnd_mutant_pkg;
  function automatic int unsigned chosen();
    int unsigned id;
    if (!$value$plusargs("hnd_mutant=%d", id)) id = 0;
    return id;
  endfunction
  int unsigned active = chosen();
endpackage
"""
ASSIGNMENT = re.compile(r"^(assign\s+)?([A-Za-z_][\w.]*(?:\[(?:[^\[\]]|\[[^\]]*\])*\])*(?:\.\w+)*)\s*(<=|=)\s*(.+);$")
CONDITION = re.compile(r"^((?:end\s+)?(?:else\s+)?if)\s*\((.*)\)(\s*begin(?:\s*:\s*(\w+))?)?$")


def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def choice(old, new, number, before):
    """The line that behaves as old, or as new when mutant number is chosen, or None."""
    pick = f"(hnd_mutant_pkg::active == {number})"
    # Only a whole statement is rewritten, never the middle of a longer expression such as
    # the arm of a conditional operator
    whole = (re.search(r"(;|\bbegin|\bbegin\s*:\s*\w+|\bend|\belse|\))$", before)
             or (before.endswith(":") and "?" not in before))
    if not whole:
        return None
    old_match, new_match = ASSIGNMENT.match(old), ASSIGNMENT.match(new)
    if old_match and new_match and old_match.group(1, 2, 3) == new_match.group(1, 2, 3):
        head = (old_match[1] or "") + old_match[2] + " " + old_match[3]
        return f"{head} {pick} ? ({new_match[4]}) : ({old_match[4]});"
    old_match, new_match = CONDITION.match(old), CONDITION.match(new)
    if (old_match and new_match and old_match.group(1, 3) == new_match.group(1, 3)
            and not (old_match[4] or "").startswith("gen_")
            and balanced(old_match[2]) and balanced(new_match[2])):
        return f"{old_match[1]} ({pick} ? ({new_match[2]}) : ({old_match[2]})){old_match[3] or ''}"
    return None


def copy_tree(work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv", "scripts", "sw"):
        if (ROOT / folder).exists():
            shutil.copytree(ROOT / folder, work / folder)


def apply(work, row, number=None):
    """Puts the mutant into the copy, alone or as a run-time choice: applied, line-gone or no-choice."""
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True) if target.exists() else []
    # The line is found by its text, nearest to where it was drawn, since edits move it
    places = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return "line-gone"
    index = min(places, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    if number is None:
        text = row["new"]
    else:
        before = next((line.split("//", 1)[0].strip() for line in reversed(lines[:index])
                       if line.split("//", 1)[0].strip()), ";")
        text = choice(row["old"], row["new"], number, before)
        if text is None:
            return "no-choice"
    lines[index] = indent + text + "\n"
    target.write_text("".join(lines))
    return "applied"


def prove(row, work, timeout=1800):
    """Yosys equivalence of the mutant's module in the copy with the same module in our tree."""
    log = work / "equiv.log"
    env = {**os.environ, "GOLD": str(ROOT), "GATE": str(work), "TOP": pathlib.Path(row["file"]).stem}
    with run_tests.BUILD_SLOTS, open(work / "equiv.out", "w") as fh:
        try:
            result = subprocess.run(["yosys", "-q", "-l", str(log), "-c", str(EQUIV_SCRIPT)], cwd=ROOT,
                                    env=env, stdout=fh, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return "timeout"
        except OSError:
            return "no-proof"
    proven = (result.returncode == 0 and log.exists()
              and "Equivalence successfully proven" in log.read_text(errors="replace"))
    print(f"proof of {row['id']} on {env['TOP']}: {'equivalent' if proven else 'not proven'}", flush=True)
    return "equivalent" if proven else "not-proven"


def load_runner(work):
    """The test runner of a copy, which builds from the copy but takes its build slots from ours."""
    spec = importlib.util.spec_from_file_location(f"run_tests_{work.name}", work / "scripts" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    module.BUILD_SLOTS = run_tests.BUILD_SLOTS
    return module


def split_test(test):
    """Bench and run of a test: a bench name alone stands for its first two runs, and
    bench:label for that one run."""
    bench, _, label = test.partition(":")
    return bench, label


def find_bench(runner, test):
    name = split_test(test)[0]
    return [b for b in runner.discover([name]) if runner.bench_name(b) == name][0]


def test_runs(runner, bench, test):
    label = split_test(test)[1]
    return runner.bench_runs(bench, 0, (label,)) if label else runner.bench_runs(bench, 2)


def outcome(result):
    ok, log = result
    if "wall-clock time-out" in log.read_text(errors="replace"):
        return "timeout"
    return "pass" if ok else "fail"


class Campaign:
    """Shared builds first, then a fall-back build per mutant. Builds wait for their slots on a
    pool of their own, so the runs keep every job busy."""

    def __init__(self, build, jobs):
        self.build = build
        run_tests.limit_builds(jobs)
        self.builder = cf.ThreadPoolExecutor(max_workers=run_tests.build_slot_count)
        self.pool = cf.ThreadPoolExecutor(max_workers=jobs)
        self.futures = {}
        self.verdicts = {}

    def submit(self, fn, *args, then=None):
        self.futures[self.pool.submit(fn, *args)] = then

    def submit_build(self, runner, bench, work, then):
        self.futures[self.builder.submit(runner.build, bench, work / "build", 2, "off")] = then

    def start_shared(self, test, rows):
        work = self.build / ("shared_" + test.replace("/", "-"))
        copy_tree(work)
        chosen, alone = [], []
        for row in rows:
            state = apply(work, row, int(row["id"][1:]))
            if state == "applied":
                chosen.append(row)
            elif state == "line-gone":
                self.verdicts[row["id"]] = "line-gone"
            else:
                alone.append(row)
        for row in alone:
            self.start_alone(row)
        if not chosen:
            return
        (work / "rtl" / "hnd_mutant_pkg.sv").write_text(SELECT_PACKAGE)
        runner = load_runner(work)
        bench = find_bench(runner, test)
        files = bench / "files.f"
        files.write_text("rtl/hnd_mutant_pkg.sv\n" + files.read_text())
        self.submit_build(runner, bench, work, then=lambda result: self.shared_built(result, runner, bench, chosen))

    def shared_built(self, result, runner, bench, rows):
        ok, out, _ = result
        if not ok:
            for row in rows:
                self.start_alone(row)
            return
        # The unmutated design runs every run that some mutant of the build runs
        own = {row["id"]: test_runs(runner, bench, row["test"]) for row in rows}
        control = list({label: (label, plusargs) for runs in own.values() for label, plusargs in runs}.values())
        jobs = [("control", 0, control)] + [(row["id"], int(row["id"][1:]), own[row["id"]]) for row in rows]
        group = {"pending": sum(len(runs) for _, _, runs in jobs), "outcomes": collections.defaultdict(list)}
        for row in rows:
            if not own[row["id"]]:
                self.verdicts[row["id"]] = "no-run"
        for key, number, runs in jobs:
            for label, plusargs in runs:
                self.submit(runner.run_one, bench, out, label, list(plusargs) + [f"+hnd_mutant={number}"], 600,
                            f"{key}_{label}",
                            then=lambda result, key=key: self.shared_ran(result, key, rows, group))

    def shared_ran(self, result, key, rows, group):
        group["outcomes"][key].append(outcome(result))
        group["pending"] -= 1
        if group["pending"]:
            return
        if group["outcomes"]["control"] != ["pass"] * len(group["outcomes"]["control"]):
            # The shared build is not the unmutated design, so every mutant is built alone
            for row in rows:
                self.start_alone(row)
            return
        for row in rows:
            outcomes = group["outcomes"][row["id"]]
            if not outcomes:
                continue
            if "timeout" in outcomes:
                self.verdicts[row["id"]] = "timeout"
            elif "fail" in outcomes:
                self.verdicts[row["id"]] = "killed"
            else:
                # A survivor is confirmed in its own build before it is reported
                self.start_alone(row)

    def start_alone(self, row):
        work = self.build / row["id"]
        copy_tree(work)
        if apply(work, row) == "line-gone":
            self.verdicts[row["id"]] = "line-gone"
            return
        runner = load_runner(work)
        bench = find_bench(runner, row["test"])
        self.submit_build(runner, bench, work, then=lambda result: self.alone_built(result, runner, bench, row))

    def alone_built(self, result, runner, bench, row):
        ok, out, _ = result
        if not ok:
            self.verdicts[row["id"]] = "build-error"
            return
        runs = test_runs(runner, bench, row["test"])
        if not runs:
            self.verdicts[row["id"]] = "no-run"
            return
        outcomes = []
        for label, plusargs in runs:
            self.submit(runner.run_one, bench, out, label, plusargs, 600,
                        then=lambda result: self.alone_ran(result, row, outcomes, len(runs)))

    def alone_ran(self, result, row, outcomes, total):
        outcomes.append(outcome(result))
        if len(outcomes) < total:
            return
        if "timeout" in outcomes:
            self.verdicts[row["id"]] = "timeout"
        else:
            self.verdicts[row["id"]] = "killed" if "fail" in outcomes else "survived"

    def start_proof(self, row):
        work = self.build / row["id"]
        copy_tree(work)
        if apply(work, row) == "line-gone":
            self.verdicts[row["id"]] = "line-gone"
            return
        self.futures[self.builder.submit(prove, row, work)] = lambda verdict: self.verdicts.update({row["id"]: verdict})

    def wait(self):
        while self.futures:
            done, _ = cf.wait(self.futures, return_when=cf.FIRST_COMPLETED)
            for fut in done:
                then = self.futures.pop(fut)
                if then:
                    then(fut.result())
        self.builder.shutdown()
        self.pool.shutdown()


def run(args):
    rows = [r for r in read_table() if r["state"] in ("active", "equivalent")
            and (not args.only or r["id"] in args.only.split(","))]
    if not rows:
        print("no active mutant in the table")
        print("0 passed, 1 failed")
        return 1
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    campaign = Campaign(build, args.jobs)
    by_test = collections.defaultdict(list)
    for row in rows:
        if row["state"] == "equivalent":
            campaign.start_proof(row)
        else:
            by_test[split_test(row["test"])[0]].append(row)
    # Benches with the most mutants first, since their builds are shared by the most runs
    for test in sorted(by_test, key=lambda t: -len(by_test[t])):
        if args.alone:
            for row in by_test[test]:
                campaign.start_alone(row)
        else:
            campaign.start_shared(test, by_test[test])
    campaign.wait()
    passed = failed = 0
    for row in rows:
        verdict = campaign.verdicts.get(row["id"], "no-result")
        print(f"{row['id']} {row['file']}:{row['line']} -> {verdict}")
        if verdict in ("killed", "equivalent"):
            passed += 1
        else:
            failed += 1
    print(f"mutants: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=20261220)
    p_draw.add_argument("--changed-since", default="",
                        help="draw only from RTL lines added or rewritten since this git revision")
    p_run = sub.add_parser("run")
    p_run.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    p_run.add_argument("--jobs", type=int, default=4)
    p_run.add_argument("--only", default="", help="comma-separated mutant ids")
    p_run.add_argument("--alone", action="store_true", help="one build per mutant, no shared builds")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
