#!/usr/bin/env python3
"""Plants one fault by cell name in a copy of a gate-level netlist."""
import argparse
import pathlib
import re
import sys


def instance_span(text, cell):
    """Start and end of the instance named cell, from its type to the closing ');'."""
    name = cell if cell.startswith("\\") or re.fullmatch(r"\w+", cell) else "\\" + cell
    pattern = re.compile(r"^[ \t]*\w+[ \t]+" + re.escape(name) + r"\s+\(", re.M)
    matches = list(pattern.finditer(text))
    if len(matches) != 1:
        sys.exit(f"plant_fault: {len(matches)} instances named {cell}")
    end = text.index(");", matches[0].end())
    return matches[0].start(), end + 2


def pin_span(body, pin):
    """Start and end of the net text inside .pin( ... ) within one instance."""
    match = re.search(r"\." + pin + r"\(", body)
    if not match:
        sys.exit(f"plant_fault: no pin {pin}")
    depth = 1
    pos = match.end()
    while depth:
        if body[pos] == "(":
            depth += 1
        elif body[pos] == ")":
            depth -= 1
        pos += 1
    return match.end(), pos - 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=pathlib.Path, help="netlist read")
    parser.add_argument("output", type=pathlib.Path, help="faulty copy written")
    parser.add_argument("cell", help="instance name, with or without its leading backslash")
    fault = parser.add_mutually_exclusive_group(required=True)
    fault.add_argument("--swap", nargs=2, metavar="PIN",
                       help="exchange the nets of two pins (RESETN SETN inverts a reset value)")
    fault.add_argument("--tie", nargs=2, metavar=("PIN", "VALUE"),
                       help="disconnect an input pin and tie it to 0 or 1")
    fault.add_argument("--stuck", nargs=2, metavar=("PIN", "VALUE"),
                       help="leave an output pin open and drive its net with 0 or 1")
    args = parser.parse_args()

    if args.output.resolve() == args.netlist.resolve():
        sys.exit("plant_fault: the output must be a copy")
    text = args.netlist.read_text()
    start, end = instance_span(text, args.cell)
    body = text[start:end]
    extra = ""

    if args.swap:
        first, second = (pin_span(body, pin) for pin in args.swap)
        nets = [body[first[0]:first[1]], body[second[0]:second[1]]]
        for (lo, hi), net in sorted(zip([first, second], reversed(nets)), reverse=True):
            body = body[:lo] + net + body[hi:]
        change = f"{args.swap[0]} and {args.swap[1]} exchanged ({nets[0].strip()}, {nets[1].strip()})"
    else:
        pin, value = args.tie or args.stuck
        if value not in ("0", "1"):
            sys.exit("plant_fault: the value must be 0 or 1")
        lo, hi = pin_span(body, pin)
        net = body[lo:hi].strip()
        if args.tie:
            body = body[:lo] + "1'b" + value + body[hi:]
            change = f"{pin} tied to {value} (was {net})"
        else:
            if not net:
                sys.exit(f"plant_fault: pin {pin} is open")
            body = body[:lo] + body[hi:]
            # The space after the net ends an escaped name
            extra = f"\n  assign {net} = 1'b{value};"
            change = f"{pin} left open, net {net} stuck at {value}"

    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text(text[:start] + body + extra + text[end:])
    print(f"{args.cell}: {change}")


if __name__ == "__main__":
    main()
