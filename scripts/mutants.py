#!/usr/bin/env python3
"""Draws and runs the one-line RTL mutants listed in dv/mutants/table.tsv."""
import argparse
import concurrent.futures as cf
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "state"]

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


def candidate_lines(units):
    lines = []
    for path in sorted((ROOT / "rtl").glob("hnd_*.sv")):
        unit = unit_of(path)
        if unit not in units:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            # Declarations, loop headers and the reset branch give faults that do not build
            # or that any reset kills, so they are not drawn
            if (not code.strip() or "`HND_" in code or "rst_ni" in code
                    or re.match(r"\s*(input|output|localparam|parameter|typedef|for\b|assert|\$)", code)):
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
    header = ("# Deliberate test bugs: one-line RTL mutants, each applied to a copy of the tree\n"
              "# and run against the named test. Drawn by scripts/mutants.py draw; rows are only\n"
              "# added by later draws. state: active (in CI), pending (unit not yet tested), waived.\n")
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
    for units, count, seed in ((CONTROL_UNITS, half, args.seed), (DATAPATH_UNITS, args.count - half, args.seed + 1)):
        pool = [c for c in candidate_lines(units) if tuple(c.split(":")) not in taken]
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


def run_mutant(row, build):
    work = build / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv", "scripts", "sw"):
        if (ROOT / folder).exists():
            shutil.copytree(ROOT / folder, work / folder)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True) if target.exists() else []
    # The line is found by its text, nearest to where it was drawn, since edits move it
    places = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return row, "line-gone"
    number = min(places, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    result = subprocess.run([sys.executable, str(work / "scripts" / "run_tests.py"),
                             row["test"].split("/", 1)[1], "--build", str(work / "build"),
                             "--jobs", "2", "--timeout", "600", "--first", "2"],
                            cwd=work, capture_output=True, text=True)
    if not re.search(r"^\d+ passed, \d+ failed$", result.stdout, re.M):
        return row, "no-result"
    if any(line.startswith("FAIL") and ":build" in line for line in result.stdout.splitlines()):
        return row, "build-error"
    if "wall-clock time-out" in "".join(p.read_text(errors="replace") for p in (work / "build").rglob("run_*.log")):
        return row, "timeout"
    return row, "killed" if result.returncode != 0 else "survived"


def run(args):
    rows = [r for r in read_table() if r["state"] == "active"
            and (not args.only or r["id"] in args.only.split(","))]
    if not rows:
        print("no active mutant in the table")
        print("0 passed, 1 failed")
        return 1
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    killed = failed = 0
    with cf.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        for row, verdict in pool.map(lambda r: run_mutant(r, build), rows):
            print(f"{row['id']} {row['file']}:{row['line']} -> {verdict}")
            if verdict == "killed":
                killed += 1
            else:
                failed += 1
    print(f"mutants: {killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=20261220)
    p_run = sub.add_parser("run")
    p_run.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    p_run.add_argument("--jobs", type=int, default=4)
    p_run.add_argument("--only", default="", help="comma-separated mutant ids")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
