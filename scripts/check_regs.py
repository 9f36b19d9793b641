#!/usr/bin/env python3
"""Checks the register header sw/include/hnd_regs.h against the tables of doc/interface.rst."""
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
HEADER = ROOT / "sw" / "include" / "hnd_regs.h"
SPEC = ROOT / "doc" / "interface.rst"

# Header prefixes whose name is not HND_<register>_<field>
FIELD_NAMES = {
    ("BUILD", "NumEngines"): "HND_BUILD_ENGINES",
    ("BUILD", "FastNodes"): "HND_BUILD_FAST",
    ("BUILD", "EarlyTerm"): "HND_BUILD_EARLY",
    ("BUILD", "AdaptiveList"): "HND_BUILD_ADAPTIVE",
    ("BUILD", "log2(N_MAX)"): "HND_BUILD_NMAX_LOG",
    ("STATUS", "INGEST_HALF"): "HND_STATUS_HALF",
    ("MSTOP_BOUNDS", "B1"): "HND_MSTOP_B1",
    ("MSTOP_BOUNDS", "B2"): "HND_MSTOP_B2",
    ("MSTOP_BOUNDS", "B3"): "HND_MSTOP_B3",
    ("MSTOP_TABLE", "Entry 2i"): "HND_MSTOP_EVEN",
    ("MSTOP_TABLE", "Entry 2i + 1"): "HND_MSTOP_ODD",
    ("GATE_THRESH", "Gate threshold"): "HND_GATE_THRESH",
    ("SCREEN_THRESH", "Screen threshold"): "HND_SCREEN_THRESH",
}

# Whole-register masks of the map's Contents column, where the register has one field
REGISTER_MASKS = {
    "COMMIT": "HND_COMMIT_PENDING_MASK",
    "TABLE_COUNT": "HND_TABLE_COUNT_MASK",
    "MARGIN_THRESH": "HND_MARGIN_THRESH_MASK",
    "IRQ_ENABLE": "HND_IRQ_MASK",
    "IRQ_PENDING": "HND_IRQ_MASK",
    "BUS_ERR_STATUS": "HND_BUS_ERR_STICKY_MASK",
    "DESC_BASE_HI": "HND_RING_BASE_HI_MASK",
    "DESC_SIZE_LOG": "HND_RING_SIZE_LOG_MASK",
    "DESC_WR_IDX": "HND_RING_IDX_MASK",
    "DESC_RD_IDX": "HND_RING_IDX_MASK",
    "CNT_*": "HND_CNT_MASK",
}

CARRIER_MASKS = {
    "RNTI": "HND_CAR_RNTI_MASK",
    "RNTI_VALID": "HND_CAR_RNTI_VALID_MASK",
    "CCE_BASE": "HND_CAR_CCE_BASE_MASK",
    "CCE_COUNT": "HND_CAR_CCE_COUNT_MASK",
}

# Record fields that keep another name in the header
RECORD_NAMES = {"size_screened": "SCREENED"}

# The default build as BUILD shows it
DEFAULT_BUILD = {"NumEngines": 2, "FastNodes": 1, "EarlyTerm": 1, "AdaptiveList": 1, "log2(N_MAX)": 9}


# ----------------------------------------------------------------------------
# Header
# ----------------------------------------------------------------------------

