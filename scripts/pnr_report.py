#!/usr/bin/env python3
"""Prints the figures of one layout build of make pnr, each with pass or fail."""
import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
RESET_CHECKS = ("recovery", "removal")

SLACK_LINE = re.compile(r"slack (\w+) (setup|hold) worst (-?[\d.]+(?:e[+-]?\d+)?) total_negative (-?[\d.]+(?:e[+-]?\d+)?)$")
RESET_LINE = re.compile(r"slack (\w+) (recovery|removal) (?:worst (-?[\d.]+(?:e[+-]?\d+)?)|none)$")
PINS_LINE = re.compile(r"reset pins (\d+) untimed (\d+)$")
NETS_LINE = re.compile(r"nets signal (\d+) unrouted (\d+)$")
LINE_KINDS = (SLACK_LINE, RESET_LINE, PINS_LINE, NETS_LINE)
ELAPSED_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")


class Report:

    def __init__(self, name):
        self.name = name
        self.failed = False

    def line(self, label, value, ok):
        print(f"pnr {self.name}: {label:<22} {value:<28} {'pass' if ok else 'FAIL'}")
        self.failed |= not ok

    def missing(self, label, why):
        self.line(label, why, False)


def one_dir(root):
    found = [p for p in root.iterdir() if p.is_dir()] if root.is_dir() else []
    return found[0] / "base" if len(found) == 1 else None


def read_corners(path, report):
    """Slack per corner, reset checks and routed nets from the final report's post step."""
    slack = {}
    nets = pins = None
    if not path.is_file():
        return slack, pins, nets
    seen = set()
    for text in path.read_text().splitlines():
        if not text.strip():
            continue
        match = next(filter(None, (kind.match(text) for kind in LINE_KINDS)), None)
        if match is None:
            report.missing("unparsed line", repr(text[:40]))
            continue

        # A second line of one kind would hide the first, so it fails
        key = (match[1], match[2]) if text.startswith("slack ") else match.re
        if key in seen:
            report.missing("repeated line", repr(text[:40]))
            continue
        seen.add(key)
        if match.re is SLACK_LINE:
            slack[key] = (float(match[3]), float(match[4]))
        elif match.re is RESET_LINE:
            slack[key] = None if match[3] is None else float(match[3])
        elif match.re is PINS_LINE:
            pins = (int(match[1]), int(match[2]))
        else:
            nets = (int(match[1]), int(match[2]))
    return slack, pins, nets


def read_metrics(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        return None


def flow_seconds(logs):
    """Sum of the elapsed time that the flow logs at the end of every step."""
    total = 0.0
    steps = 0
    for log in sorted(logs.glob("[0-9]_*.log")):
        if log.name.endswith(".tmp.log"):
            continue
        for text in log.read_text(errors="replace").splitlines():
            match = ELAPSED_LINE.match(text)
            if match:
                hours = int(match[1]) if match[1] else 0
                total += hours * 3600 + int(match[2]) * 60 + float(match[3])
                steps += 1
    return total, steps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", help="WORK_HOME of the layout build")
    parser.add_argument("--name", default=None)
    args = parser.parse_args()
    work = pathlib.Path(args.work)
    report = Report(args.name or work.name)

    logs = one_dir(work / "logs" / "asap7")
    reports = one_dir(work / "reports" / "asap7")
    if logs is None or reports is None:
        report.missing("flow output", f"none under {work}")
        return 1

    # Routing
    slack, pins, nets = read_corners(reports / "6_corners.rpt", report)
    if nets is None:
        report.missing("routed nets", "6_corners.rpt: no net line")
    else:
        report.line("routed nets", f"{nets[0] - nets[1]} of {nets[0]}", nets[0] > 0 and nets[1] == 0)

    route = read_metrics(logs / "5_2_route.json")
    drc = None if route is None else route.get("detailedroute__route__drc_errors")
    if drc is None:
        report.missing("router DRC", "5_2_route.json: no DRC count")
    else:
        report.line("router DRC", f"{drc} violations", drc == 0)

    # Timing per corner; a missing corner fails
    for corner in CORNERS:
        for check in CHECKS:
            label = f"{check} slack {corner}"
            if (corner, check) not in slack:
                report.missing(label, "6_corners.rpt: no line")
                continue
            worst, tns = slack[(corner, check)]
            report.line(label, f"{worst:.1f} ps (tns {tns:.1f})", worst >= 0.0)

    # Reset pins, each with a recovery and a removal check at both corners. Only a build
    # with no resettable flop may have no such check.
    if pins is None:
        report.missing("reset pins", "6_corners.rpt: no reset line")
    else:
        report.line("reset pins", f"{pins[0]}, {pins[1]} untimed", pins[1] == 0)
    for corner in CORNERS:
        for check in RESET_CHECKS:
            label = f"{check} slack {corner}"
            if (corner, check) not in slack:
                report.missing(label, "6_corners.rpt: no line")
            elif slack[(corner, check)] is None:
                report.line(label, "no check", pins is not None and pins[0] == 0)
            else:
                worst = slack[(corner, check)]
                report.line(label, f"{worst:.1f} ps", worst >= 0.0)

    # Size
    final = read_metrics(logs / "6_report.json")
    figures = (("cells", "finish__design__instance__count__stdcell", "{:.0f}"),
               ("macros", "finish__design__instance__count__macros", "{:.0f}"),
               ("area um^2", "finish__design__instance__area", "{:.0f}"),
               ("utilization %", "finish__design__instance__utilization", "{:.1%}"))
    for label, key, form in figures:
        value = None if final is None else final.get(key)
        if value is None:
            report.missing(label, f"6_report.json: no {key}")
        else:
            report.line(label, form.format(value), True)

    # Run time over the steps that logged one
    seconds, steps = flow_seconds(logs)
    report.line("flow run time", f"{seconds / 60:.1f} min over {steps} steps", steps > 0)

    print(f"pnr {report.name}: {'PASSED' if not report.failed else 'FAILED'}")
    return 1 if report.failed else 0


if __name__ == "__main__":
    sys.exit(main())
