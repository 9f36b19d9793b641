"""Bit-exact list decoder with CRC state, early termination and the engine's CRC events."""
from dataclasses import dataclass

import numpy as np

from .tables import CRC_LEN, crc_columns, interleaver

LIST_SIZE = 8
MSTOP_STEPS = 16
MSTOP_FRAC = 4
MSTOP_ENTRY_MAX = 0xFFF
# Single table of release 1.0, fitted as one table for the three accuracy points. Jobs that carry
# one table (engine vectors, unit tests) default to it.
MSTOP_TABLE_RESET = (166, 166, 246, 393, 463, 549, 686, 875, 978, 1169, 1312, 1480, 1618, 1762, 1908, 1908)
# Every entry at its maximum: the stop fires only far above any decode seen on the model
MSTOP_TABLE_OFF = (MSTOP_ENTRY_MAX,) * MSTOP_STEPS

# Stop tables by level and code class, table index 4 * level + class
MSTOP_LEVELS = (1, 2, 4, 8, 16)
MSTOP_CODE_CLASSES = 4
MSTOP_TABLE_COUNT = len(MSTOP_LEVELS) * MSTOP_CODE_CLASSES
MSTOP_BOUND_MAX = 0xFF

# Reset values: the only place in the model where they are written down
MSTOP_BOUNDS_RESET = (56, 80, 164)
MSTOP_TABLES_RESET = (
    # AL1
    (104, 104, 104, 104, 151, 151, 192, 245, 284, 284, 320, 324, 382, 400, 400, 400),
    MSTOP_TABLE_OFF,
    MSTOP_TABLE_OFF,
    MSTOP_TABLE_OFF,
    # AL2
    (189, 189, 189, 189, 403, 403, 490, 617, 823, 823, 884, 967, 1059, 1177, 1239, 1243),
    (170, 170, 170, 170, 286, 286, 374, 425, 595, 595, 680, 742, 782, 838, 863, 863),
    (164, 164, 164, 164, 277, 277, 324, 331, 380, 448, 497, 519, 565, 583, 583, 583),
    MSTOP_TABLE_OFF,
    # AL4
    (348, 348, 348, 348, 624, 624, 894, 1248, 1571, 1571, 1768, 2128, 2407, 2668, 2887, 2954),
    (328, 328, 328, 328, 643, 643, 893, 1299, 1596, 1596, 1838, 2049, 2260, 2519, 2614, 2614),
    (340, 340, 340, 340, 676, 676, 863, 1012, 1131, 1301, 1496, 1683, 1870, 2002, 2083, 2113),
    (235, 235, 235, 235, 320, 448, 537, 615, 721, 806, 941, 977, 1005, 1005, 1023, 1023),
    # AL8
    (593, 593, 593, 593, 904, 904, 1111, 1488, 1780, 1780, 1972, 2284, 2468, 2754, 3118, 3258),
    (559, 559, 559, 559, 888, 888, 1042, 1352, 1555, 1555, 1784, 1991, 2220, 2387, 2544, 2613),
    (506, 506, 506, 506, 814, 814, 933, 1193, 1271, 1438, 1583, 1765, 1871, 1994, 2083, 2128),
    (176, 176, 266, 436, 490, 589, 685, 752, 828, 918, 1001, 1014, 1079, 1098, 1098, 1098),
    # AL16
    (555, 555, 555, 555, 855, 855, 1052, 1409, 1696, 1696, 1906, 2159, 2357, 2628, 2890, 2946),
    (555, 555, 555, 555, 845, 845, 1017, 1253, 1564, 1564, 1703, 1951, 2139, 2278, 2465, 2537),
    (536, 536, 536, 536, 811, 811, 963, 1181, 1275, 1485, 1623, 1751, 1933, 2057, 2118, 2139),
    (186, 186, 276, 452, 521, 632, 711, 748, 836, 947, 1031, 1052, 1123, 1127, 1170, 1170),
)
LLR_MAX = 127
PM_MAX = 4095
NORM_MAX = 65535
FAST_NODE_MAX = 32
NUM_RNTIS = 8
# The PBCH check is hypothesis 8 of each path's mask, after the eight RNTIs
PBCH_HYP = NUM_RNTIS
DCI_HYPS = (1 << NUM_RNTIS) - 1

