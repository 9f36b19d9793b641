"""Scheduler and result writer at transaction level: walk, jobs, records, descriptors, rings."""
from dataclasses import dataclass, field

import numpy as np

from . import adaptive
from .code import build_code, rate_recover
from .decoder import (LIST_SIZE, MSTOP_BOUNDS_RESET, MSTOP_CODE_CLASSES, MSTOP_TABLE_COUNT, MSTOP_TABLE_OFF, DecodeJob,
                      decode, mstop_code_class, mstop_table_index)

NUM_CARRIERS = 4
NUM_SIZES = 4
NUM_JOBS = 64
CCE_LLRS = 108
CCES_PER_HALF = 256
A_MIN, A_MAX = 12, 140
CLOSED_SLOT_DEPTH = 4
RING_IDX_MOD = 1 << 16
DESC_BYTES = 64
STAT_BYTES = 16

OUT_NOT_DETECTED = 0
OUT_DETECTED = 1
OUT_EARLY = 2
OUT_DROPPED = 3
# Job outcome of a screened job. It never appears in a record, whose outcome is one of the four above.
OUT_SCREENED = 4

# invalid_t bit positions, bad_al is bit 0
BAD_AL, EMPTY_MASK, SIZE_RANGE, K_ABOVE_E, CCE_RANGE, PBCH_FORM = (1 << i for i in range(6))

KIND_PDCCH = 0
KIND_PBCH = 1
PBCH_A = 32
PBCH_AL = 3

# CCE-energy pre-screen
SOFT_MAGNITUDE_MAX = 31
ENERGY_MAX = CCE_LLRS * SOFT_MAGNITUDE_MAX
SCREEN_THRESH_MAX = 0xFFF
SCREEN_ENABLE_RESET = True
# Reset thresholds in energy per CCE, table 4 x level + class, from screen_study. The only
# place in the model where they are written down, and hnd_pkg holds the same values.
SCREEN_THRESH_RESET = (
    564, 700, 930, 0,        # AL1
    513, 565, 647, 1012,     # AL2
    494, 521, 552, 683,      # AL4
    492, 505, 522, 585,      # AL8
    494, 501, 508, 543,      # AL16
)


@dataclass
class Entry:
    first_cce: int
    al: int
    carrier: int
    size_mask: int
    prio: int
    kind: int = KIND_PDCCH

    def sizes(self, carrier):
        """Selected size positions and their payload sizes, in ascending position."""
        if self.kind == KIND_PBCH:
            return [(0, PBCH_A)]
        return [(p, carrier.size_a[p]) for p in range(NUM_SIZES) if (self.size_mask >> p) & 1]


@dataclass
class Carrier:
    rnti: tuple = (0,) * 8
    rnti_valid: int = 0
    size_a: tuple = (0,) * NUM_SIZES
    cce_base: int = 0
    cce_count: int = 0


@dataclass
class SlotTable:
    slot: int
    entries: list
    carriers: list

    @property
    def count(self):
        return len(self.entries)


@dataclass
class Job:
    index: int
    carrier: int
    first_cce: int
    al: int
    a: int
    prio: int
    entry: int
    store_cce: int
    dci: bool = False
    pbch: bool = False

    def name(self, kind):
        if kind == KIND_PBCH:
            self.pbch = True
        else:
            self.dci = True

    @property
    def key(self):
        return (self.carrier, self.first_cce, self.al, self.a)

    @property
    def k(self):
        return self.a + 24

    @property
    def e(self):
        return CCE_LLRS << self.al


@dataclass
class EntryWalk:
    reason: int = 0
    missing: bool = False
    jobs: dict = field(default_factory=dict)     # size position -> job index
    full: set = field(default_factory=set)       # size positions that found the job table full


@dataclass
class Walk:
    jobs: list
    entries: list
    merged: int

    def dispatch_order(self):
        return [j.index for j in sorted(self.jobs, key=lambda j: (j.prio, -j.al, j.index))]


