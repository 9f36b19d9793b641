"""Slot, table-walk and result-ring transaction model of hnd_top, on the bit-exact decoder."""
from dataclasses import dataclass, field

from . import sched
from .adaptive import AL_ENABLE_RESET, GATE_ENTRIES_RESET, gate_rule
from .decoder import (MSTOP_BOUNDS_RESET, MSTOP_ENTRY_MAX, MSTOP_STEPS, MSTOP_TABLE_COUNT, MSTOP_TABLES_RESET,
                      NUM_RNTIS)

NUM_CARRIERS = 4
TABLE_DEPTH = 64
NUM_SIZES = 4
QUEUE_DEPTH = 4
CCE_LLRS = 108
STORE_CCES = 256

OUT_DROPPED = 3

MSTOP_REGS = MSTOP_STEPS // 2
MSTOP_BOUND_COUNT = 3
STATUS_CFG_IDLE = 1 << 4
# Static configuration: written only while STATUS.CFG_IDLE is set, otherwise PSLVERR and no change
STATIC_REGS = ("MSTOP_BOUNDS", "MSTOP_TABLE", "GATE_THRESH", "SCREEN_THRESH")

ID_VALUE = 0x484E0103

# Register map of the interface specification: offset and access of each register by its name
# in the register header. Indexed registers give their first offset and their strides.
RO, RW, STATIC, W1C, W1S = "RO", "RW", "RW, static", "W1C", "W1S"
PLAIN_REGS = {
    "ID": (0x000, RO), "BUILD": (0x004, RO), "CTRL": (0x008, RW), "COMMIT": (0x00C, W1S),
    "TABLE_COUNT": (0x010, RW), "MARGIN_THRESH": (0x014, RW), "STATUS": (0x01C, RO),
    "IRQ_ENABLE": (0x020, RW), "IRQ_PENDING": (0x024, W1C), "SLOT_COUNT": (0x028, RO),
    "BUS_ERR_STATUS": (0x02C, W1C),
    "DESC_BASE_LO": (0x030, RW), "DESC_BASE_HI": (0x034, RW), "DESC_SIZE_LOG": (0x038, RW),
    "DESC_WR_IDX": (0x03C, RO), "DESC_RD_IDX": (0x040, RW),
    "STAT_BASE_LO": (0x050, RW), "STAT_BASE_HI": (0x054, RW), "STAT_SIZE_LOG": (0x058, RW),
    "STAT_WR_IDX": (0x05C, RO), "STAT_RD_IDX": (0x060, RW),
    "CNT_SLOT": (0x080, RO), "CNT_JOBS": (0x084, RO), "CNT_MERGED": (0x088, RO), "CNT_DETECTED": (0x08C, RO),
    "CNT_EARLY": (0x090, RO), "CNT_DROPPED": (0x094, RO), "CNT_INVALID": (0x098, RO), "CNT_MISSING": (0x09C, RO),
    "ERR_FRAMING": (0x0A0, RO), "ERR_STROBE": (0x0A4, RO), "ERR_DESC_OVF": (0x0A8, RO),
    "ERR_STAT_OVF": (0x0AC, RO), "ERR_BUS": (0x0B0, RO), "ERR_SLOT_LOST": (0x0B4, RO),
    "CNT_ESCALATED": (0x0B8, RO), "CNT_SCREENED": (0x0BC, RO), "MSTOP_BOUNDS": (0x0C0, STATIC),
}
# name: (base, stride of i, count of i, stride of j, count of j, access)
INDEXED_REGS = {
    "ENTRY": (0x100, 4, 64, 0, 1, RW),
    "CAR_RNTI": (0x200, 0x40, 4, 4, 8, RW),
    "CAR_RNTI_VALID": (0x220, 0x40, 4, 0, 1, RW),
    "CAR_SIZES": (0x224, 0x40, 4, 0, 1, RW),
    "CAR_CCE_BASE": (0x228, 0x40, 4, 0, 1, RW),
    "CAR_CCE_COUNT": (0x22C, 0x40, 4, 0, 1, RW),
    "MSTOP_TABLE": (0x400, 0x40, 20, 4, 8, STATIC),
    "GATE_THRESH": (0x420, 0x40, 20, 0, 1, STATIC),
    "SCREEN_THRESH": (0x424, 0x40, 20, 0, 1, STATIC),
}
APB_ADDR_MASK = 0xFFF


