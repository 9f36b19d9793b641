#!/usr/bin/env python3
"""Prints the per-unit size, flop and macro counts and slow-corner timing of one synthesis run."""
import argparse
import pathlib
import re
import sys

UNITS = ["hnd_ingest", "hnd_sched", "hnd_code", "hnd_ratercv", "hnd_scl", "hnd_pmsort",
         "hnd_pathmem", "hnd_crc", "hnd_result", "hnd_csr", "hnd_csr_mstop"]
ENGINE_PARTS = ["hnd_pmsort", "hnd_pathmem", "hnd_crc"]
# Kept only when the engine is synthesized alone
ENGINE_UNITS = ["hnd_scl_chbuf", "hnd_scl_ctrl", "hnd_scl_walk", "hnd_scl_mstop", "hnd_scl_llrmem",
                "hnd_scl_llrslice", "hnd_scl_psum", "hnd_scl_pe", "hnd_scl_nodeseq", "hnd_scl_node",
                "hnd_scl_nodecap", "hnd_scl_beta", "hnd_scl_fork", "hnd_scl_rank", "hnd_scl_list",
                "hnd_crc_payload", "hnd_scl_result"]
FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
MACRO = re.compile(r"^fakeram")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report: {path}")
    return path.read_text().splitlines()


# Yosys stat with Liberty areas, one section per kept module
STAT_HEAD = re.compile(r"^=== (.+) ===$")
STAT_ROW = re.compile(r"^\s+(\d+|-)\s+([\d.]+(?:E[+-]\d+)?|-) (\s*)(\S.*)$")
STAT_SKIP = re.compile(r"^\s*(\+-+|\|)|^\s*$|^\s+of which used for sequential|^\d+\. Printing statistics\.$|"
                       r"^Found gzip magic in file `.+', decompressing using zlib\.$")
STAT_AREA = re.compile(r"^\s+Chip area for (?:top )?module '\\?(.+)': ([\d.]+)$")


def parse_stat(lines):
    modules = {}
    current = None
    section = None
    for line in lines:
        head = STAT_HEAD.match(line)
        if head:
            current = {"cells": None, "area": None, "types": {}, "subs": {}}
            modules[head.group(1)] = current
            continue
        if STAT_SKIP.search(line):
            continue
        area = STAT_AREA.match(line)
        if area and current is not None:
            current["area"] = float(area.group(2))
            continue
        row = STAT_ROW.match(line)
        if row and current is not None:
            count, _, indent, name = row.groups()
            if name == "cells":
                current["cells"] = 0 if count == "-" else int(count)
                section = "types"
            elif name == "submodules":
                section = "subs"
            elif indent and section in ("types", "subs"):
                current[section][name] = 0 if count == "-" else int(count)
            else:
                section = None
            continue
        raise ReportError(f"unparsed stat line: {line!r}")

    # Yosys leaves out the cells line of a pure wrapper, which holds only submodules
    for mod in modules.values():
        if mod["cells"] is None and mod["subs"] and mod["area"] == 0.0:
            mod["cells"] = 0
    return modules


# OpenSTA end-point report: endpoint, required, arrival, slack
END_ROW = re.compile(r"^(\S+)(?: \(\S+\))?\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+\((MET|VIOLATED)\)$")
END_SKIP = re.compile(r"^\s*$|^-+$|^Endpoint\s+Delay\s+Delay\s+Slack$|^\s+Required\s+Actual$|"
                      r"^max_delay/setup group \S+$")


def parse_endpoints(lines):
    rows = []
    for line in lines:
        row = END_ROW.match(line.strip())
        if row:
            rows.append((row.group(1), float(row.group(4))))
            continue
        if END_SKIP.search(line):
            continue
        raise ReportError(f"unparsed end-point line: {line!r}")
    return rows


def parse_timing(lines):
    values = {}
    for line in lines:
        key, sep, value = line.partition(":")
        if not sep:
            raise ReportError(f"unparsed timing line: {line!r}")
        values[key.strip()] = value.strip()
    for key in ("corner", "period", "wns", "tns", "failing endpoints"):
        if key not in values:
            raise ReportError(f"timing report has no {key}")
    return values


def unit_of(module):
    base, _, path = module.partition("$")
    return base, path or base


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reports", help="reports folder of one flow variant")
    args = parser.parse_args()
    folder = pathlib.Path(args.reports)

    try:
        modules = parse_stat(read(folder / "synth_stat.txt"))
        timing = parse_timing(read(folder / "synth_timing.txt"))
        endpoints = parse_endpoints(read(folder / "synth_endpoints.txt"))
    except ReportError as err:
        print(f"synth_report: {err}")
        return 1

    hierarchy = modules.pop("design hierarchy", None)
    if hierarchy is None and len(modules) == 1:
        hierarchy = next(iter(modules.values()))
    if hierarchy is None or hierarchy["cells"] is None or hierarchy["area"] is None:
        print("synth_report: no design hierarchy totals in the stat report")
        return 1
    for name, mod in modules.items():
        if mod["cells"] is None:
            print(f"synth_report: no cell count for {name}")
            return 1

    # Per unit, local to each kept module
    print(f"{'unit':58s} {'cells':>9s} {'area um2':>11s}")
    shown = 0
    for name in sorted(modules, key=lambda n: unit_of(n)[1]):
        base, path = unit_of(name)
        if base not in UNITS + ENGINE_UNITS and name != path:
            continue
        mod = modules[name]
        area = mod["area"] if mod["area"] is not None else 0.0
        label = f"{base} ({path})" if base != path else f"{base} (top level only)"
        if base == "hnd_scl" and name != path:
            label = f"{base} ({path}, without {', '.join(p[4:] for p in ENGINE_PARTS)})"
        print(f"{label:58s} {mod['cells']:9d} {area:11.1f}")
        shown += 1
    missing = [u for u in UNITS if not any(unit_of(n)[0] == u for n in modules)]
    if "hnd_top" in modules and missing:
        print(f"synth_report: no kept hierarchy for {', '.join(missing)}")
        return 1

    types = hierarchy["types"]
    flops = sum(count for cell, count in types.items() if FLOP.match(cell))
    macros = sum(count for cell, count in types.items() if MACRO.match(cell))
    print(f"{'total':58s} {hierarchy['cells']:9d} {hierarchy['area']:11.1f}")
    print(f"flops: {flops}")
    print(f"macros: {macros}")

    print(f"timing at {timing['corner']}, period {float(timing['period']):.0f} ps: "
          f"worst slack {timing['wns']} ps, total negative slack {timing['tns']} ps, "
          f"{timing['failing endpoints']} failing end points")
    if len(endpoints) == 0:
        print("synth_report: no end points in the timing report")
        return 1
    print("ten worst end points (slack in ps):")
    for endpoint, slack in sorted(endpoints, key=lambda r: r[1])[:10]:
        print(f"  {slack:9.1f}  {endpoint}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