def validate(entry: Entry, carrier: Carrier):
    reason = 0
    if entry.al > 4:
        reason |= BAD_AL
    if entry.kind == KIND_PBCH:
        if entry.al != PBCH_AL or entry.size_mask:
            reason |= PBCH_FORM
        sizes = []
    else:
        if entry.size_mask == 0:
            reason |= EMPTY_MASK
        sizes = [a for _, a in entry.sizes(carrier)]
    if any(a < A_MIN or a > A_MAX for a in sizes):
        reason |= SIZE_RANGE
    if entry.al <= 4:
        cces = 1 << entry.al
        if any(a + 24 > CCE_LLRS * cces for a in sizes):
            reason |= K_ABOVE_E
        if entry.first_cce + cces > carrier.cce_count or carrier.cce_base + entry.first_cce + cces > CCES_PER_HALF:
            reason |= CCE_RANGE
    return reason


def walk(table: SlotTable, valid_map):
    """One request per selected size, in table order; valid_map[c] is the store's valid bit of CCE c."""
    jobs, by_key, entries, merged = [], {}, [], 0
    for index, entry in enumerate(table.entries):
        carrier = table.carriers[entry.carrier]
        state = EntryWalk(reason=validate(entry, carrier))
        entries.append(state)
        if state.reason:
            continue
        base = carrier.cce_base + entry.first_cce
        if not all(valid_map[base + i] for i in range(1 << entry.al)):
            state.missing = True
            continue
        for pos, a in entry.sizes(carrier):
            key = (entry.carrier, entry.first_cce, entry.al, a)
            if key in by_key:
                job = jobs[by_key[key]]
                job.prio = min(job.prio, entry.prio)
                merged += 1
            elif len(jobs) == NUM_JOBS:
                state.full.add(pos)
                continue
            else:
                job = Job(len(jobs), entry.carrier, entry.first_cce, entry.al, a, entry.prio, index, base)
                by_key[key] = job.index
                jobs.append(job)
            job.name(entry.kind)
            state.jobs[pos] = job.index
    return Walk(jobs, entries, merged)


LANES = 16
CCE_BEATS = 7


def cce_beats(llrs):
    """One CCE packet: seven 96-bit TDATA words, lane j in bits [6j+5:6j], lanes 12 to 15 of beat 6 zero."""
    codes = [int(v) & 0x3F for v in llrs]
    assert len(codes) == CCE_LLRS
    beats = []
    for b in range(CCE_BEATS):
        word = 0
        for lane, code in enumerate(codes[LANES * b:LANES * (b + 1)]):
            word |= code << (6 * lane)
        beats.append(word)
    return beats


def soft_magnitude(value):
    """|LLR| of a soft bit given as a signed value or a 6-bit code, with -32 counted as 31."""
    value = int(value) & 0x3F
    if value >= 32:
        value -= 64
    return min(abs(value), SOFT_MAGNITUDE_MAX)


def cce_energy(llrs):
    """Energy of one CCE: the sum of its 108 soft-bit magnitudes."""
    assert len(llrs) == CCE_LLRS
    return sum(soft_magnitude(v) for v in llrs)


def cce_energy_beats(beats):
    """Energy of one CCE packet of seven TDATA words, lanes 12 to 15 of beat 6 ignored."""
    assert len(beats) == CCE_BEATS
    llrs = [(beats[b] >> (6 * lane)) & 0x3F for b in range(CCE_BEATS) for lane in range(LANES)]
    return cce_energy(llrs[:CCE_LLRS])


def job_energy(job: Job, store):
    """Energy of a job: its AL CCEs at store addresses store_cce to store_cce + AL - 1."""
    return sum(cce_energy(store[job.store_cce + i][:CCE_LLRS]) for i in range(1 << job.al))


def screen_index(job: Job, bounds=MSTOP_BOUNDS_RESET):
    """Threshold entry of a job, the same 4 x level + class as its stop table."""
    return MSTOP_CODE_CLASSES * job.al + mstop_code_class(job.k, bounds)