def register_at(offset):
    """(name, i, j) of the register at a byte offset, or None where the offset is unmapped.
    Address bits 1:0 are ignored."""
    word = offset & APB_ADDR_MASK & ~3
    for name, (base, _) in PLAIN_REGS.items():
        if word == base:
            return name, 0, 0
    for name, (base, stride_i, count_i, stride_j, count_j, _) in INDEXED_REGS.items():
        for i in range(count_i):
            for j in range(count_j):
                if word == base + stride_i * i + stride_j * j:
                    return name, i, j
    return None


def register_access(name):
    return PLAIN_REGS[name][1] if name in PLAIN_REGS else INDEXED_REGS[name][5]


def lane_mask(strobe):
    return sum(0xFF << (8 * n) for n in range(4) if (strobe >> n) & 1)


CTRL_ENABLE = 1 << 0
CTRL_ET_ENABLE = 1 << 1
CTRL_AL_ENABLE = 1 << 2
CTRL_SCREEN_ENABLE = 1 << 3


IRQ_SLOT_DONE = 0
IRQ_DESC_WRITTEN = 1
IRQ_RING_OVERFLOW = 2
IRQ_BUS_ERROR = 3
IRQ_STREAM_ERROR = 4
IRQ_OVERRUN = 5

# Slot modes: walked in full, cut by a strobe while pending, closed before its walk, lost
WALKED = "walked"
CUT = "cut"
CLOSED = "closed"
LOST = "lost"


def u16(value):
    return value & 0xFFFF


@dataclass
class Carrier:
    rnti: list = field(default_factory=lambda: [0] * NUM_RNTIS)
    rnti_valid: int = 0
    sizes: list = field(default_factory=lambda: [0] * NUM_SIZES)
    cce_base: int = 0
    cce_count: int = 0

    def copy(self):
        return Carrier(list(self.rnti), self.rnti_valid, list(self.sizes), self.cce_base, self.cce_count)


@dataclass
class Bank:
    count: int = 0
    carriers: list = field(default_factory=lambda: [Carrier() for _ in range(NUM_CARRIERS)])
    entries: list = field(default_factory=lambda: [0] * TABLE_DEPTH)

    def copy(self):
        return Bank(self.count, [c.copy() for c in self.carriers], list(self.entries))


@dataclass
class Entry:
    first_cce: int
    al: int
    carrier: int
    size_mask: int
    prio: int
    kind: int = sched.KIND_PDCCH

    @classmethod
    def decode_word(cls, word):
        return cls(word & 0xFF, (word >> 8) & 7, (word >> 12) & 3, (word >> 16) & 0xF, (word >> 24) & 3,
                   (word >> 28) & 1)

    def word(self):
        return (self.first_cce | (self.al << 8) | (self.carrier << 12) | (self.size_mask << 16)
                | (self.prio << 24) | (self.kind << 28))


def entry_word(first_cce, al, carrier, size_mask, prio=0, kind=sched.KIND_PDCCH):
    return Entry(first_cce, al, carrier, size_mask, prio, kind).word()


def pbch_word(first_cce, carrier, prio=0, al=sched.PBCH_AL, size_mask=0):
    return entry_word(first_cce, al, carrier, size_mask, prio, sched.KIND_PBCH)


@dataclass
class Job:
    index: int
    carrier: int
    first_cce: int
    al: int
    a: int
    entry: int
    prio: int
    outcome: int
    descs: list
    result: sched.JobResult = None


@dataclass
class Desc:
    job: int
    beats: tuple
    written: bool = True
    maybe_lost: bool = False      # written unless it is among the ones lost at a full ring
    setting: int = None           # label of the settings it is expected under, where a write met the slot


@dataclass
class Record:
    entry: int
    jobs: list
    alts: list
    written: bool = True


@dataclass
class SlotResult:
    number: int
    count: int
    mode: str
    jobs: list
    descs: list
    records: list
    counters: tuple
    lost_descs: int = 0
    old_setting: int = None
    switch: str = None
    et_switch: bool = False       # the CTRL write changed ET_ENABLE, so settings are named by its value
    escalated_range: tuple = None  # CNT_ESCALATED bounds of a slot that met a live-register write


@dataclass
class Slot:
    number: int
    count: int
    bank: Bank
    cces: dict
    ctrl: dict
    mode: str = WALKED
    switch: tuple = None          # (register, old settings, new settings) of a write while it decodes