# Node classes
LEAF = "leaf"
RATE0 = "rate0"
RATE1 = "rate1"
REP = "rep"
SPC = "spc"
SPLIT = "split"

# Node account of a decode, the basis of the cycle estimate in dv/model/cycles.py
PE_LANES = 8
LEND_WORDS = 8
ACCT_OPS = 0
ACCT_WORDS = 1
ACCT_FROZEN = 2
ACCT_LEAF_FORK = 3
ACCT_RATE0 = 4
ACCT_REP = 5
ACCT_NODE = 6
ACCT_NODE_FORK = 7
ACCT_NODE_WORDS = 8
ACCT_LEN = 9


def _op_words(size, share, every=False):
    """Cycles of one f or g pass over size LLRs a path that uses the PEs of share slots.

    Before the first fork the lone path borrows all eight slots' PEs, but only for a pass of at
    least share words, as the engine lends them. In a list of L < 8 each live path holds the PEs
    of 8 / L slots on every pass (every)."""
    words = -(-size // PE_LANES)
    if share > 1 and (every or words >= share):
        return -(-words // share)
    return words


@dataclass
class DecodeJob:
    n_log: int
    k: int
    a: int
    info_mask: tuple
    ch: np.ndarray
    rnti: tuple = (0,) * NUM_RNTIS
    rnti_valid: int = 0
    et_enable: bool = False
    mstop_table: tuple = MSTOP_TABLE_RESET
    fast: bool = False
    dci: bool = True
    pbch: bool = False
    al: int = 0
    mstop_tables: tuple = None
    mstop_bounds: tuple = MSTOP_BOUNDS_RESET
    # Engine saturation limits, widened only by the fixed-point study
    llr_max: int = LLR_MAX
    pm_max: int = PM_MAX


@dataclass
class Match:
    rnti_idx: int
    rnti: int
    metric: int
    margin: int
    path: int
    payload: int
    pbch: bool = False


@dataclass
class Event:
    kind: str
    count: int = 0
    active: int = 0
    parent: tuple = (0,) * LIST_SIZE
    bits: tuple = (0,) * LIST_SIZE
    metric: tuple = (0,) * LIST_SIZE


@dataclass
class DecodeResult:
    early: bool
    early_cause: str
    matches: list
    active: int
    metrics: tuple
    normsum: int
    marks: int
    all_failed: bool
    events: list
    syndromes: tuple
    payloads: tuple
    tie16: bool = False
    forks: int = 0
    steps: int = 0
    norm_trace: list = None
    acct_trace: list = None
    end_trace: list = None
    stat_trace: list = None
    acct: tuple = ()
    mean: int = 0


class _Stop(Exception):
    pass


def mstop_step(end, n_log):
    """Table step of a node that ends before bit position end: the sixteenth holding its last bit."""
    return ((end - 1) << 4) >> n_log


def mstop_level(al):
    """Level code of an aggregation level: 0 for AL1 up to 4 for AL16."""
    return MSTOP_LEVELS.index(al)


def mstop_code_class(k, bounds):
    """Code class of K: how many class boundaries it reaches. Out-of-order boundaries count the same way."""
    return sum(k >= bound for bound in bounds)


def mstop_table_index(al, k, bounds):
    return MSTOP_CODE_CLASSES * mstop_level(al) + mstop_code_class(k, bounds)


def job_table(job):
    """Metric-stop table of a job: the one of its level and class when the job carries all tables."""
    if job.mstop_tables is None:
        return job.mstop_table
    return job.mstop_tables[mstop_table_index(job.al, job.k, job.mstop_bounds)]


def mstop_limits(table, mean):
    """Normalization-sum limit of each step; None means no metric stop."""
    if table is None:
        return None
    return [(entry * mean) >> MSTOP_FRAC for entry in table]


def ones_term(k):
    """CRC24C syndrome of the 24 leading ones of a DCI with K - 24 payload bits."""
    cols = crc_columns()
    term = 0
    for d in range(k, k + CRC_LEN):
        term ^= cols[d]
    return term


def start_mask(job):
    return (job.rnti_valid & DCI_HYPS if job.dci else 0) | (int(job.pbch) << PBCH_HYP)


def satpm(value, limit=PM_MAX):
    return min(max(int(value), 0), limit)


def hard(x):
    return (np.asarray(x) < 0).astype(np.int64)


def cost(x, u):
    """c(x, u) elementwise."""
    x = np.asarray(x)
    return np.where(hard(x) != u, np.abs(x), 0)


def f_node(a, b):
    sign = np.where((a < 0) ^ (b < 0), -1, 1)
    return sign * np.minimum(np.abs(a), np.abs(b))


def g_node(a, b, u, limit=LLR_MAX):
    return np.clip(np.where(u == 0, b + a, b - a), -limit, limit)


def polar_transform(bits):
    """x = u G for G the size-fold Kronecker power of [[1, 0], [1, 1]] (its own inverse)."""
    out = np.array(bits, dtype=np.int64) & 1
    size = out.shape[-1]
    half = 1
    while half < size:
        view = out.reshape(out.shape[:-1] + (size // (2 * half), 2, half))
        view[..., 0, :] ^= view[..., 1, :]
        half *= 2
    return out


def classify(mask, fast, n):
    size = len(mask)
    if size == 1:
        return LEAF
    if not fast:
        return SPLIT
    info = sum(mask)
    if info == 0:
        return RATE0 if size <= n // 2 else SPLIT
    if size <= FAST_NODE_MAX:
        if info == size:
            return RATE1
        if info == 1 and mask[-1]:
            return REP
        if size >= 4 and info == size - 1 and not mask[0]:
            return SPC
    return SPLIT


class Decoder:
    """One decode of one job. Slots are the rows 0..7 of every per-path array."""

    def __init__(self, job: DecodeJob, record_events=True, record_norm=False, list_size=LIST_SIZE):
        assert list_size in (1, 2, 4, 8)
        self.job = job
        self.list_size = list_size
        self.norm_trace = [] if record_norm else None
        self.n = 1 << job.n_log
        self.mask = tuple(bool(b) for b in job.info_mask)
        assert len(self.mask) == self.n and sum(self.mask) == job.k
        self.record_events = record_events
        self.events = []

        self.active = np.zeros(LIST_SIZE, dtype=bool)
        self.active[0] = True
        self.pm = np.zeros(LIST_SIZE, dtype=np.int64)
        self.normsum = 0

        ch = np.asarray(job.ch, dtype=np.int64)
        self.alpha = [np.zeros((LIST_SIZE, 1 << s), dtype=np.int64) for s in range(job.n_log + 1)]
        self.alpha[job.n_log][:] = ch
        self.beta_left = [np.zeros((LIST_SIZE, 1 << max(s - 1, 0)), dtype=np.int64)
                          for s in range(job.n_log + 1)]
        mean = int(np.abs(ch).sum()) >> job.n_log
        self.mstop_limits = mstop_limits(job_table(job), mean)

        # CRC state per slot
        k = job.k
        cols = crc_columns()
        self.cols = cols
        self.pi = interleaver(k)
        self.ones = ones_term(k)
        self.syn = [0] * LIST_SIZE
        self.rmask = [start_mask(job)] * LIST_SIZE
        self.failed = [False] * LIST_SIZE
        self.payload = [0] * LIST_SIZE
        self.bit_index = 0

        self.tie16 = False
        self.forks = 0
        self.steps = 0
        self.acct = np.zeros(ACCT_LEN, dtype=np.int64)
        self.acct_trace = [] if record_norm else None
        self.end_trace = [] if record_norm else None
        self.node_end = 0
        self.early_cause = ""

        # Frozen penalty and magnitude per slot, and their traces at each normalization
        self.frozen_pen = np.zeros(LIST_SIZE, dtype=np.int64)
        self.frozen_mag = np.zeros(LIST_SIZE, dtype=np.int64)
        self.stat_trace = [] if record_norm else None
        self.all_failed = False

    # list operations

    def _permute(self, parent):
        idx = np.asarray(parent)
        for s in range(len(self.alpha)):
            self.alpha[s] = self.alpha[s][idx]
            self.beta_left[s] = self.beta_left[s][idx]
        self.syn = [self.syn[p] for p in parent]
        self.rmask = [self.rmask[p] for p in parent]
        self.failed = [self.failed[p] for p in parent]
        self.payload = [self.payload[p] for p in parent]
        self.frozen_pen = self.frozen_pen[idx]
        self.frozen_mag = self.frozen_mag[idx]

    def _normalize(self):
        low = int(self.pm[self.active].min())
        self.pm[self.active] -= low
        self.normsum = min(NORM_MAX, self.normsum + low)
        self.steps += 1
        if self.norm_trace is not None:
            self.norm_trace.append(self.normsum)
            self.acct_trace.append(self.acct.copy())
            self.end_trace.append(self.node_end)
            self.stat_trace.append(self._stats())
        if (self.job.et_enable and self.mstop_limits is not None
                and self.normsum > self.mstop_limits[mstop_step(self.node_end, self.job.n_log)]):
            self.early_cause = "metric"
            raise _Stop()

    def _stats(self):
        """Best slot's frozen penalty and magnitude, the lowest unmarked metric and the live slot count."""
        act = [s for s in range(LIST_SIZE) if self.active[s]]
        best = min(act, key=lambda s: (self.pm[s], s))
        unmarked = [int(self.pm[s]) for s in act if not self.failed[s]]
        return (int(self.frozen_pen[best]), int(self.frozen_mag[best]),
                min(unmarked) if unmarked else PM_MAX + 1, len(unmarked))

    def _op_cycles(self, size):
        if self.forks == 0:
            return _op_words(size, LEND_WORDS)
        return _op_words(size, LIST_SIZE // self.list_size, every=True)

    def _fork(self, cost0, cost1):
        """Rank the 2L candidates, place survivors, normalize. Returns (parent, bits)."""
        cands = []
        for s in range(LIST_SIZE):
            for b, c in ((0, cost0[s]), (1, cost1[s])):
                metric = satpm(self.pm[s] + c, self.job.pm_max) if self.active[s] else 0
                cands.append((0 if self.active[s] else 1, metric, 2 * s + b))
        n_act = int(self.active.sum())
        if n_act == self.list_size:
            if len({c[1] for c in cands if not c[0]}) == 1:
                self.tie16 = True
        cands.sort()
        survivors = cands[: min(self.list_size, 2 * n_act)]
        keep = {c[2]: c[1] for c in survivors}

        parent = [0] * LIST_SIZE
        bits = [0] * LIST_SIZE
        metric = [0] * LIST_SIZE
        new_active = [False] * LIST_SIZE
        movers = []
        for s in range(LIST_SIZE):
            if not self.active[s]:
                continue
            has0, has1 = (2 * s) in keep, (2 * s + 1) in keep
            if has0 or has1:
                b = 0 if has0 else 1
                parent[s], bits[s], metric[s], new_active[s] = s, b, keep[2 * s + b], True
            if has0 and has1:
                movers.append(s)
        free = [s for s in range(self.list_size) if not new_active[s]]
        for s, slot in zip(movers, free):
            parent[slot], bits[slot], metric[slot], new_active[slot] = s, 1, keep[2 * s + 1], True

        self._permute(parent)
        self.active = np.array(new_active)
        self.pm = np.array(metric, dtype=np.int64)
        self.forks += 1
        return parent, bits

    def _apply_bit(self, slot, bit):
        p = self.pi[self.bit_index]
        k, a = self.job.k, self.job.a
        if bit:
            self.syn[slot] ^= self.cols[k - 1 - p]
            if p < a:
                self.payload[slot] |= 1 << p
        if self.job.et_enable and p >= a:
            j = p - a
            d = CRC_LEN - 1 - j
            sbit = (self.syn[slot] >> d) & 1
            ones = (self.ones >> d) & 1
            if sbit:
                self.rmask[slot] &= ~(1 << PBCH_HYP)
            if j < 8:
                if sbit != ones:
                    self.rmask[slot] &= ~DCI_HYPS
            else:
                for r in range(NUM_RNTIS):
                    if (self.rmask[slot] >> r) & 1 and ones ^ ((self.job.rnti[r] >> d) & 1) != sbit:
                        self.rmask[slot] &= ~(1 << r)
            if self.rmask[slot] == 0:
                self.failed[slot] = True

    def _check_failed(self):
        act = [s for s in range(LIST_SIZE) if self.active[s]]
        self.all_failed = all(self.failed[s] for s in act)
        if self.job.et_enable and self.all_failed:
            self.early_cause = "crc"
            raise _Stop()

    def _active_byte(self):
        return sum(1 << s for s in range(LIST_SIZE) if self.active[s])

    def _fork_event(self, parent, bits, count):
        """Forks with count 1 apply one information bit to every new slot."""
        if count:
            for s in range(LIST_SIZE):
                if self.active[s]:
                    self._apply_bit(s, bits[s])
            self.bit_index += 1
        if self.record_events:
            act = self._active_byte()
            self.events.append(Event("FORK", count, act,
                                     tuple(parent[s] if self.active[s] else 0 for s in range(LIST_SIZE)),
                                     tuple(bits[s] if (count and self.active[s]) else 0
                                           for s in range(LIST_SIZE))))
        self._check_failed()

    def _bits_events(self, ubits, positions):
        """Information bits of a Rate-1 or SPC node, in ascending u order, 8 to an event."""
        for start in range(0, len(positions), 8):
            chunk = positions[start:start + 8]
            words = [0] * LIST_SIZE
            for t, pos in enumerate(chunk):
                for s in range(LIST_SIZE):
                    if self.active[s]:
                        b = int(ubits[s, pos])
                        self._apply_bit(s, b)
                        words[s] |= b << t
                self.bit_index += 1
            if self.record_events:
                self.events.append(Event("BITS", len(chunk), self._active_byte(), bits=tuple(
                    words[s] if self.active[s] else 0 for s in range(LIST_SIZE))))
            self._check_failed()

    # tree walk

    def _node(self, s, start):
        size = 1 << s
        mask = self.mask[start:start + size]
        kind = classify(mask, self.job.fast, self.n)
        alpha = self.alpha[s]
        if kind != SPLIT:
            self.node_end = start + size
        if kind == LEAF:
            x = alpha[:, 0]
            self.acct[ACCT_LEAF_FORK if mask[0] else ACCT_FROZEN] += 1
            if not mask[0]:
                for slot in range(LIST_SIZE):
                    if self.active[slot]:
                        self.pm[slot] = satpm(self.pm[slot] + cost(x[slot], 0), self.job.pm_max)
                self.frozen_pen += cost(x, 0)
                self.frozen_mag += np.abs(x)
                self._normalize()
                return np.zeros((LIST_SIZE, 1), dtype=np.int64)
            parent, bits = self._fork(cost(x, 0), cost(x, 1))
            self._normalize()
            self._fork_event(parent, bits, 1)
            return np.array(bits, dtype=np.int64).reshape(LIST_SIZE, 1)
        if kind != SPLIT:
            self.acct[{RATE0: ACCT_RATE0, REP: ACCT_REP}.get(kind, ACCT_NODE)] += 1
            self.acct[ACCT_NODE_WORDS] += -(-size // PE_LANES)
        if kind == RATE0:
            add = cost(alpha, 0).sum(axis=1)
            for slot in range(LIST_SIZE):
                if self.active[slot]:
                    self.pm[slot] = satpm(self.pm[slot] + add[slot], self.job.pm_max)
            self.frozen_pen += add
            self.frozen_mag += np.abs(alpha).sum(axis=1)
            self._normalize()
            return np.zeros((LIST_SIZE, size), dtype=np.int64)
        if kind == REP:
            parent, bits = self._fork(cost(alpha, 0).sum(axis=1), cost(alpha, 1).sum(axis=1))
            self._normalize()
            self._fork_event(parent, bits, 1)
            return np.repeat(np.array(bits, dtype=np.int64).reshape(LIST_SIZE, 1), size, axis=1)
        if kind in (RATE1, SPC):
            return self._rate1_spc(s, start, kind)

        half = size // 2
        self.acct[ACCT_OPS] += 1
        self.acct[ACCT_WORDS] += self._op_cycles(half)
        self.alpha[s - 1] = f_node(alpha[:, :half], alpha[:, half:])
        self.beta_left[s] = self._node(s - 1, start)
        self.acct[ACCT_OPS] += 1
        self.acct[ACCT_WORDS] += self._op_cycles(half)
        alpha = self.alpha[s]
        self.alpha[s - 1] = g_node(alpha[:, :half], alpha[:, half:], self.beta_left[s], self.job.llr_max)
        right = self._node(s - 1, start + half)
        left = self.beta_left[s]
        return np.concatenate([left ^ right, right], axis=1)

    def _rate1_spc(self, s, start, kind):
        size = 1 << s
        alpha = self.alpha[s]
        mag = np.abs(alpha)
        beta = hard(alpha)
        idx = np.arange(size)
        order = np.array([np.lexsort((idx, mag[slot])) for slot in range(LIST_SIZE)])
        rows = np.arange(LIST_SIZE)
        if kind == RATE1:
            for t in range(min(self.list_size - 1, size)):
                x = alpha[rows, order[:, t]]
                self.acct[ACCT_NODE_FORK] += 1
                parent, bits = self._fork(cost(x, 0), cost(x, 1))
                beta, order = beta[parent], order[parent]
                alpha = self.alpha[s]
                beta[rows, order[:, t]] = bits
                self._normalize()
                self._fork_event(parent, bits, 0)
            info = list(range(size))
        else:
            q0 = order[:, 0]
            odd = beta.sum(axis=1) & 1
            for slot in range(LIST_SIZE):
                if self.active[slot] and odd[slot]:
                    beta[slot, q0[slot]] ^= 1
                    self.pm[slot] = satpm(self.pm[slot] + mag[slot, q0[slot]], self.job.pm_max)
            for t in range(1, min(self.list_size, size)):
                q0 = order[:, 0]
                qt = order[:, t]
                keep_bit = beta[rows, qt]
                at_hard = beta[rows, q0] == hard(alpha[rows, q0])
                mag = np.abs(alpha)
                flip_cost = np.where(at_hard, mag[rows, qt] + mag[rows, q0], mag[rows, qt] - mag[rows, q0])
                cost0 = np.where(keep_bit == 0, 0, flip_cost)
                cost1 = np.where(keep_bit == 1, 0, flip_cost)
                self.acct[ACCT_NODE_FORK] += 1
                parent, bits = self._fork(cost0, cost1)
                beta, order = beta[parent], order[parent]
                alpha = self.alpha[s]
                q0 = order[:, 0]
                qt = order[:, t]
                flipped = beta[rows, qt] != np.asarray(bits)
                beta[rows, qt] = bits
                beta[rows, q0] ^= flipped.astype(np.int64)
                self._normalize()
                self._fork_event(parent, bits, 0)
            info = list(range(1, size))
        ubits = polar_transform(beta)
        self._bits_events(ubits, info)
        return beta

    def run(self):
        early = False
        try:
            self._node(self.job.n_log, 0)
        except _Stop:
            early = True
        return self._result(early)

    def _result(self, early):
        act = [s for s in range(LIST_SIZE) if self.active[s]]
        metrics = tuple(int(self.pm[s]) if self.active[s] else 0 for s in range(LIST_SIZE))
        marks = sum(1 << s for s in act if self.failed[s])
        matches = []
        if not early:
            if self.record_events:
                self.events.append(Event("END", active=self._active_byte(), metric=metrics))
            job = self.job
            hyps = []
            if job.dci:
                for r in range(NUM_RNTIS):
                    if not (job.rnti_valid >> r) & 1:
                        continue
                    if any((job.rnti_valid >> q) & 1 and job.rnti[q] == job.rnti[r] for q in range(r)):
                        continue
                    hyps.append((r, job.rnti[r] & 0xFFFF, self.ones ^ (job.rnti[r] & 0xFFFF)))
            if job.pbch:
                hyps.append((PBCH_HYP, 0, 0))
            for r, value, expected in hyps:
                passing = [s for s in act if not self.failed[s] and self.syn[s] == expected]
                if not passing:
                    continue
                win = min(passing, key=lambda s: (metrics[s], s))
                others = [metrics[s] for s in act if s != win]
                margin = max(0, min(others) - metrics[win]) if others else PM_MAX
                matches.append(Match(r, value, metrics[win], margin, win, self.payload[win], r == PBCH_HYP))
        return DecodeResult(early, self.early_cause, matches, self._active_byte(), metrics, self.normsum,
                            marks, self.all_failed, self.events, tuple(self.syn), tuple(self.payload),
                            self.tie16, self.forks, self.steps, norm_trace=self.norm_trace,
                            acct_trace=self.acct_trace, end_trace=self.end_trace,
                            stat_trace=self.stat_trace, acct=tuple(self.acct),
                            mean=int(np.abs(self.job.ch).sum()) >> self.job.n_log)


def decode(job: DecodeJob, record_events=True, record_norm=False, list_size=LIST_SIZE):
    return Decoder(job, record_events, record_norm, list_size).run()