def screen_rule(energy, threshold, cces):
    """A job is screened when its energy is below threshold x AL, so a threshold of 0 screens nothing."""
    return energy < threshold * cces


def screen_jobs(result: Walk, store, thresholds, bounds=MSTOP_BOUNDS_RESET, enable=True):
    """Indices of the jobs of a walk that the screen retires, with the enable the slot took at its turn."""
    if not enable:
        return frozenset()
    return frozenset(job.index for job in result.jobs
                     if screen_rule(job_energy(job, store), thresholds[screen_index(job, bounds)], 1 << job.al))


def job_llrs(job: Job, store):
    """e[108 i + j] = LLR j of the job's CCE i, from store[cce][0..107] (6-bit codes)."""
    return np.concatenate([np.asarray(store[job.store_cce + i][:CCE_LLRS]) for i in range(1 << job.al)])


def engine_job(job: Job, table: SlotTable, store, *, et_enable=False, mstop_table=MSTOP_TABLE_OFF, fast=False,
               mstop_tables=None, mstop_bounds=MSTOP_BOUNDS_RESET):
    code = build_code(job.k, job.e)
    carrier = table.carriers[job.carrier]
    ch = rate_recover(code, job_llrs(job, store))
    return DecodeJob(code.n_log, job.k, job.a, code.info_mask, ch, tuple(carrier.rnti), carrier.rnti_valid,
                     et_enable, tuple(mstop_table), fast, job.dci, job.pbch, 1 << job.al, mstop_tables=mstop_tables,
                     mstop_bounds=mstop_bounds)


def decode_job(job: Job, table: SlotTable, store, *, record_events=False, **options):
    return decode(engine_job(job, table, store, **options), record_events)


@dataclass
class JobResult:
    early: bool
    matches: list           # decoder matches of the last pass, ascending RNTI index
    passed: list            # matches at or above MARGIN_THRESH, each gives one descriptor
    list_size: int = LIST_SIZE
    al_enabled: bool = False
    escalated: bool = False
    first_stopped: bool = False     # a stop of either kind ended the first pass
    metric_stopped: bool = False    # the metric stop ended some pass
    screened: bool = False          # retired by the screen, never decoded


def screened_result():
    return JobResult(False, [], [], screened=True)


def job_result(decoded, margin_thresh):
    return JobResult(decoded.early, decoded.matches, [m for m in decoded.matches if m.margin >= margin_thresh],
                     metric_stopped=decoded.early_cause == "metric", first_stopped=decoded.early)


def adaptive_job_result(job: Job, table: SlotTable, store, *, et_enable, al_enable, margin_thresh, gate_entries,
                        gate_rule, mstop_tables, mstop_bounds, fast=True):
    """Both passes of a job under the settings it latched. gate_rule(entry) gives the gate of
    the job's own table entry."""
    djob = engine_job(job, table, store, et_enable=et_enable, fast=fast, mstop_tables=mstop_tables,
                      mstop_bounds=mstop_bounds)
    entry = gate_entries[mstop_table_index(djob.al, djob.k, mstop_bounds)]
    settings = adaptive.Settings(et_enable=et_enable, adaptive=al_enable, margin_thresh=margin_thresh)
    res = adaptive.decode_job(djob, settings, gate_rule(entry))
    return JobResult(res.last.early, res.last.matches, res.reported, res.list_sizes[-1], al_enable, res.escalated,
                     first_stopped=res.passes[0].early,
                     metric_stopped=any(p.early_cause == "metric" for p in res.passes))


def match_kind(match):
    return KIND_PBCH if match.pbch else KIND_PDCCH


def job_outcome(result: JobResult, kind=KIND_PDCCH):
    """Outcome of a job for the entries of one kind: only matches of that kind count."""
    if result is None:
        return OUT_DROPPED
    if result.screened:
        return OUT_SCREENED
    if any(match_kind(m) == kind for m in result.passed):
        return OUT_DETECTED
    return OUT_EARLY if result.early else OUT_NOT_DETECTED