def stat_record(slot, entry, outcome, not_walked=0):
    return sched.StatusRecord(slot, entry, outcome, not_walked=bool(not_walked)).value()


def desc_kind(desc):
    return (desc.beats[0] >> 51) & 1


class Ring:
    def __init__(self):
        self.base = 0
        self.size_log = 0
        self.wr = 0
        self.rd = 0

    def take(self):
        """One record reaches the writer: True if it is written, False if the ring is full."""
        if u16(self.wr - self.rd) >= (1 << self.size_log):
            return False
        self.wr = u16(self.wr + 1)
        return True


def tables_key(tables):
    return tuple(tuple(table) for table in tables)


class TopModel:
    """Follows the register writes, stream packets and strobes of a case and gives every
    slot's descriptors, status records and counters, with the outcomes a strobe may cut."""

    def __init__(self, fast=True, early_build=True, adaptive_build=True):
        self.fast = fast
        self.early_build = early_build
        # The adaptive list needs the fast-node build, and a plain build leaves it out
        self.adaptive_build = adaptive_build and fast
        self.reset()

    def reset(self):
        self.shadow = Bank()
        self.active = Bank()
        self.pending = False
        self.enable = False
        self.et_enable = True
        self.al_enable = self.adaptive_build and AL_ENABLE_RESET
        self.margin = 0
        self.mstop = [list(table) for table in MSTOP_TABLES_RESET]
        self.bounds = list(MSTOP_BOUNDS_RESET)
        self.gate = list(GATE_ENTRIES_RESET) if self.adaptive_build else [0] * MSTOP_TABLE_COUNT
        self.screen_enable = sched.SCREEN_ENABLE_RESET
        self.screen = list(sched.SCREEN_THRESH_RESET)
        self.irq_enable = 0
        self.slot_count = 0
        self.ingest = {}
        self.partial = None
        self.unfinished = []
        self.desc_ring = Ring()
        self.stat_ring = Ring()
        self.errors = dict(framing=0, strobe=0, desc_ovf=0, stat_ovf=0, bus=0, slot_lost=0)
        self.stream_error = False
        self.irq_events = 0

    def cfg_idle(self):
        """STATUS.CFG_IDLE as the script sees it once the block has settled: disabled and every
        slot checked. The case must wait for the bit before it relies on a static write."""
        return not self.enable and not self.unfinished

    def ctrl_value(self):
        return (CTRL_ENABLE * self.enable | CTRL_ET_ENABLE * self.et_enable
                | CTRL_AL_ENABLE * self.al_enable | CTRL_SCREEN_ENABLE * self.screen_enable)

    def static_value(self, name, i=0, j=0):
        """Read value of MSTOP_BOUNDS, MSTOP_TABLE(i, j), GATE_THRESH(i) or SCREEN_THRESH(i)."""
        if name == "MSTOP_BOUNDS":
            return sum(bound << (8 * n) for n, bound in enumerate(self.bounds))
        if name == "GATE_THRESH":
            return self.gate[i]
        if name == "SCREEN_THRESH":
            return self.screen[i]
        table = self.mstop[i]
        return table[2 * j] | table[2 * j + 1] << 16

    def read(self, name, i=0, j=0):
        """Read value of a register whose contents the model follows: the configuration, the
        shadow bank, the ring registers, SLOT_COUNT and the error counters (ERR_BUS only while
        no bus error was injected). An unmapped offset (RAW) reads 0."""
        if name == "RAW":
            found = register_at(i)
            return 0 if found is None else self.read(*found)
        bank = self.shadow
        rings = {"DESC": self.desc_ring, "STAT": self.stat_ring}
        if name in STATIC_REGS:
            return self.static_value(name, i, j)
        if name == "ID":
            return ID_VALUE
        if name == "CTRL":
            return self.ctrl_value()
        if name == "COMMIT":
            return int(self.pending)
        if name == "TABLE_COUNT":
            return bank.count
        if name == "MARGIN_THRESH":
            return self.margin
        if name == "IRQ_ENABLE":
            return self.irq_enable
        if name == "SLOT_COUNT":
            return self.slot_count
        # Before the first turn nothing but a stream error can be pending and no counter is latched
        if name in ("STATUS", "IRQ_PENDING", "BUS_ERR_STATUS") or name.startswith("CNT_"):
            if self.slot_count or self.unfinished:
                raise ValueError(f"no model of a read of {name} after a turn")
            if name == "STATUS":
                return 0 if self.enable else STATUS_CFG_IDLE
            return int(self.stream_error) << IRQ_STREAM_ERROR if name == "IRQ_PENDING" else 0
        if name[:5] in ("DESC_", "STAT_"):
            ring, field_name = rings[name[:4]], name[5:]
            return {"BASE_LO": ring.base & 0xFFFFFFFF, "BASE_HI": ring.base >> 32, "SIZE_LOG": ring.size_log,
                    "WR_IDX": ring.wr, "RD_IDX": ring.rd}[field_name]
        if name.startswith("ERR_"):
            return self.errors[name[4:].lower()]
        if name == "ENTRY":
            return bank.entries[i]
        carrier = bank.carriers[i]
        if name == "CAR_RNTI":
            return carrier.rnti[j]
        if name == "CAR_RNTI_VALID":
            return carrier.rnti_valid
        if name == "CAR_SIZES":
            return sum(a << (8 * p) for p, a in enumerate(carrier.sizes))
        if name == "CAR_CCE_BASE":
            return carrier.cce_base
        if name == "CAR_CCE_COUNT":
            return carrier.cce_count
        raise ValueError(f"no model of a read of {name}")

    # register writes, by the names of the register header
    def write(self, name, i=0, j=0, value=0, strobe=0xF):
        """One APB write. Returns False where the block answers PSLVERR and keeps its state.
        Only the byte lanes whose strobe is set are written, and a W1C or W1S bit acts only
        through its own lane."""
        lanes = lane_mask(strobe)
        if name == "RAW":
            found = register_at(i)
            if found is None:
                return False
            name, i, j = found
        if register_access(name) == RO:
            return False
        if name in STATIC_REGS:
            if name == "MSTOP_TABLE" and not (0 <= i < MSTOP_TABLE_COUNT and 0 <= j < MSTOP_REGS):
                raise ValueError(f"no MSTOP_TABLE({i}, {j})")
            if name in ("GATE_THRESH", "SCREEN_THRESH") and not 0 <= i < MSTOP_TABLE_COUNT:
                raise ValueError(f"no {name}({i})")
            if not self.cfg_idle():
                return False
            word = (self.static_value(name, i, j) & ~lanes) | (value & lanes)
            if name == "GATE_THRESH":
                if self.adaptive_build:
                    self.gate[i] = word & MSTOP_ENTRY_MAX
            elif name == "SCREEN_THRESH":
                self.screen[i] = word & sched.SCREEN_THRESH_MAX
            elif name == "MSTOP_BOUNDS":
                self.bounds = [(word >> (8 * n)) & 0xFF for n in range(MSTOP_BOUND_COUNT)]
            else:
                self.mstop[i][2 * j] = word & MSTOP_ENTRY_MAX
                self.mstop[i][2 * j + 1] = (word >> 16) & MSTOP_ENTRY_MAX
            return True
        if register_access(name) == RW:
            value = (self.read(name, i, j) & ~lanes) | (value & lanes)
        else:
            value &= lanes
        bank = self.shadow
        if name == "CTRL":
            al = self.adaptive_build and bool(value & CTRL_AL_ENABLE)
            self.enable = bool(value & CTRL_ENABLE)
            self._switch("CTRL", et=bool(value & CTRL_ET_ENABLE), al=al)
            self.et_enable = bool(value & CTRL_ET_ENABLE)
            self.al_enable = al
            # Sampled at the turn, so a write never reaches a slot already struck
            self.screen_enable = bool(value & CTRL_SCREEN_ENABLE)
        elif name == "COMMIT":
            if value & 1:
                self.pending = True
        elif name == "TABLE_COUNT":
            bank.count = min(value & 0x7F, TABLE_DEPTH)
        elif name == "MARGIN_THRESH":
            self._switch("MARGIN_THRESH", margin=value & 0xFFF)
            self.margin = value & 0xFFF
        elif name == "IRQ_ENABLE":
            self.irq_enable = value & 0x3F
        elif name == "IRQ_PENDING":
            if (value >> IRQ_STREAM_ERROR) & 1:
                self.stream_error = False
        elif name == "BUS_ERR_STATUS":
            pass
        elif name == "DESC_BASE_LO":
            self.desc_ring.base = (self.desc_ring.base & ~0xFFFFFFFF) | value
        elif name == "DESC_BASE_HI":
            self.desc_ring.base = (self.desc_ring.base & 0xFFFFFFFF) | ((value & 0xFF) << 32)
        elif name == "DESC_SIZE_LOG":
            self.desc_ring.size_log = value & 0xF
        elif name == "DESC_RD_IDX":
            self.desc_ring.rd = u16(value)
        elif name == "STAT_BASE_LO":
            self.stat_ring.base = (self.stat_ring.base & ~0xFFFFFFFF) | value
        elif name == "STAT_BASE_HI":
            self.stat_ring.base = (self.stat_ring.base & 0xFFFFFFFF) | ((value & 0xFF) << 32)
        elif name == "STAT_SIZE_LOG":
            self.stat_ring.size_log = value & 0xF
        elif name == "STAT_RD_IDX":
            self.stat_ring.rd = u16(value)
        elif name == "ENTRY":
            bank.entries[i] = value & 0x130F37FF
        elif name == "CAR_RNTI":
            bank.carriers[i].rnti[j] = u16(value)
        elif name == "CAR_RNTI_VALID":
            bank.carriers[i].rnti_valid = value & 0xFF
        elif name == "CAR_SIZES":
            bank.carriers[i].sizes = [(value >> (8 * p)) & 0xFF for p in range(NUM_SIZES)]
        elif name == "CAR_CCE_BASE":
            bank.carriers[i].cce_base = value & 0xFF
        elif name == "CAR_CCE_COUNT":
            bank.carriers[i].cce_count = min(value & 0x1FF, STORE_CCES)
        else:
            raise ValueError(f"no model of a write to {name}")
        return True

    def _switch(self, register, **changed):
        """A live setting written while slots are unfinished.

        A job runs with the ET_ENABLE, AL_ENABLE and MARGIN_THRESH that its engine latched when
        it took the job. Which jobs of a pending slot were taken before the write is not known
        here, so each job of a walked slot may have run with the old or the new settings.
        """
        for slot in self.unfinished:
            if slot.mode != WALKED or all(slot.ctrl[key] == value for key, value in changed.items()):
                continue
            assert slot.switch is None, "no model of two live-register writes while one slot decodes"
            slot.switch = (register, dict(slot.ctrl), dict(slot.ctrl, **changed))

    # stream
    def packet(self, addr, llrs, good=True):
        self.ingest.pop(addr, None)
        if good:
            self.ingest[addr] = list(llrs)
        else:
            self.errors["framing"] += 1
            self.stream_error = True

    def straddle(self, addr):
        """A packet part-way in at the strobe: invalid in the sealed half, tail dropped after the swap."""
        self.ingest.pop(addr, None)
        self.partial = addr

    # slot turn
    def strobe(self, state="idle", write=None):
        """state: idle (every earlier slot done), cut (the decoding slot may be anywhere),
        stalled (the decoding slot cannot hand its records over, waiting slots are closed)."""
        if not self.enable:
            if write:
                self.write(*write)
            return
        if state == "idle":
            assert not self.unfinished, "idle strobe with slots pending"
        elif state == "cut":
            for slot in self.unfinished:
                if slot.mode == WALKED:
                    slot.mode = CUT
        elif state == "stalled":
            for pos, slot in enumerate(self.unfinished):
                if slot.mode == WALKED:
                    slot.mode = CUT if pos == 0 else CLOSED
        else:
            raise ValueError(state)

        self.slot_count = u16(self.slot_count + 1)
        if self.pending:
            self.active = self.shadow.copy()
            self.pending = False
        # The turn samples SCREEN_ENABLE in the strobe cycle, before a write in that cycle lands
        screen_enable = self.screen_enable
        if write:
            self.write(*write)

        cces = self.ingest
        self.ingest = {}
        if self.partial is not None:
            self.errors["framing"] += 1
            self.stream_error = True
            self.partial = None
        slot = Slot(self.slot_count, self.active.count, self.active.copy(), cces,
                    dict(et=self.et_enable, al=self.al_enable, mstop=tables_key(self.mstop),
                         bounds=tuple(self.bounds), gate=tuple(self.gate), margin=self.margin,
                         screen=screen_enable, screen_thresh=tuple(self.screen)))
        waiting = len([s for s in self.unfinished[1:] if s.mode != LOST])
        if state == "stalled" and waiting >= QUEUE_DEPTH:
            slot.mode = LOST
            self.errors["slot_lost"] += 1
        self.unfinished.append(slot)

    def strobe_error(self):
        self.errors["strobe"] += 1
        self.stream_error = True

    # results of every unfinished slot, in slot order
    def finish(self):
        results = []
        for slot in self.unfinished:
            results.append(self._evaluate(slot))
        self.unfinished = []
        return results

    def _evaluate(self, slot):
        if slot.mode == LOST:
            return SlotResult(slot.number, 0, LOST, [], [], [], None)
        if slot.mode == CLOSED:
            records = []
            for e in range(slot.count):
                rec = Record(e, [], [("N", 0, stat_record(slot.number, e, OUT_DROPPED, not_walked=1))])
                rec.written = self.stat_ring.take()
                if not rec.written:
                    self.errors["stat_ovf"] += 1
                records.append(rec)
            return SlotResult(slot.number, slot.count, CLOSED, [], [], records,
                              (slot.number, 0, 0, 0, 0, slot.count, 0, 0, 0, 0))
        return self._walk(slot)

    def _walk(self, slot):
        bank = slot.bank
        cut = slot.mode == CUT
        carriers = [sched.Carrier(tuple(c.rnti), c.rnti_valid, tuple(c.sizes), c.cce_base, c.cce_count)
                    for c in bank.carriers]
        entries = []
        for e in range(slot.count):
            ent = Entry.decode_word(bank.entries[e])
            entries.append(sched.Entry(ent.first_cce, ent.al, ent.carrier, ent.size_mask, ent.prio, ent.kind))
        table = sched.SlotTable(slot.number, entries, carriers)
        valid = [addr in slot.cces for addr in range(STORE_CCES)]
        store = [slot.cces.get(addr, [0] * CCE_LLRS) for addr in range(STORE_CCES)]
        walked = sched.walk(table, valid)
        screened = sched.screen_jobs(walked, store, slot.ctrl["screen_thresh"], slot.ctrl["bounds"],
                                     slot.ctrl["screen"])

        # One decode per job, or one per setting where a live-register write met the slot. A
        # setting is labelled by its ET_ENABLE value for a CTRL write that changes ET_ENABLE and
        # 0 (old) or 1 (new) otherwise.
        et_switch = False
        if slot.switch is None:
            settings = {int(slot.ctrl["et"]): slot.ctrl}
        else:
            register, old, new = slot.switch
            et_switch = register == "CTRL" and old["et"] != new["et"]
            if et_switch:
                settings = {int(old["et"]): old, int(new["et"]): new}
            else:
                settings = {0: old, 1: new}
        labels = list(settings)
        switched = len(labels) > 1
        assert not (cut and switched), "no model of a live-register write while a cut slot decodes"
        results = {}
        for label, ctrl in settings.items():
            results[label] = {}
            for job in walked.jobs:
                if job.index in screened:
                    results[label][job.index] = sched.screened_result()
                else:
                    results[label][job.index] = self.job_result(job, table, store, ctrl)
        first = results[labels[0]]

        jobs, descs = [], []
        for job in walked.jobs:
            for label, ctrl in settings.items():
                beats = [tuple(d.beats()) for d in sched.descriptors(slot.number, job, results[label][job.index],
                                                                     early_build=self.early_build,
                                                                     et_enabled=ctrl["et"])]
                for b in beats:
                    descs.append(Desc(job.index, b, setting=label if switched else None))
                if label == labels[0]:
                    jobs.append(Job(job.index, job.carrier, job.first_cce, job.al, job.a, job.entry, job.prio,
                                    sched.job_outcome(first[job.index]), beats, first[job.index]))

        # Descriptors reach the writer in the order the engines finish, which the specification
        # leaves open. Within a job they are taken in RNTI index order while the ring stays full
        # to the end of the slot, so the lost ones are known exactly when at most one job has
        # descriptors, and otherwise only their number is.
        room = max(0, (1 << self.desc_ring.size_log) - u16(self.desc_ring.wr - self.desc_ring.rd))
        lost_descs = 0
        lost_jobs = set()
        if cut:
            assert len(descs) <= room, "a cut slot must not be able to fill the descriptor ring"
        elif switched:
            counts = [sum(1 for d in descs if d.setting == label) for label in labels]
            assert max(counts) <= room, "a slot that meets a live-register write must not fill the descriptor ring"
            self.desc_ring.wr = u16(self.desc_ring.wr + counts[0])
        elif len(descs) > room and (room == 0 or len({d.job for d in descs}) == 1):
            for desc in descs[room:]:
                desc.written = False
                lost_jobs.add((desc.job, desc_kind(desc)))
            self.desc_ring.wr = u16(self.desc_ring.wr + room)
            self.errors["desc_ovf"] += len(descs) - room
        elif len(descs) > room:
            lost_descs = len(descs) - room
            for desc in descs:
                desc.maybe_lost = True
            self.desc_ring.wr = u16(self.desc_ring.wr + room)
            self.errors["desc_ovf"] += lost_descs
        else:
            self.desc_ring.wr = u16(self.desc_ring.wr + len(descs))

        base = sched.entry_records(table, walked, first, lost_jobs=frozenset(lost_jobs))
        records = []
        for e, rec in enumerate(base):
            state = walked.entries[e]
            names = sorted(set(state.jobs.values()))
            if cut:
                alts = []
                for drop_mask in range(1 << len(names)):
                    partial = dict(first)
                    for i, j in enumerate(names):
                        if (drop_mask >> i) & 1:
                            partial[j] = None
                    alts.append(("C", drop_mask, sched.entry_records(table, walked, partial)[e].value()))
                alts.append(("N", 0, sched.not_walked_records(slot.number, e + 1)[e].value()))
            elif switched:
                alts = []
                for mask in range(1 << len(names)):
                    mixed = dict(first)
                    for i, j in enumerate(names):
                        mixed[j] = results[(mask >> i) & 1][j]
                    alts.append(("E", mask, sched.entry_records(table, walked, mixed)[e].value()))
            else:
                alts = [("C", 0, rec.value())]
            out = Record(e, names, alts)
            out.written = self.stat_ring.take()
            if not out.written:
                assert not cut, "a cut slot must not be able to fill the status ring"
                self.errors["stat_ovf"] += 1
            records.append(out)

        escalated_range = None
        if cut:
            # Which jobs of a cut slot finish is up to the design. Where every job escalates,
            # CNT_ESCALATED must equal the jobs seen completed (-3), otherwise it is not judged.
            every = bool(first) and all(r is not None and r.escalated for r in first.values())
            counters = (slot.number, -1, -2, -1, -1, -1, -1, -1, -3 if every else -2, -1)
        elif switched:
            # Each job ran with one of the settings, so with the adaptive list on in either of
            # them CNT_ESCALATED lies between the sums of the lower and the higher flag (-4)
            counters = (slot.number, -1, walked.merged, -1, -1, -1, -1, -1, -2, len(screened))
            if any(ctrl["al"] for ctrl in settings.values()):
                flags = [[bool(results[label][job.index] is not None and results[label][job.index].escalated)
                          for label in labels] for job in walked.jobs]
                escalated_range = (sum(min(f) for f in flags), sum(max(f) for f in flags))
                counters = counters[:8] + (-4,) + counters[9:]
        else:
            c = sched.slot_counters(base, first, walked.merged)
            counters = (slot.number, c["jobs"], c["merged"], c["detected"], c["early"], c["dropped"],
                        c["invalid"], c["missing"], sum(r.escalated for r in first.values() if r is not None),
                        c["screened"])
        return SlotResult(slot.number, slot.count, slot.mode, jobs, descs, records, counters, lost_descs,
                          labels[0] if switched else None, register if switched else None, et_switch,
                          escalated_range)

    def job_result(self, job, table, store, ctrl):
        """A job under the settings it latched: one pass with a list of 8, or with the adaptive
        list the passes that its first pass and the gate ask for."""
        return sched.adaptive_job_result(job, table, store, et_enable=self.early_build and ctrl["et"],
                                         al_enable=ctrl["al"], margin_thresh=ctrl["margin"],
                                         gate_entries=ctrl["gate"], gate_rule=gate_rule, mstop_tables=ctrl["mstop"],
                                         mstop_bounds=ctrl["bounds"], fast=self.fast)

    def consume(self):
        """Software has read both rings up to their write indices."""
        self.desc_ring.rd = self.desc_ring.wr
        self.stat_ring.rd = self.stat_ring.wr