class Header:
    """The #define lines of a C header, expanded and evaluated as unsigned 32-bit values."""

    def __init__(self, text):
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S).replace("\\\n", " ")
        self.objects = {}
        self.functions = {}
        for line in text.splitlines():
            m = re.match(r"\s*#define\s+(\w+)(\(([^)]*)\))?\s*(.*)$", line)
            if not m or m.group(1).endswith("_H"):
                continue
            if m.group(2):
                self.functions[m.group(1)] = ([p.strip() for p in m.group(3).split(",")], m.group(4).strip())
            else:
                self.objects[m.group(1)] = m.group(4).strip()

    def has(self, name):
        return name in self.objects

    def expand(self, expr, depth=0):
        if depth > 20:
            raise ValueError(f"macro expansion too deep in {expr}")
        out, pos = [], 0
        for m in re.finditer(r"\b[A-Za-z_]\w*\b", expr):
            if m.start() < pos:
                continue
            name = m.group(0)
            out.append(expr[pos:m.start()])
            pos = m.end()
            if name in self.objects:
                out.append("(" + self.expand(self.objects[name], depth + 1) + ")")
            elif name in self.functions and expr[pos:].lstrip().startswith("("):
                args, pos = self._arguments(expr, expr.index("(", pos))
                params, body = self.functions[name]
                if len(args) != len(params):
                    raise ValueError(f"{name} takes {len(params)} arguments")
                body = re.sub(r"\b(" + "|".join(params) + r")\b",
                              lambda p: "(" + args[params.index(p.group(1))] + ")", body)
                out.append("(" + self.expand(body, depth + 1) + ")")
            else:
                out.append(name)
        out.append(expr[pos:])
        return "".join(out)

    @staticmethod
    def _arguments(expr, open_at):
        level, args, start = 0, [], open_at + 1
        for pos in range(open_at, len(expr)):
            if expr[pos] == "(":
                level += 1
            elif expr[pos] == ")":
                level -= 1
                if level == 0:
                    args.append(expr[start:pos].strip())
                    return args, pos + 1
            elif expr[pos] == "," and level == 1:
                args.append(expr[start:pos].strip())
                start = pos + 1
        raise ValueError(f"unbalanced call in {expr}")

    def value(self, expr):
        text = self.expand(expr)
        text = re.sub(r"\(\s*unsigned\s*(int)?\s*\)", "", text)
        text = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b", r"\1", text)
        if re.search(r"[A-Za-z_]\w*", re.sub(r"0[xX][0-9A-Fa-f]+", "", text)):
            raise KeyError(f"{expr} does not reduce to a number ({text})")
        return eval(text, {"__builtins__": {}}) & 0xFFFFFFFF


# ----------------------------------------------------------------------------
# Specification
# ----------------------------------------------------------------------------

def list_tables(text):
    """Every list-table of a reStructuredText file as (section, title, rows), rows as lists of
    cells with their continuation lines joined."""
    lines = text.splitlines()
    tables, section = [], ""
    i = 0
    while i < len(lines):
        line = lines[i]
        if i + 1 < len(lines) and re.fullmatch(r"[~=-]{3,}", lines[i + 1]) and line.strip():
            section = line.strip()
        if not line.startswith(".. list-table::"):
            i += 1
            continue
        title = line[len(".. list-table::"):].strip()
        rows = []
        i += 1
        while i < len(lines) and (not lines[i].strip() or lines[i].startswith("   ")):
            cell = lines[i]
            if cell.startswith("   * -"):
                rows.append([cell[6:].strip()])
            elif cell.startswith("     -"):
                rows[-1].append(cell[6:].strip())
            elif cell.startswith("       ") and rows:
                rows[-1][-1] = (rows[-1][-1] + " " + cell.strip()).strip()
            i += 1
        tables.append((section, title, rows))
    return tables


def find_table(tables, head, section=None, title=None):
    found = [rows for sec, tit, rows in tables
             if rows and rows[0] == head and (section is None or sec == section) and (title is None or tit == title)]
    if len(found) != 1:
        raise LookupError(f"{len(found)} tables with columns {head}" + (f" in {section}" if section else "")
                          + (f" titled {title}" if title else ""))
    return found[0][1:]


def bit_range(text):
    """(lsb, width) of [msb:lsb] or [bit]."""
    m = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", text.strip())
    if not m:
        raise ValueError(f"no bit range in {text!r}")
    msb = int(m.group(1))
    lsb = int(m.group(2)) if m.group(2) is not None else msb
    return lsb, msb - lsb + 1


def field_mask(lsb, width):
    return ((1 << width) - 1) << lsb


def index_ranges(name):
    """Base name and index ranges of a map name such as MSTOP_TABLE[t][i], t = 0 to 19, i = 0 to 7."""
    base = re.match(r"[A-Za-z_]\w*", name).group(0)
    spans = {v: range(int(lo), int(hi) + 1) for v, lo, hi in re.findall(r"\b(\w) = (\d+) to (\d+)", name)}
    order = re.findall(r"\[(\w)\]", name) or sorted(spans)
    return base, {v: spans[v] for v in order if v in spans}