@dataclass
class StatusRecord:
    slot: int
    entry: int
    outcome: int = OUT_NOT_DETECTED
    invalid: bool = False
    missing_cce: bool = False
    lost_desc: bool = False
    not_walked: bool = False
    size_mask: int = 0
    size_detected: int = 0
    size_early: int = 0
    size_dropped: int = 0
    size_screened: int = 0
    first_cce: int = 0
    al: int = 0
    carrier: int = 0
    prio: int = 0
    reason: int = 0
    kind: int = KIND_PDCCH

    def value(self):
        v = self.slot & 0xFFFF
        v |= (self.entry & 0x3F) << 16
        v |= (self.outcome & 3) << 24
        v |= int(self.invalid) << 26
        v |= int(self.missing_cce) << 27
        v |= int(self.lost_desc) << 28
        v |= int(self.not_walked) << 29
        v |= (self.size_mask & 0xF) << 32
        v |= (self.size_detected & 0xF) << 36
        v |= (self.size_early & 0xF) << 40
        v |= (self.size_dropped & 0xF) << 44
        v |= (self.first_cce & 0xFF) << 48
        v |= (self.al & 7) << 56
        v |= (self.kind & 1) << 59
        v |= (self.carrier & 3) << 60
        v |= (self.prio & 3) << 62
        v |= (self.reason & 0x3F) << 64
        v |= (self.size_screened & 0xF) << 70
        return v

    def to_bytes(self):
        return self.value().to_bytes(STAT_BYTES, "little")


def not_walked_records(slot, count):
    return [StatusRecord(slot, i, OUT_DROPPED, not_walked=True) for i in range(count)]


def entry_records(table: SlotTable, result: Walk, job_results, lost_jobs=frozenset(), cut=None):
    """Records in table order.

    job_results[j] is a JobResult, or None for a job dropped at the abort. lost_jobs holds a (job, kind) pair
    for each kind of descriptor that a job lost at a full ring. With cut set, the walk was cut by a strobe:
    entries from cut on were never walked and every job of the slot is dropped.
    """
    records = []
    for index, entry in enumerate(table.entries):
        if cut is not None and index >= cut:
            records.append(StatusRecord(table.slot, index, OUT_DROPPED, not_walked=True))
            continue
        walked = result.entries[index]
        rec = StatusRecord(table.slot, index, size_mask=entry.size_mask, first_cce=entry.first_cce, al=entry.al,
                           carrier=entry.carrier, prio=entry.prio, reason=walked.reason, kind=entry.kind)
        records.append(rec)
        if walked.reason:
            rec.invalid = True
            continue
        if walked.missing:
            rec.missing_cce = True
            continue
        outcomes = []
        for pos, _ in entry.sizes(table.carriers[entry.carrier]):
            if pos in walked.full:
                out = OUT_DROPPED
            else:
                j = walked.jobs[pos]
                out = OUT_DROPPED if cut is not None else job_outcome(job_results[j], entry.kind)
                rec.lost_desc |= (j, entry.kind) in lost_jobs
            outcomes.append(out)
            rec.size_detected |= int(out == OUT_DETECTED) << pos
            rec.size_early |= int(out == OUT_EARLY) << pos
            rec.size_dropped |= int(out == OUT_DROPPED) << pos
            rec.size_screened |= int(out == OUT_SCREENED) << pos
        decoded = [o for o in outcomes if o != OUT_SCREENED]
        if OUT_DETECTED in outcomes:
            rec.outcome = OUT_DETECTED
        elif OUT_DROPPED in outcomes:
            rec.outcome = OUT_DROPPED
        elif decoded and all(o == OUT_EARLY for o in decoded):
            rec.outcome = OUT_EARLY
        else:
            rec.outcome = OUT_NOT_DETECTED
    return records


@dataclass
class Descriptor:
    slot: int
    entry: int
    carrier: int
    first_cce: int
    al: int
    a: int
    rnti_idx: int
    rnti: int
    metric: int
    margin: int
    job: int
    payload: int
    path: int
    early_build: bool
    et_enabled: bool
    cycles: int = 0
    kind: int = KIND_PDCCH
    list_size: int = LIST_SIZE
    al_enabled: bool = False
    escalated: bool = False

    def beats(self):
        b0 = (self.slot & 0xFFFF) | (self.entry & 0x3F) << 16 | (self.carrier & 3) << 22
        b0 |= (self.first_cce & 0xFF) << 24 | (self.al & 7) << 32 | (self.a & 0xFF) << 40
        b0 |= (self.rnti_idx & 7) << 48 | (self.kind & 1) << 51
        b0 |= (self.rnti & 0xFFFF) << 64 | (self.metric & 0xFFF) << 80
        b0 |= (self.margin & 0xFFF) << 96 | (self.job & 0x3F) << 112
        b1 = b2 = 0
        for i in range(self.a):
            if (self.payload >> i) & 1:
                if i < 128:
                    b1 |= 1 << (127 - i)
                else:
                    b2 |= 1 << (255 - i)
        b3 = (min(self.cycles, 0xFFFF)) | (self.path & 7) << 16 | int(self.early_build) << 19
        b3 |= int(self.et_enabled) << 20 | (self.list_size & 0x1F) << 21 | int(self.al_enabled) << 26
        b3 |= int(self.escalated) << 27
        return [b0, b1, b2, b3]

    def to_bytes(self):
        return b"".join(b.to_bytes(16, "little") for b in self.beats())


def descriptors(slot, job: Job, result: JobResult, *, early_build, et_enabled):
    return [Descriptor(slot, job.entry, job.carrier, job.first_cce, job.al, job.a, 0 if m.pbch else m.rnti_idx,
                       m.rnti, m.metric, m.margin, job.index, m.payload, m.path, early_build, et_enabled,
                       kind=match_kind(m), list_size=result.list_size, al_enabled=result.al_enabled,
                       escalated=result.escalated) for m in result.passed]


class Ring:
    """One record ring: WR_IDX, full check and addresses."""

    def __init__(self, base, size_log, record_bytes, rd_idx=0, wr_idx=0):
        self.base = base & ~(record_bytes - 1)
        self.size_log = size_log
        self.record_bytes = record_bytes
        self.rd_idx = rd_idx
        self.wr_idx = wr_idx
        self.overflows = 0

    def full(self):
        return (self.wr_idx - self.rd_idx) % RING_IDX_MOD >= (1 << self.size_log)

    def issue(self):
        """Address of the next record, or None when the ring is full and the record is dropped."""
        if self.full():
            self.overflows += 1
            return None
        addr = self.base + (self.wr_idx % (1 << self.size_log)) * self.record_bytes
        self.wr_idx = (self.wr_idx + 1) % RING_IDX_MOD
        return addr


class SlotQueue:
    """Decoding slot and waiting slots across turns (interface specification, Waiting slots)."""

    def __init__(self):
        self.decoding = None          # (slot, count, state) with state walking, decoding or closed
        self.waiting = []             # [slot, count, closed]
        self.lost = []

    def turn(self, slot, count):
        if self.decoding is not None and self.decoding[2] == "walking":
            self.decoding = (self.decoding[0], self.decoding[1], "cut")
        for waiting in self.waiting:
            waiting[2] = True
        if len(self.waiting) == CLOSED_SLOT_DEPTH:
            self.lost.append(slot)
            return False
        self.waiting.append([slot, count, False])
        return True

    def start_next(self):
        """The previous slot handed off its end. Returns (slot, count, walk) of the new decoding slot."""
        if not self.waiting:
            self.decoding = None
            return None
        slot, count, closed = self.waiting.pop(0)
        self.decoding = (slot, count, "closed" if closed else "walking")
        return slot, count, not closed

    def walk_done(self):
        if self.decoding is not None and self.decoding[2] == "walking":
            self.decoding = (self.decoding[0], self.decoding[1], "decoding")