def offsets(expr, ranges):
    """Every (indices, offset) of an offset expression such as 0x400 + 0x40 x t + 4i."""
    expr = re.sub(r"(\d)([a-z])\b", r"\1 * \2", expr.replace(" x ", " * "))
    names = list(ranges)
    combos = [{}]
    for v in names:
        combos = [dict(c, **{v: n}) for c in combos for n in ranges[v]]
    return [(tuple(c[v] for v in names), eval(expr, {"__builtins__": {}}, c)) for c in combos]


def parse_map(tables):
    """Registers of the map by name: offset (a number or an expression of its indices), index
    ranges, access, reset value (None where the text gives it) and contents."""
    rows = find_table(tables, ["Offset", "Name", "Access", "Reset", "Contents"], section="Map")
    found = {}
    for offset, name, access, reset, contents in rows:
        if " to " in offset and "," in name:
            # a block laid out like the descriptor ring registers
            first = int(offset.split()[0], 16)
            for k, n in enumerate(n.strip() for n in name.split(",")):
                like = found[n.replace("STAT_", "DESC_")]
                found[n] = dict(offset=first + 4 * k, ranges={}, access=like["access"], reset=int(reset, 0),
                                contents=like["contents"])
            continue
        base, ranges = index_ranges(name)
        if base == "carrier":
            base = "CARRIER"
        found[base] = dict(offset=offset if ranges else int(offset, 16), ranges=ranges, access=access,
                           reset=None if reset == "see text" else int(reset, 0), contents=contents)
    return found


def register_map(spec_text=None):
    """Access and offsets of every register of the map, keyed by the register header's names
    (carrier registers as CAR_<name>): name -> (access, {indices: offset})."""
    tables = list_tables(spec_text if spec_text is not None else SPEC.read_text())
    found = {}
    for name, reg in parse_map(tables).items():
        if name == "CARRIER":
            continue
        spots = dict(offsets(reg["offset"], reg["ranges"])) if reg["ranges"] else {(): reg["offset"]}
        found[name] = (reg["access"], spots)
    carrier = parse_map(tables)["CARRIER"]
    for offset, name, _ in find_table(tables, ["Offset", "Name", "Fields"], section="Fields"):
        base, ranges = index_ranges(name)
        spots = {}
        for (c,), car in offsets(carrier["offset"], carrier["ranges"]):
            for idx, off in offsets(offset, ranges):
                spots[(c,) + idx] = car + off
        found["CAR_" + base] = (carrier["access"], spots)
    return found


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