def slot_counters(records, job_results, merged, closed=False):
    """CNT_JOBS, CNT_MERGED, CNT_DETECTED, CNT_EARLY, CNT_DROPPED, CNT_INVALID, CNT_MISSING and
    CNT_SCREENED. A job counts in CNT_JOBS only when an engine decoded it."""
    if closed:
        return dict(jobs=0, merged=0, detected=0, early=0, dropped=len(records), invalid=0, missing=0, screened=0)
    return dict(
        jobs=sum(1 for r in job_results.values() if r is not None and not r.screened),
        merged=merged,
        detected=sum(r.outcome == OUT_DETECTED for r in records),
        early=sum(r.outcome == OUT_EARLY for r in records),
        dropped=sum(r.outcome == OUT_DROPPED for r in records),
        invalid=sum(r.invalid for r in records),
        missing=sum(r.missing_cce for r in records),
        screened=sum(1 for r in job_results.values() if r is not None and r.screened),
    )


def run_slot(table: SlotTable, store, valid_map, *, margin_thresh=0, et_enable=True, early_build=True,
             mstop_table=MSTOP_TABLE_OFF, fast=True, dropped=frozenset(), cut=None, screen_enable=False,
             screen_thresholds=SCREEN_THRESH_RESET, bounds=MSTOP_BOUNDS_RESET):
    """Whole slot with no ring overflow: jobs, dispatch order, results, descriptors and records.
    Screened jobs are left out of the dispatch order."""
    result = walk(table, valid_map)
    et = et_enable and early_build
    screened = screen_jobs(result, store, screen_thresholds, bounds, screen_enable)
    job_results = {}
    for job in result.jobs:
        if cut is not None or job.index in dropped:
            job_results[job.index] = None
            continue
        if job.index in screened:
            job_results[job.index] = screened_result()
            continue
        decoded = decode_job(job, table, store, et_enable=et, mstop_table=mstop_table, fast=fast)
        job_results[job.index] = job_result(decoded, margin_thresh)
    descs = {j.index: descriptors(table.slot, j, job_results[j.index], early_build=early_build, et_enabled=et_enable)
             for j in result.jobs if job_results[j.index] is not None}
    records = entry_records(table, result, job_results, cut=cut)
    dispatch = [j for j in result.dispatch_order() if j not in screened]
    return dict(walk=result, dispatch=dispatch, results=job_results, descriptors=descs,
                records=records, counters=slot_counters(records, job_results, result.merged))


def main():
    from .candidate import qpsk_channel, quantize, random_payload, transmit_bits

    rng = np.random.default_rng(7)
    carriers = [Carrier(tuple(int(v) for v in rng.integers(0, 0x10000, 8)), 0xFF, (20, 40, 60, 140), 16 * c, 16)
                for c in range(NUM_CARRIERS)]
    table = SlotTable(3, [Entry(0, 2, 0, 0b0011, 1), Entry(0, 2, 0, 0b0110, 0), Entry(8, 3, 1, 0b0001, 2),
                          Entry(0, 5, 0, 0b0001, 0), Entry(15, 1, 2, 0b0001, 0), Entry(4, 1, 3, 0b0001, 3)],
                      carriers)
    store = [np.zeros(CCE_LLRS, dtype=np.int64) for _ in range(CCES_PER_HALF)]
    valid = [True] * CCES_PER_HALF
    valid[16 * 3 + 5] = False
    payload = random_payload(40, rng)
    soft = quantize(qpsk_channel(transmit_bits(payload, carriers[0].rnti[3], 64, 432), None, rng))
    for i in range(4):
        store[i] = soft[CCE_LLRS * i:CCE_LLRS * (i + 1)]
    out = run_slot(table, store, valid)
    print("dispatch", out["dispatch"])
    for rec in out["records"]:
        print(f"record {rec.entry}: {rec.to_bytes().hex()}")
    for j, descs in out["descriptors"].items():
        for d in descs:
            print(f"descriptor job {j}: {d.to_bytes().hex()}")
    print("counters", out["counters"])


if __name__ == "__main__":
    main()