class Checker:
    def __init__(self, header_text, spec_text):
        self.h = Header(header_text)
        self.spec = " ".join(spec_text.split())
        self.tables = list_tables(spec_text)
        self.errors = []
        self.checked = 0
        self.used = set()

    def expect(self, what, got, want):
        self.checked += 1
        if got != want:
            self.errors.append(f"{what}: header {fmt(got)}, specification {fmt(want)}")

    def macro(self, name, what):
        self.used.add(name)
        if not self.h.has(name):
            self.errors.append(f"{what}: {name} missing from the header")
            return None
        return self.h.value(name)

    def call(self, name, args, what):
        self.used.add(name)
        if name not in self.h.functions:
            self.errors.append(f"{what}: {name}() missing from the header")
            return None
        return self.h.value(f"{name}({', '.join(str(a) for a in args)})")

    def field(self, prefix, lsb, width, what):
        shift = self.macro(prefix + "_SHIFT", what)
        mask = self.macro(prefix + "_MASK", what)
        if shift is not None:
            self.expect(f"{what} shift", shift, lsb)
        if mask is not None:
            self.expect(f"{what} mask", mask, field_mask(lsb, width))

    # register map
    def check_map(self):
        self.map = parse_map(self.tables)
        for name, reg in self.map.items():
            what = f"{name} offset"
            if reg["ranges"]:
                for idx, off in offsets(reg["offset"], reg["ranges"]):
                    got = self.call("HND_REG_" + name, idx, what)
                    if got is None:
                        break
                    self.expect(f"{what} {list(idx)}", got, off)
            else:
                got = self.macro("HND_REG_" + name, what)
                if got is not None:
                    self.expect(what, got, reg["offset"])
            if reg["access"] not in ("RO", "RW", "RW, static", "W1C", "W1S"):
                self.errors.append(f"{name}: access type {reg['access']!r} is not one of the access rules")

        # table sizes
        for name, macro in (("ENTRY", "HND_NUM_ENTRIES"), ("CARRIER", "HND_NUM_CARRIERS"),
                            ("MSTOP_TABLE", None), ("GATE_THRESH", "HND_MSTOP_TABLES")):
            for var, span in self.map[name]["ranges"].items():
                want = len(span)
                if name == "MSTOP_TABLE":
                    macro = "HND_MSTOP_TABLES" if var == "t" else "HND_MSTOP_TABLE_REGS"
                got = self.macro(macro, f"{name} count")
                if got is not None:
                    self.expect(f"{name} count of {var}", got, want)

        # whole-register masks from the Contents column
        for name, reg in self.map.items():
            key = "CNT_*" if name.startswith("CNT_") else name.replace("STAT_", "DESC_")
            if key not in REGISTER_MASKS:
                continue
            m = re.match(r"(\[\d+(?::\d+)?\])", reg["contents"])
            if not m:
                self.errors.append(f"{name}: no bit range in the map")
                continue
            got = self.macro(REGISTER_MASKS[key], f"{name} mask")
            if got is not None:
                self.expect(f"{name} mask", got, field_mask(*bit_range(m.group(1))))

        # no offset in the header that the map does not hold
        for name in list(self.h.objects) + list(self.h.functions):
            if not name.startswith("HND_REG_") or re.search(r"_(BASE|STRIDE|OFFSET)$", name):
                continue
            reg = name[len("HND_REG_"):]
            if reg not in self.map and not reg.startswith("CAR_"):
                self.errors.append(f"{name}: the header names a register that the map does not hold")

    # fields
    def check_fields(self):
        rows = find_table(self.tables, ["Register", "Bits", "Field"], section="Fields")
        register = None
        self.fields = {}
        for reg, bits, text in rows:
            if reg:
                register = index_ranges(reg)[0]
            lsb, width = bit_range(bits)
            m = re.match(r"``(\w+)``|(log2\(N_MAX\))|(Entry 2i(?: \+ 1)?) of table|(Gate threshold|Screen threshold)"
                         r"|([A-Z][A-Z0-9_]*)\b", text)
            if not m:
                self.errors.append(f"{register} {bits}: no field name in {text!r}")
                continue
            name = next(g for g in m.groups() if g)
            self.fields.setdefault(register, []).append((name, lsb, width, text))
            prefix = FIELD_NAMES.get((register, name), f"HND_{register}_{name}")
            self.field(prefix, lsb, width, f"{register}.{name}")

        # fields stay inside 32 bits and do not overlap
        for register, fields in self.fields.items():
            seen = 0
            for name, lsb, width, _ in fields:
                mask = field_mask(lsb, width)
                if mask >> 32 or seen & mask:
                    self.errors.append(f"{register}.{name}: overlaps another field or leaves the word")
                seen |= mask

        # values that the fields name
        values = {name: int(v, 16) for name, v in re.findall(r"(TAG), (0x[0-9A-F]+)", self.field_text("ID", "TAG"))}
        self.expect("ID tag", self.macro("HND_ID_TAG", "ID tag"), values["TAG"])
        major = int(re.search(r"\((\d+)\)", self.field_text("ID", "MAJOR")).group(1))
        minor = int(re.search(r"\((\d+)\)", self.field_text("ID", "MINOR")).group(1))
        self.expect("release major", self.macro("HND_VERSION_MAJOR", "release major"), major)
        self.expect("release minor", self.macro("HND_VERSION_MINOR", "release minor"), minor)
        release = re.search(r"\(release (\d+)\.(\d+)\)", self.map["ID"]["contents"])
        if not release or (int(release.group(1)), int(release.group(2))) != (major, minor):
            self.errors.append("ID: the release in the map differs from MAJOR and MINOR of the fields")
        composed = (values["TAG"] << 16) | (major << 8) | minor
        self.expect("ID reset against its fields", self.map["ID"]["reset"], composed)
        self.expect("ID value", self.macro("HND_ID_VALUE", "ID value"), self.map["ID"]["reset"])
        self.expect("ID value 0x484E0103", self.map["ID"]["reset"], 0x484E0103)
        no_limit = int(re.search(r"(\d+) for no limit", self.field_text("GATE_THRESH", "Gate threshold")).group(1))
        self.expect("gate no-limit value", self.macro("HND_GATE_THRESH_NO_LIMIT", "gate no limit"), no_limit)
        self.expect("GATE_THRESH reset against no limit", self.map["GATE_THRESH"]["reset"], no_limit)
        none = int(re.search(r"(\d+) screens nothing", self.field_text("SCREEN_THRESH", "Screen threshold")).group(1))
        self.expect("screen value that screens nothing", self.macro("HND_SCREEN_THRESH_NONE", "screen none"), none)
        kinds = re.search(r"(\d) for a PDCCH entry and (\d) for a PBCH entry", self.field_text("ENTRY", "KIND"))
        self.expect("PDCCH kind", self.macro("HND_ENTRY_KIND_PDCCH", "kind"), int(kinds.group(1)))
        self.expect("PBCH kind", self.macro("HND_ENTRY_KIND_PBCH", "kind"), int(kinds.group(2)))

        # reset values built from the fields as the header places them
        build = 0
        for name, lsb, width, _ in self.fields["BUILD"]:
            build |= DEFAULT_BUILD[name] << self.h.value(FIELD_NAMES[("BUILD", name)] + "_SHIFT")
        self.expect("BUILD reset of the default build", build, self.map["BUILD"]["reset"])
        ctrl = 0
        for name, lsb, width, text in self.fields["CTRL"]:
            ctrl |= int(re.search(r"reset (\d)", text).group(1)) << self.h.value(f"HND_CTRL_{name}_SHIFT")
        self.expect("CTRL reset from its fields", ctrl, self.map["CTRL"]["reset"])
        status = 0
        for name, lsb, width, text in self.fields["STATUS"]:
            after = re.search(r"\((\d) after reset\)", text)
            if after:
                status |= int(after.group(1)) << self.h.value(FIELD_NAMES.get(("STATUS", name), f"HND_STATUS_{name}")
                                                              + "_SHIFT")
        self.expect("STATUS reset from its fields", status, self.map["STATUS"]["reset"])

        # every stated reset value fits the register's fields
        for name, reg in self.map.items():
            if reg["reset"] is None:
                continue
            masks = [field_mask(lsb, width) for _, lsb, width, _ in self.fields.get(name, [])]
            key = "CNT_*" if name.startswith("CNT_") else name.replace("STAT_", "DESC_")
            if key in REGISTER_MASKS:
                masks.append(self.h.value(REGISTER_MASKS[key]))
            if masks and reg["reset"] & ~sum_masks(masks):
                self.errors.append(f"{name}: reset {reg['reset']:#x} sets bits outside its fields")

    def field_text(self, register, name):
        for field, _, _, text in self.fields[register]:
            if field == name:
                return text
        raise LookupError(f"{register}.{name} not in the field table")

    # carrier record
    def check_carrier(self):
        rows = find_table(self.tables, ["Offset", "Name", "Fields"], section="Fields")
        cars = self.map["CARRIER"]["ranges"]["c"]
        stride = offsets(self.map["CARRIER"]["offset"], {"c": range(2)})
        stride = stride[1][1] - stride[0][1]
        self.expect("carrier stride", self.macro("HND_REG_CARRIER_STRIDE", "carrier stride"), stride)
        self.carrier_ranges = {}
        for offset, name, text in rows:
            base, ranges = index_ranges(name)
            self.carrier_ranges[base] = ranges
            first = offsets(offset, ranges or {})
            local = self.macro(f"HND_CAR_{base}0" if ranges else f"HND_CAR_{base}", f"{base} local offset")
            if local is not None:
                self.expect(f"{base} local offset", local, first[0][1])
            for c in cars:
                for idx, off in first:
                    got = self.call(f"HND_REG_CAR_{base}", (c,) + idx, f"carrier {c} {base}")
                    if got is None:
                        break
                    self.expect(f"carrier {c} {base} {list(idx)}", got, self.h.value(f"HND_REG_CARRIER({c})") + off)
            if base == "SIZES":
                for p, bits in enumerate(re.findall(rf"A(\d) in (\[\d+:\d+\])", text)):
                    lsb, width = bit_range(bits[1])
                    self.expect(f"SIZES A{bits[0]} shift", self.h.value(f"HND_CAR_SIZE_SHIFT({bits[0]})"), lsb)
                    self.expect(f"SIZES A{bits[0]} mask", self.h.value(f"HND_CAR_SIZE_MASK({bits[0]})"),
                                field_mask(lsb, width))
                    self.used.update({"HND_CAR_SIZE_SHIFT", "HND_CAR_SIZE_MASK"})
            else:
                lsb, width = bit_range(re.match(r"\[[\d:]+\]", text).group(0))
                got = self.macro(CARRIER_MASKS[base], f"{base} mask")
                if got is not None:
                    self.expect(f"{base} mask", got, field_mask(lsb, width))

    # interrupt causes
    def check_irq(self):
        rows = find_table(self.tables, ["Bit", "Cause", "Set when"], section="Interrupt")
        for bit, cause, _ in rows:
            got = self.macro(f"HND_IRQ_{cause}", f"IRQ {cause}")
            if got is not None:
                self.expect(f"IRQ {cause} bit", got, int(bit))

    # ring records
    def check_records(self):
        m = re.search(r"with (\d+) bytes for a descriptor and (\d+) bytes for a status record", self.spec)
        self.expect("descriptor bytes", self.macro("HND_DESC_BYTES", "descriptor size"), int(m.group(1)))
        self.expect("status record bytes", self.macro("HND_STAT_BYTES", "status size"), int(m.group(2)))
        head = ["Beat bits", "Word, bits", "Field", "Contents"]
        desc = (find_table(self.tables, head, title="Beat 0") + find_table(self.tables, head, title="Beat 3"))
        stat = find_table(self.tables, ["Bits", "Word, bits", "Field", "Contents"], section="Status record")
        for record, rows in (("DESC", desc), ("STAT", stat)):
            for _, place, name, text in rows:
                if name == "reserved":
                    continue
                m = re.fullmatch(r"(\d+), (\[\d+(?::\d+)?\])", place)
                if not m:
                    self.errors.append(f"{record} {name}: cannot read {place!r}")
                    continue
                word = int(m.group(1))
                lsb, width = bit_range(m.group(2))
                prefix = f"HND_{record}_W{word}_{RECORD_NAMES.get(name, name.upper())}"
                if width == 1 and not self.h.has(prefix + "_MASK"):
                    got = self.macro(prefix, f"{record} {name}")
                    if got is not None:
                        self.expect(f"{record} word {word} {name}", got, field_mask(lsb, width))
                else:
                    self.field(prefix, lsb, width, f"{record} word {word} {name}")
                if name == "outcome":
                    for value, label in re.findall(r"(\d) (not detected|detected|terminated early|dropped)", text):
                        macro = {"not detected": "NOT_DETECTED", "detected": "DETECTED",
                                 "terminated early": "EARLY", "dropped": "DROPPED"}[label]
                        self.expect(f"outcome {label}", self.macro(f"HND_OUTCOME_{macro}", "outcome"), int(value))
                if record == "DESC" and name == "kind":
                    m = re.search(r"(\d) for an RNTI match, (\d) for a PBCH match", text)
                    self.expect("descriptor RNTI kind", self.macro("HND_DESC_KIND_RNTI", "kind"), int(m.group(1)))
                    self.expect("descriptor PBCH kind", self.macro("HND_DESC_KIND_PBCH", "kind"), int(m.group(2)))
                if record == "DESC" and name == "list":
                    m = re.search(r"(\d+) or (\d+)", text)
                    self.expect("short list", self.macro("HND_DESC_LIST_SHORT", "list"), int(m.group(1)))
                    self.expect("full list", self.macro("HND_DESC_LIST_FULL", "list"), int(m.group(2)))

    # table geometry, window bases and strides, and aliases of one-bit masks
    def check_geometry(self):
        for name in ("ENTRY", "CARRIER", "MSTOP_TABLE"):
            reg = self.map[name]
            table = offsets(reg["offset"], {v: range(2) for v in reg["ranges"]})
            self.expect(f"{name} base", self.macro(f"HND_REG_{name}_BASE", f"{name} base"), table[0][1])
            if name == "MSTOP_TABLE":
                stride = offsets(reg["offset"], {"t": range(2), "i": range(1)})
                self.expect("table stride", self.macro("HND_REG_MSTOP_TABLE_STRIDE", "table stride"),
                            stride[1][1] - stride[0][1])
        for name in ("GATE_THRESH", "SCREEN_THRESH"):
            local = offsets(self.map[name]["offset"], {"t": range(1)})[0][1] - offsets(self.map["MSTOP_TABLE"]["offset"],
                                                                                        {"t": range(1), "i": range(1)})[0][1]
            self.expect(f"{name} offset in its window", self.macro(f"HND_REG_{name}_OFFSET", name), local)
            m = re.search(rf"{name}\[t\], at offset (0x[0-9A-F]+) of its window", self.spec)
            self.expect(f"{name} offset in the text", local, int(m.group(1), 16) if m else None)
        rntis = self.carrier_ranges["RNTI"]["j"]
        self.expect("RNTIs per carrier", self.macro("HND_NUM_RNTIS", "RNTI count"), len(rntis))
        regs = len(self.map["MSTOP_TABLE"]["ranges"]["i"])
        self.expect("metric-stop steps", self.macro("HND_MSTOP_STEPS", "steps"), 2 * regs)
        m = re.search(r"c is the AL code \(0 for AL1 up to (\d) for AL16\)", self.spec)
        levels = int(m.group(1)) + 1
        self.expect("metric-stop levels", self.macro("HND_MSTOP_LEVELS", "levels"), levels)
        m = re.search(r"so it is 0 to (\d), and the job uses table t = (\d)c \+ class", self.spec)
        classes = int(m.group(1)) + 1
        self.expect("code classes", self.macro("HND_MSTOP_CLASSES", "classes"), classes)
        for level in range(levels):
            for cls in range(classes):
                self.expect(f"table of level {level} class {cls}", self.call("HND_MSTOP_TABLE_INDEX", (level, cls), "index"),
                            int(m.group(2)) * level + cls)
        for name in ("COMMIT_PENDING", "TABLE_COUNT", "MARGIN_THRESH", "BUS_ERR_STICKY"):
            mask = self.h.value(f"HND_{name}_MASK")
            self.expect(f"{name} shift", self.macro(f"HND_{name}_SHIFT", name), (mask & -mask).bit_length() - 1)
        for alias in ("HND_BUILD_ADAPTIVE", "HND_CTRL_AL_ENABLE", "HND_CTRL_SCREEN_ENABLE", "HND_STATUS_CFG_IDLE"):
            self.expect(f"{alias} against its mask", self.macro(alias, alias), self.h.value(alias + "_MASK"))

    def check_unused(self):
        """Every value of the header is compared with the specification."""
        for name in list(self.h.objects) + list(self.h.functions):
            if name not in self.used:
                self.errors.append(f"{name}: the header holds a value that no check compares")

    def check_pbch(self):
        m = re.search(r"the size A = (\d+) of the PBCH payload", self.spec)
        self.expect("PBCH payload size", self.macro("HND_PBCH_A", "PBCH A"), int(m.group(1)))
        m = re.search(r"AL code other than (\d) \(AL8\)", self.spec)
        self.expect("PBCH AL code", self.macro("HND_ENTRY_PBCH_AL", "PBCH AL"), int(m.group(1)))

    def run(self):
        for step in (self.check_map, self.check_fields, self.check_carrier, self.check_irq, self.check_records,
                     self.check_pbch, self.check_geometry, self.check_unused):
            try:
                step()
            except (LookupError, ValueError, AttributeError, KeyError) as exc:
                self.errors.append(f"{step.__name__}: {exc!r}")
        return self.errors


def sum_masks(masks):
    total = 0
    for mask in masks:
        total |= mask
    return total


def fmt(value):
    return f"{value:#x}" if isinstance(value, int) else repr(value)


def check(header=HEADER, spec=SPEC):
    checker = Checker(pathlib.Path(header).read_text(), pathlib.Path(spec).read_text())
    return checker.run(), checker.checked


def main():
    errors, checked = check()
    for error in errors:
        print(f"MISMATCH {error}")
    print(f"register header: {checked} values compared with the interface specification, {len(errors)} mismatches")
    return 1 if errors or checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
