"""Self-tests of the reference model (pytest, or python3 -m dv.model.test_model)."""
import concurrent.futures as cf
import itertools
import multiprocessing as mp
import os
import pathlib
import re
import sys
import time
from dataclasses import replace as dataclasses_replace

import numpy as np
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrCRCDecode import nrCRCDecode
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarDecode import nrPolarDecode

from . import float_scl, sched
from .candidate import (PBCH_A, PBCH_E, PBCH_K, crc_attach, exact_llr, noise_only, pbch_crc_attach,
                        pbch_transmit_bits, polar_encode, qpsk_channel, quantize, random_payload, rate_match,
                        transmit_bits)
from .code import MODE_PUNCTURE, MODE_REPEAT, MODE_SHORTEN, build_code, rate_recover
from .decoder import (MSTOP_BOUND_MAX, MSTOP_BOUNDS_RESET, MSTOP_CODE_CLASSES, MSTOP_LEVELS, MSTOP_STEPS,
                      MSTOP_TABLE_COUNT, MSTOP_TABLE_RESET, MSTOP_TABLES_RESET, PBCH_HYP, DecodeJob, Match, decode,
                      job_table, mstop_code_class, mstop_limits, mstop_step, mstop_table_index, ones_term,
                      polar_transform)
from .gen_vectors import AL_E, et_jobs, make_job, plain_jobs
from .tables import (CRC_LEN, CRC_POLY_LOW, RELIABILITY, SUBBLOCK_PATTERN, crc_columns, crc_order_violations,
                     interleaver, subblock_map)

# TS 38.212 section 5.1, g_CRC24C(D), typed here only to check the value read from py3gpp
CRC24C_EXPONENTS = (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0)


def dci_codes():
    for e in AL_E.values():
        for k in range(36, 165):
            if k <= e:
                yield k, e


def syndrome(bits, k):
    cols = crc_columns()
    value = 0
    for d in range(k, k + CRC_LEN):
        value ^= cols[d]
    for p, bit in enumerate(bits):
        if bit:
            value ^= cols[k - 1 - p]
    return value


# tables

def test_tables():
    assert sorted(RELIABILITY.tolist()) == list(range(1024))
    assert sorted(SUBBLOCK_PATTERN.tolist()) == list(range(32))
    assert CRC_POLY_LOW == sum(1 << x for x in CRC24C_EXPONENTS if x < 24)
    for k in range(25, 165):
        assert list(interleaver(k)) == list(polar_precode_interleave(k))
        assert sorted(interleaver(k)) == list(range(k))
    for n in (32, 64, 128, 256, 512):
        assert sorted(subblock_map(n).tolist()) == list(range(n))


def test_crc_columns():
    rng = np.random.default_rng(11)
    for k in (25, 36, 100, 164):
        payload = random_payload(k - CRC_LEN, rng)
        rnti = int(rng.integers(0, 0x10000))
        assert syndrome(crc_attach(payload, rnti), k) == rnti


def test_interleaver_crc_order():
    for k in range(36, 165):
        assert crc_order_violations(k) == [], k


# code construction

def test_construction():
    assert build_code(36, 432).info_mask[:168] == (False,) * 168
    for k in range(36, 165):
        if k <= 108:
            assert build_code(k, 108).mode == (MODE_PUNCTURE if k <= 47 else MODE_SHORTEN)
            assert build_code(k, 108).n == 128
        assert build_code(k, 216).mode == (MODE_PUNCTURE if k <= 94 else MODE_SHORTEN)
        assert build_code(k, 216).n == 256
        assert build_code(k, 432).mode == MODE_PUNCTURE
        for e in (864, 1728):
            code = build_code(k, e)
            assert code.mode == MODE_REPEAT and code.n == 512
            _, info = generate_5g_ranking(k, 512)
            assert code.info_positions == sorted(info.tolist())


def test_rate_recovery():
    code = build_code(4, 200)
    assert code.n == 32 and code.mode == MODE_REPEAT
    ch = rate_recover(code, [31] * 200)
    assert (ch == 127).all()
    ch = rate_recover(code, [0x20] * 200)
    assert (ch == -127).all()
    code = build_code(36, 108)
    values = np.arange(108) % 63 - 31
    ch = rate_recover(code, values)
    y = np.zeros(128, dtype=np.int64)
    y[20:] = values
    assert np.array_equal(ch[subblock_map(128)], y)


def test_polar_transform():
    rng = np.random.default_rng(3)
    for n in (2, 8, 32, 512):
        u = rng.integers(0, 2, n)
        g = np.array([[1]])
        while g.shape[0] < n:
            g = np.kron(g, np.array([[1, 0], [1, 1]]))
        assert np.array_equal(polar_transform(u), u @ g % 2)


# decoder

def _clean_job(rng, k, e, fast, et=True):
    code = build_code(k, e)
    payload = random_payload(k - CRC_LEN, rng)
    rntis = tuple(int(v) for v in rng.integers(0, 0x10000, 8))
    tx = int(rng.integers(0, 8))
    soft = quantize(qpsk_channel(transmit_bits(payload, rntis[tx], k, e), None, rng))
    job = DecodeJob(code.n_log, k, k - CRC_LEN, code.info_mask, rate_recover(code, soft), rntis, 0xFF, et,
                    MSTOP_TABLE_RESET, fast)
    first = rntis.index(rntis[tx])
    return job, sum(int(b) << i for i, b in enumerate(payload)), first


def _noiseless_case(case):
    k, e, fast = case
    job, want, index = _clean_job(np.random.default_rng((21, k, e, fast)), k, e, fast)
    res = decode(job, record_events=False)
    assert not res.early, (k, e, fast)
    hits = [m for m in res.matches if m.rnti_idx == index]
    assert len(hits) == 1 and hits[0].payload == want and hits[0].metric == 0, (k, e, fast)


def test_noiseless_every_dci():
    # Over a thousand full decodes, spread over the cores
    cases = [(k, e, fast) for k, e in dci_codes() for fast in (False, True)]
    workers = int(os.environ.get("JOBS") or os.cpu_count() or 1)
    with cf.ProcessPoolExecutor(max_workers=workers, mp_context=mp.get_context("fork")) as pool:
        list(pool.map(_noiseless_case, cases, chunksize=16))


def test_et_keeps_list():
    for job in plain_jobs(seed=31, corrections=False)[::3]:
        off = decode(job, record_events=False)
        job.et_enable = True
        on = decode(job, record_events=False)
        if not on.early:
            assert (on.metrics, on.active, on.normsum) == (off.metrics, off.active, off.normsum)
            assert [vars(m) for m in on.matches] == [vars(m) for m in off.matches]
        else:
            assert not [m for m in off.matches]


def test_metric_stop_prefix():
    """The metric stop leaves the list alone until the first normalization over its step's limit."""
    rising = tuple(40 * (j + 1) for j in range(MSTOP_STEPS))
    jobs = et_jobs(seed=51, fast=True)[::2] + et_jobs(seed=52)[::3]
    for index, job in enumerate(jobs):
        job.mstop_table = (MSTOP_TABLE_RESET, rising)[index % 2]
        job.mstop_tables = None
        job.et_enable = False
        off = decode(job, record_events=False, record_norm=True)
        job.et_enable = True
        on = decode(job, record_events=False, record_norm=True)
        limits = mstop_limits(job.mstop_table, off.mean)
        over = [v > limits[mstop_step(end, job.n_log)] for v, end in zip(off.norm_trace, off.end_trace)]
        assert on.norm_trace == off.norm_trace[:len(on.norm_trace)]
        if on.early_cause == "metric":
            assert over.index(True) == len(on.norm_trace) - 1
        else:
            assert not any(over[:len(on.norm_trace)])


def test_metric_stop_class():
    """A job with all 20 tables stops exactly as with the table of its level and class alone."""
    rng = np.random.default_rng(53)
    bounds = (60, 100, 140)
    tables = tuple(tuple(40 * (j + 1) + 12 * t for j in range(MSTOP_STEPS)) for t in range(MSTOP_TABLE_COUNT))
    stops = 0
    for al in MSTOP_LEVELS:
        for k in (36, 80, 120, 150):
            e = 108 * al
            if k > e:
                continue
            code = build_code(k, e)
            ch = rate_recover(code, quantize(noise_only(e, -3.0, rng)))
            job = DecodeJob(code.n_log, k, k - CRC_LEN, code.info_mask, ch, (1,) * 8, 0xFF, True, fast=True,
                            al=al, mstop_tables=tables, mstop_bounds=bounds)
            own = DecodeJob(code.n_log, k, k - CRC_LEN, code.info_mask, ch, (1,) * 8, 0xFF, True,
                            tables[mstop_table_index(al, k, bounds)], True)
            a, b = decode(job, record_events=False), decode(own, record_events=False)
            assert (a.early_cause, a.steps, a.normsum) == (b.early_cause, b.steps, b.normsum)
            stops += a.early_cause == "metric"
    assert stops >= 3


def _class_by_sort(k, bounds):
    """Class of K by its place among the sorted boundaries."""
    ordered = sorted(bounds)
    return next((j for j, bound in enumerate(ordered) if k < bound), len(ordered))


def test_code_class_boundaries():
    """Every K at, just below and just above each boundary, in order, out of order and at the ends."""
    cases = [(50, 90, 130), (36, 80, 164), (60, 60, 120), (100, 100, 100), (130, 50, 90), (90, 130, 50),
             (164, 36, 80), (0, 0, 0), (255, 255, 255), (0, 128, 255), (255, 1, 37)]
    for bounds in cases:
        for bound in bounds:
            for k in (bound - 1, bound, bound + 1):
                if 0 <= k <= MSTOP_BOUND_MAX:
                    assert mstop_code_class(k, bounds) == _class_by_sort(k, bounds), (k, bounds)
        for k in range(0, MSTOP_BOUND_MAX + 1):
            assert mstop_code_class(k, bounds) == _class_by_sort(k, bounds), (k, bounds)
    assert [mstop_code_class(k, (50, 90, 130)) for k in (49, 50, 89, 90, 129, 130)] == [0, 1, 1, 2, 2, 3]
    assert [mstop_code_class(k, (130, 50, 90)) for k in (49, 50, 89, 90, 129, 130)] == [0, 1, 1, 2, 2, 3]
    assert [mstop_code_class(k, (60, 60, 120)) for k in (59, 60, 119, 120)] == [0, 2, 2, 3]
    assert all(mstop_code_class(k, MSTOP_BOUNDS_RESET) == _class_by_sort(k, MSTOP_BOUNDS_RESET)
               for k in range(36, 165))


def test_job_table_index():
    """job_table picks table 4 * level + class of the job's K, and the single table without the set."""
    tables = tuple((t,) * MSTOP_STEPS for t in range(MSTOP_TABLE_COUNT))
    for bounds in ((50, 90, 130), (130, 50, 90), (36, 36, 164), MSTOP_BOUNDS_RESET):
        for c, al in enumerate(MSTOP_LEVELS):
            for k in sorted({36, 56, 164} | {b + d for b in bounds for d in (-1, 0)} - {-1, 255}):
                job = DecodeJob(0, k, k - CRC_LEN, (), np.zeros(1), al=al, mstop_tables=tables, mstop_bounds=bounds)
                want = MSTOP_CODE_CLASSES * c + _class_by_sort(k, bounds)
                assert mstop_table_index(al, k, bounds) == want
                assert job_table(job) == tables[want]
                job.mstop_tables = None
                assert job_table(job) == job.mstop_table
    job = DecodeJob(0, 100, 76, (), np.zeros(1), al=4, mstop_tables=tables)
    assert job.mstop_bounds == MSTOP_BOUNDS_RESET
    assert job_table(job) == tables[4 * 2 + mstop_code_class(100, MSTOP_BOUNDS_RESET)]


def test_metric_stop_reset_values():
    assert len(MSTOP_TABLES_RESET) == MSTOP_TABLE_COUNT == len(MSTOP_LEVELS) * MSTOP_CODE_CLASSES
    assert all(len(t) == MSTOP_STEPS and max(t) <= 0xFFF and list(t) == sorted(t) for t in MSTOP_TABLES_RESET)
    assert len(MSTOP_BOUNDS_RESET) == 3 and all(0 <= b <= MSTOP_BOUND_MAX for b in MSTOP_BOUNDS_RESET)


def test_metric_stop_reset_copies():
    """The reset boundaries and tables of hnd_pkg are the model's, table 4 x level + class first."""
    pkg = (pathlib.Path(__file__).resolve().parents[2] / "rtl" / "hnd_pkg.sv").read_text()
    bounds = re.search(r"MstopBoundsResetValues\[MstopBounds\] = '\{([^}]*)\};", pkg)
    assert bounds, "MstopBoundsResetValues not found in hnd_pkg"
    rtl_bounds = tuple(int(v) for v in bounds.group(1).split(","))
    assert rtl_bounds == MSTOP_BOUNDS_RESET, f"hnd_pkg boundaries {rtl_bounds}, model {MSTOP_BOUNDS_RESET}"
    block = re.search(r"MstopResetEntries\[MstopTables\]\[MstopSteps\] = '\{(.*?)\};", pkg, re.S)
    assert block, "MstopResetEntries of the 20 tables not found in hnd_pkg"
    rows = re.findall(r"'\{([^{}]*)\}", block.group(1))
    differ = [t for t, (row, table) in enumerate(zip(rows, MSTOP_TABLES_RESET))
              if tuple(int(v) for v in row.split(",")) != tuple(table)]
    assert len(rows) == len(MSTOP_TABLES_RESET) and not differ, f"hnd_pkg reset tables {differ} differ from the model's"


def _check_regs():
    import importlib.util
    path = pathlib.Path(__file__).resolve().parents[2] / "scripts" / "check_regs.py"
    spec = importlib.util.spec_from_file_location("check_regs", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def test_register_header():
    """The register header against the register tables of the interface specification."""
    errors, checked = _check_regs().check()
    assert checked > 500 and not errors, "\n".join(errors[:20])


def test_model_register_map():
    """The model's register map, offsets and access types, against the map of the interface
    specification, and every other word offset unmapped in both."""
    from .top_model import APB_ADDR_MASK, INDEXED_REGS, PLAIN_REGS, register_access, register_at
    spec = _check_regs().register_map()
    model = {name: (access, {(): offset}) for name, (offset, access) in PLAIN_REGS.items()}
    for name, (base, stride_i, count_i, stride_j, count_j, access) in INDEXED_REGS.items():
        spots = {}
        for i in range(count_i):
            for j in range(count_j):
                spots[(i, j) if count_j > 1 else (i,)] = base + stride_i * i + stride_j * j
        model[name] = (access, spots)
    assert sorted(model) == sorted(spec), sorted(set(model) ^ set(spec))
    for name, (access, spots) in spec.items():
        assert model[name] == (access, spots), name
        assert register_access(name) == access, name
    mapped = {offset: (name, idx) for name, (_, spots) in spec.items() for idx, offset in spots.items()}
    for offset in range(0, APB_ADDR_MASK + 1, 4):
        found = register_at(offset)
        if offset not in mapped:
            assert found is None, hex(offset)
            continue
        name, idx = mapped[offset]
        assert found is not None and found[0] == name, hex(offset)
        assert (found[1:] if len(idx) == 2 else found[1:2]) == (idx if idx else (0,)), hex(offset)


def test_trace_replay():
    """Replays the CRC events with a plain serial CRC and checks the final check."""
    jobs = plain_jobs(seed=41, corrections=False)[::4] + et_jobs(seed=42, fast=True)[::3]
    for job in jobs:
        res = decode(job)
        if res.early_cause == "metric":
            continue
        decided = [[] for _ in range(8)]
        for ev in res.events:
            if ev.kind == "FORK":
                decided = [list(decided[ev.parent[s]]) for s in range(8)]
                if ev.count:
                    for s in range(8):
                        decided[s].append(ev.bits[s])
            elif ev.kind == "BITS":
                for s in range(8):
                    if (ev.active >> s) & 1:
                        decided[s].extend((ev.bits[s] >> t) & 1 for t in range(ev.count))
        if res.early:
            continue
        pi = interleaver(job.k)
        for m in res.matches:
            c = np.zeros(job.k, dtype=np.int64)
            c[list(pi)] = decided[m.path]
            block = np.concatenate([np.ones(CRC_LEN, dtype=np.int64), c[: job.a]])
            assert np.array_equal(nrCRCEncode(block, "24C", m.rnti)[-CRC_LEN:, 0], c[job.a:])
            assert m.payload == sum(int(b) << i for i, b in enumerate(c[: job.a]))


def test_tie_cases_present():
    zero = [job for job in plain_jobs(seed=1, corrections=False) if set(np.unique(job.ch)) <= {0, 127}]
    assert len(zero) == 2 and all(decode(job, record_events=False).tie16 for job in zero)


def test_float_agrees_at_high_snr():
    rng = np.random.default_rng(51)
    for k, e, esn0 in ((36, 216, 3.0), (80, 432, 2.0), (164, 864, 2.0), (60, 108, 6.0)):
        code = build_code(k, e)
        for _ in range(10):
            payload = random_payload(k - CRC_LEN, rng)
            received = qpsk_channel(transmit_bits(payload, 0xBEEF, k, e), esn0, rng)
            ref = float_scl.decode(code, exact_llr(received, esn0), 0xBEEF)
            ch = rate_recover(code, quantize(received))
            job = DecodeJob(code.n_log, k, k - CRC_LEN, code.info_mask, ch, (0xBEEF,) + (0,) * 7, 0x01)
            res = decode(job, record_events=False)
            assert ref is not None and np.array_equal(ref, payload)
            assert len(res.matches) == 1
            assert res.matches[0].payload == sum(int(b) << i for i, b in enumerate(payload))


def test_py3gpp_sc_on_repetition():
    """py3gpp's own rate recovery and SC decoder agree with the candidate builder where they apply (N = 512)."""
    rng = np.random.default_rng(61)
    for k, e in ((36, 864), (100, 864), (164, 1728)):
        code = build_code(k, e)
        payload = random_payload(k - CRC_LEN, rng)
        c = crc_attach(payload, 0x4321)
        llr = exact_llr(qpsk_channel(transmit_bits(payload, 0x4321, k, e), 8.0, rng), 8.0)
        rec = float_scl.recover(code, llr)
        manual = np.zeros(512)
        np.add.at(manual, subblock_map(512)[np.arange(e) % 512], llr)
        assert np.allclose(rec, manual)
        assert np.array_equal(nrPolarDecode(rec, k, e, 8, nmax=9, iil=True), c)


def test_zero_input():
    job = make_job(np.random.default_rng(1), 36, 432, kind="zero")
    res = decode(job, record_events=False)
    assert res.tie16 and res.normsum == 0 and res.metrics == (0,) * 8


# scheduler and result writer

def test_walk_and_records():
    carriers = [sched.Carrier((1, 2, 3, 4, 5, 6, 7, 8), 0xFF, (20, 40, 40, 141), 16 * c, 16) for c in range(4)]
    entries = [sched.Entry(0, 2, 0, 0b0011, 2), sched.Entry(0, 2, 0, 0b0100, 0), sched.Entry(4, 0, 0, 0b0001, 1),
               sched.Entry(4, 4, 0, 0b0001, 0), sched.Entry(0, 7, 1, 0b1000, 0), sched.Entry(0, 0, 1, 0, 0),
               sched.Entry(15, 1, 2, 0b0001, 0), sched.Entry(8, 3, 3, 0b0001, 3)]
    table = sched.SlotTable(5, entries, carriers)
    valid = [True] * 256
    valid[16 * 3 + 9] = False
    walk = sched.walk(table, valid)
    assert [j.key for j in walk.jobs] == [(0, 0, 2, 20), (0, 0, 2, 40), (0, 4, 0, 20)]
    assert walk.merged == 1 and walk.jobs[1].prio == 0 and walk.jobs[1].entry == 0
    assert walk.dispatch_order() == [1, 2, 0]
    assert walk.entries[3].reason == sched.CCE_RANGE
    assert walk.entries[4].reason == sched.BAD_AL | sched.SIZE_RANGE
    assert walk.entries[5].reason == sched.EMPTY_MASK
    assert walk.entries[6].reason == sched.CCE_RANGE and walk.entries[7].missing
    results = {0: sched.JobResult(True, [], []), 1: None, 2: sched.JobResult(False, [], [])}
    records = sched.entry_records(table, walk, results)
    assert [r.outcome for r in records] == [3, 3, 0, 0, 0, 0, 0, 0]
    assert records[0].size_early == 1 and records[0].size_dropped == 2
    assert records[4].to_bytes()[3] == 0x04 and records[4].to_bytes()[8] == 0x05
    cut = sched.entry_records(table, walk, results, cut=2)
    assert [r.not_walked for r in cut] == [False, False] + [True] * 6
    assert cut[2].to_bytes() == (5 | 2 << 16 | 3 << 24 | 1 << 29).to_bytes(16, "little")


def test_job_table_full():
    carriers = [sched.Carrier(size_a=(12, 13, 14, 15), cce_count=256) for _ in range(4)]
    entries = [sched.Entry(i, 0, 0, 0b1111, 0) for i in range(17)] + [sched.Entry(0, 0, 0, 0b0001, 0)]
    walk = sched.walk(sched.SlotTable(0, entries, carriers), [True] * 256)
    assert len(walk.jobs) == 64 and walk.entries[16].full == {0, 1, 2, 3} and walk.entries[17].jobs == {0: 0}


def test_descriptor_layout():
    payload = sum(1 << i for i in range(40))
    d = sched.Descriptor(0x1234, 5, 2, 0x80, 3, 40, 6, 0xBEEF, 100, 4095, 63, payload, 7, True, False, 70000)
    raw = d.to_bytes()
    words = [int.from_bytes(raw[4 * i:4 * i + 4], "little") for i in range(16)]
    assert words[0] == 0x1234 | 5 << 16 | 2 << 22 | 0x80 << 24
    assert words[1] == 3 | 40 << 8 | 6 << 16
    assert words[2] == 0xBEEF | 100 << 16 and words[3] == 4095 | 63 << 16
    assert words[7] == 0xFFFFFFFF and words[6] == 0xFF000000
    assert words[4] == words[5] == 0 and words[8:12] == [0] * 4
    assert words[12] == 0xFFFF | 7 << 16 | 1 << 19 | 8 << 21
    d.list_size, d.al_enabled, d.escalated = 2, True, True
    assert int.from_bytes(d.to_bytes()[48:52], "little") == 0xFFFF | 7 << 16 | 1 << 19 | 2 << 21 | 1 << 26 | 1 << 27
    d.a, d.payload = 140, 1 << 139
    assert int.from_bytes(d.to_bytes()[32:48], "little") == 1 << 116


def test_stream_packing():
    llrs = [(i % 63) - 31 for i in range(108)]
    beats = sched.cce_beats(llrs)
    assert len(beats) == 7 and beats[6] >> 72 == 0
    assert beats[0] & 0x3F == llrs[0] & 0x3F and (beats[6] >> 66) & 0x3F == llrs[107] & 0x3F
    assert (beats[2] >> 30) & 0x3F == llrs[37] & 0x3F


def test_rings_and_slots():
    ring = sched.Ring(0x1000_0030, 2, 64, rd_idx=0xFFFE, wr_idx=0xFFFE)
    assert [ring.issue() for _ in range(5)] == [0x1000_0080, 0x1000_00C0, 0x1000_0000, 0x1000_0040, None]
    assert ring.wr_idx == 2 and ring.overflows == 1
    queue = sched.SlotQueue()
    assert queue.turn(1, 4) and queue.start_next() == (1, 4, True)
    for slot in (2, 3, 4, 5):
        assert queue.turn(slot, 4)
    assert not queue.turn(6, 4) and queue.lost == [6]
    assert [queue.start_next() for _ in range(4)] == [(s, 4, False) for s in (2, 3, 4, 5)]


def _top_case(seed, desc_log=8, margin=None):
    from .gen_top_cases import Case, base_setup, four_carriers
    case = Case("self_test", seed)
    cfg = four_carriers(case)
    return case, cfg, lambda: base_setup(case, cfg, desc_log=desc_log, margin=margin)


def test_top_lost_part():
    from .gen_top_cases import entry_word
    case, cfg, setup = _top_case(5, desc_log=0)
    cces, rntis = case.two_match_dci(40, cfg[0][0], 2, 5, 4)
    cfg[0] = (rntis,) + cfg[0][1:]
    setup()
    case.table([entry_word(0, 2, 0, 0b0001, prio=1), entry_word(4, 2, 0, 0b0001), entry_word(0, 2, 0, 0b0011)])
    for i, llrs in enumerate(cces):
        case.cce(i, llrs)
    for addr in range(4, 8):
        case.cce(addr, case.noise())
    case.strobe()
    (res,) = case.model.finish()
    assert [(d.job, d.written, d.maybe_lost) for d in res.descs] == [(0, True, False), (0, False, False)]
    assert res.lost_descs == 0 and case.model.errors["desc_ovf"] == 1 and case.model.desc_ring.wr == 1
    lost = [(rec.alts[0][2] >> 28) & 1 for rec in res.records]
    outcome = [(rec.alts[0][2] >> 24) & 3 for rec in res.records]
    assert lost == [1, 0, 1] and outcome[0] == outcome[2] == 1


def test_top_live_writes():
    from .gen_top_cases import entry_word
    case, cfg, setup = _top_case(6)
    setup()
    case.table([entry_word(0, 2, 0, 0b0001)])

    def slot(esn0=10.0):
        for i, llrs in enumerate(case.dci(40, cfg[0][0][1], 4, esn0)):
            case.cce(i, llrs)
        case.strobe()

    # a threshold above every margin, written while the slot decodes
    slot()
    case.w("MARGIN_THRESH", value=0xFFF)
    (res,) = case.model.finish()
    assert res.switch == "MARGIN_THRESH" and res.old_setting == 0
    assert [d.setting for d in res.descs] == [0]
    assert sorted((rec.alts[m][1], (rec.alts[m][2] >> 24) & 3) for rec in res.records
                  for m in range(len(rec.alts))) == [(0, 1), (1, 0)]

    # the next slot runs with the new value alone, and rewriting it changes nothing
    slot()
    case.w("MARGIN_THRESH", value=0xFFF)
    (res,) = case.model.finish()
    assert res.switch is None and res.descs == []

    # a metric-stop write while the slot decodes is refused and changes nothing, since the
    # tables are static configuration
    case.w("MARGIN_THRESH", value=0)
    slot(2.0)
    before = case.model.static_value("MSTOP_TABLE", 7, 0)
    assert not case.w("MSTOP_TABLE", 7, value=0)
    (res,) = case.model.finish()
    assert res.switch is None and case.model.static_value("MSTOP_TABLE", 7, 0) == before != 0



def test_top_adaptive_list():
    from .gen_top_cases import entry_word
    from .top_model import GATE_ENTRIES_RESET, TopModel
    case, cfg, setup = _top_case(7)
    setup()
    assert case.model.ctrl_value() == 0b011
    case.w("CTRL", value=case.ctrl_word(al=True))
    case.table([entry_word(0, 2, 0, 0b0001), entry_word(4, 2, 0, 0b0001)])

    # a clean DCI ends after the first pass, and noise escalates
    for i, llrs in enumerate(case.dci(40, cfg[0][0][3], 4)):
        case.cce(i, llrs)
    for addr in range(4, 8):
        case.cce(addr, case.noise())
    case.strobe()
    (res,) = case.model.finish()
    (desc,) = res.descs
    beat3 = desc.beats[3]
    assert (beat3 >> 21) & 0x1F == 2 and (beat3 >> 26) & 1 == 1 and (beat3 >> 27) & 1 == 0
    assert [job.result.escalated for job in res.jobs] == [False, True] and res.counters[8] == 1
    assert res.jobs[1].result.list_size == 8

    # with AL_ENABLE cleared every job is one pass with a list of 8
    case.w("CTRL", value=case.ctrl_word(al=False))
    for i, llrs in enumerate(case.dci(40, cfg[0][0][3], 4)):
        case.cce(i, llrs)
    case.strobe()
    (res,) = case.model.finish()
    beat3 = res.descs[0].beats[3]
    assert (beat3 >> 21) & 0x1F == 8 and (beat3 >> 26) & 3 == 0 and res.counters[8] == 0

    # the gate entries are static configuration and, without the adaptive list, read 0
    assert not case.model.write("GATE_THRESH", 3, value=0)
    case.w("CTRL", value=case.ctrl_word(enable=False))
    assert case.model.write("GATE_THRESH", 3, value=0xFFFF_F123, strobe=0b0010)
    assert case.model.static_value("GATE_THRESH", 3) == (GATE_ENTRIES_RESET[3] & 0x0FF) | 0x100
    plain = TopModel(adaptive_build=False)
    assert plain.write("GATE_THRESH", 3, value=0x123) and plain.static_value("GATE_THRESH", 3) == 0
    plain.write("CTRL", value=0b111)
    assert plain.ctrl_value() == 0b011
    assert TopModel(fast=False).ctrl_value() == 0b1010


def test_top_gate_entry():
    from . import adaptive
    from .adaptive import GATE_NO_LIMIT, gate_rule
    rng = np.random.default_rng(8)
    code = build_code(64, 432)
    ch = rate_recover(code, quantize(noise_only(432, 0.0, rng)))
    job = DecodeJob(code.n_log, 64, 40, code.info_mask, ch, tuple(range(1, 9)), 0xFF, False, fast=True, al=4)
    first = decode(job, record_events=False, list_size=2)
    best = adaptive.unnormalized_best(first)

    # 4095 sets no limit on the metric, however small the mean channel magnitude
    assert gate_rule(GATE_NO_LIMIT)(job, dataclasses_replace(first, mean=0))
    assert gate_rule(0)(job, first) == (best == 0)
    entry = -(-(best << 4) // first.mean)
    assert gate_rule(entry)(job, first) and (entry == 0 or not gate_rule(entry - 1)(job, first))


# CCE-energy pre-screen

def test_cce_energy():
    assert sched.cce_energy([31] * 108) == sched.ENERGY_MAX == 3348 < 1 << 12
    assert sched.cce_energy([-32] * 108) == sched.cce_energy([32] * 108) == 3348
    assert sched.cce_energy([-31] * 108) == sched.cce_energy([33] * 108) == 3348
    assert sched.cce_energy([0] * 108) == 0
    magnitudes = [sched.soft_magnitude(v) for v in (-32, -31, -1, 0, 1, 30, 31, 0x20, 0x3F)]
    assert magnitudes == [31, 31, 1, 0, 1, 30, 31, 31, 1]
    rng = np.random.default_rng(61)
    llrs = [int(v) for v in rng.integers(-32, 32, 108)]
    assert sched.cce_energy(llrs) == sum(min(abs(v), 31) for v in llrs)
    assert sched.cce_energy([v & 0x3F for v in llrs]) == sched.cce_energy(llrs)

    # lanes 12 to 15 of beat 6 carry no soft bits
    beats = sched.cce_beats(llrs)
    assert sched.cce_energy_beats(beats) == sched.cce_energy(llrs)
    for junk in (0x20, 0x1F, 0x3F):
        dirty = list(beats)
        for lane in range(12, 16):
            dirty[6] |= junk << (6 * lane)
        assert dirty[6] != beats[6] and sched.cce_energy_beats(dirty) == sched.cce_energy(llrs)
    assert sched.cce_energy_beats(sched.cce_beats([-32] * 108)) == 3348


def _screen_carriers(sizes=(40, 60, 24, 100)):
    return [sched.Carrier(tuple(range(1, 9)), 0xFF, sizes, 64 * c, 64) for c in range(4)]


def test_job_energy():
    store = [[(c % 32) * (1 if c % 2 else -1)] * 108 for c in range(256)]
    energies = [sched.cce_energy(cce) for cce in store]
    assert energies[:3] == [0, 108, 216] and energies[32] == 0
    table = sched.SlotTable(0, [sched.Entry(12, 3, 0, 0b0001, 0), sched.Entry(4, 0, 1, 0b0001, 0),
                                sched.Entry(48, 4, 2, 0b0001, 0)], _screen_carriers())
    walk = sched.walk(table, [True] * 256)
    assert [(j.store_cce, j.al) for j in walk.jobs] == [(12, 3), (68, 0), (176, 4)]

    # AL CCEs from store_cce, across a row of 16 where the set spans two
    assert sched.job_energy(walk.jobs[0], store) == sum(energies[12:20])
    assert sched.job_energy(walk.jobs[1], store) == energies[68]
    assert sched.job_energy(walk.jobs[2], store) == sum(energies[176:192])


def test_screen_rule():
    # equality is not screened, one below is
    for cces in (1, 2, 4, 8, 16):
        for threshold in (1, 517, 4095):
            energy = threshold * cces
            assert not sched.screen_rule(energy, threshold, cces)
            assert sched.screen_rule(energy - 1, threshold, cces)
    # a threshold of 0 screens nothing, not even an all-zero candidate
    assert not any(sched.screen_rule(0, 0, cces) for cces in (1, 2, 4, 8, 16))

    # threshold entry 4 x level + class of K = A + 24, the PBCH at K = 56
    carriers = _screen_carriers(sizes=(31, 32, 55, 140))
    entries = [sched.Entry(0, 2, 0, 0b1111, 0), sched.Entry(16, 3, 0, 0, 0, sched.KIND_PBCH),
               sched.Entry(32, 4, 1, 0b0001, 0)]
    walk = sched.walk(sched.SlotTable(0, entries, carriers), [True] * 256)
    assert [j.k for j in walk.jobs] == [55, 56, 79, 164, 56, 55]
    assert [sched.screen_index(j) for j in walk.jobs] == [8, 9, 9, 11, 13, 16]
    assert [sched.screen_index(j, (33, 80, 79)) for j in walk.jobs] == [9, 9, 10, 11, 13, 17]

    # every CCE at energy 216, so a job is screened when its entry is above 216
    store = [[2] * 108 for _ in range(256)]
    thresholds = [0] * 20
    thresholds[8] = 217
    thresholds[9] = 216
    thresholds[16] = 217
    assert sched.screen_jobs(walk, store, thresholds) == {0, 5}
    assert sched.screen_jobs(walk, store, thresholds, enable=False) == set()

    # the PBCH job with one empty CCE of eight: 1,512 against 8 x 190 and 8 x 189
    store[16] = [0] * 108
    thresholds[13] = 189
    assert sched.screen_jobs(walk, store, thresholds) == {0, 5}
    thresholds[13] = 190
    assert sched.screen_jobs(walk, store, thresholds) == {0, 4, 5}


def test_screen_records():
    carriers = _screen_carriers()
    entries = [sched.Entry(0, 2, 0, 0b0011, 0), sched.Entry(0, 2, 0, 0b0001, 0), sched.Entry(4, 2, 0, 0b0011, 0),
               sched.Entry(8, 2, 0, 0b0011, 0), sched.Entry(12, 2, 0, 0b0011, 0), sched.Entry(16, 2, 0, 0b0111, 0),
               sched.Entry(20, 2, 0, 0b0001, 0)]
    table = sched.SlotTable(9, entries, carriers)
    walk = sched.walk(table, [True] * 256)
    assert [j.index for j in walk.jobs] == list(range(12)) and walk.entries[1].jobs == {0: 0}
    early, late = sched.JobResult(True, [], []), sched.JobResult(False, [], [])
    match = Match(1, 0x0102, 300, 40, 0, 0x55)
    hit = sched.JobResult(False, [match], [match])
    screened = sched.screened_result()
    assert sched.job_outcome(screened) == sched.OUT_SCREENED and not screened.passed
    assert sched.descriptors(9, walk.jobs[0], screened, early_build=True, et_enabled=True) == []
    results = {0: screened, 1: early,           # entry 0 early, entry 1 (job 0 alone) not detected
               2: screened, 3: screened,        # entry 2: every size screened
               4: screened, 5: hit,             # entry 3: detected
               6: screened, 7: None,            # entry 4: dropped
               8: early, 9: screened, 10: late,  # entry 5: one size decoded to the end
               11: late}
    records = sched.entry_records(table, walk, results)
    assert [r.outcome for r in records] == [sched.OUT_EARLY, sched.OUT_NOT_DETECTED, sched.OUT_NOT_DETECTED,
                                            sched.OUT_DETECTED, sched.OUT_DROPPED, sched.OUT_NOT_DETECTED,
                                            sched.OUT_NOT_DETECTED]
    assert [r.size_screened for r in records] == [1, 1, 3, 1, 1, 2, 0]
    assert [r.size_early for r in records] == [2, 0, 0, 0, 0, 1, 0]
    assert records[3].size_detected == 2 and records[4].size_dropped == 2
    value = records[5].value()
    assert (value >> 70) & 0xF == 2 and value >> 74 == 0
    raw = records[2].to_bytes()
    assert (int.from_bytes(raw[8:12], "little") >> 6) & 0xF == 3

    # with the last job early too, entry 5 ends early
    results[10] = early
    assert sched.entry_records(table, walk, results)[5].outcome == sched.OUT_EARLY

    # counters: screened jobs are not decoded jobs
    counts = sched.slot_counters(records, results, walk.merged)
    assert counts["jobs"] == 5 and counts["screened"] == 6 and counts["dropped"] == 1
    assert sched.slot_counters(records, results, walk.merged, closed=True)["screened"] == 0


def test_run_slot_screen():
    rng = np.random.default_rng(62)
    carriers = [sched.Carrier(tuple(range(0x101, 0x109)), 0xFF, (40, 60, 24, 100), 16 * c, 16) for c in range(4)]
    table = sched.SlotTable(2, [sched.Entry(0, 2, 0, 0b0001, 0), sched.Entry(4, 2, 0, 0b0001, 0),
                                sched.Entry(4, 2, 0, 0b0010, 1)], carriers)
    store = [np.zeros(108, dtype=np.int64) for _ in range(256)]
    soft = quantize(qpsk_channel(transmit_bits(random_payload(40, rng), 0x103, 64, 432), None, rng))
    for i in range(4):
        store[i] = soft[108 * i:108 * (i + 1)]
    thresholds = [0] * 20
    thresholds[9] = 8 * 108 - 1          # AL4, K = 64
    plain = sched.run_slot(table, store, [True] * 256)
    out = sched.run_slot(table, store, [True] * 256, screen_enable=True, screen_thresholds=thresholds)

    # the all-zero candidate at K = 64 is screened, the K = 84 job has threshold 0
    assert sched.job_energy(out["walk"].jobs[0], store) == 8 * 108 * 4
    assert out["dispatch"] == [0, 2] and plain["dispatch"] == [0, 1, 2]
    assert out["results"][1].screened and out["descriptors"][1] == []
    assert [d.to_bytes() for d in out["descriptors"][0]] == [d.to_bytes() for d in plain["descriptors"][0]]
    assert len(out["descriptors"][0]) == 1
    assert out["records"][1].size_screened == 1 and out["records"][1].outcome == sched.OUT_NOT_DETECTED
    assert out["records"][2].value() == plain["records"][2].value()
    assert out["counters"]["jobs"] == 2 and out["counters"]["screened"] == 1
    assert plain["counters"]["jobs"] == 3 and plain["counters"]["screened"] == 0
    assert [r.value() for r in sched.run_slot(table, store, [True] * 256, screen_thresholds=thresholds)["records"]] \
        == [r.value() for r in plain["records"]]


def test_top_screen():
    from .gen_top_cases import entry_word
    from .top_model import CTRL_SCREEN_ENABLE, TopModel
    assert TopModel().ctrl_value() == 0x0A and TopModel().static_value("SCREEN_THRESH", 5) == \
        sched.SCREEN_THRESH_RESET[5]
    case, cfg, setup = _top_case(63)
    setup()
    model = case.model
    assert model.ctrl_value() == 0b011

    # static configuration, written only while the block is disabled and idle
    assert not model.write("SCREEN_THRESH", 9, value=100)
    case.w("CTRL", value=case.ctrl_word(enable=False))
    assert model.write("SCREEN_THRESH", 9, value=0xFFFF_F000 | 600)
    assert model.static_value("SCREEN_THRESH", 9) == 600
    assert model.write("SCREEN_THRESH", 10, value=0x123, strobe=0b0010)
    assert model.static_value("SCREEN_THRESH", 10) == (sched.SCREEN_THRESH_RESET[10] & 0xFF) | 0x100
    assert model.write("SCREEN_THRESH", 10, value=0)
    case.w("CTRL", value=case.ctrl_word(enable=True) | CTRL_SCREEN_ENABLE)
    assert model.ctrl_value() == 0b1011

    # a DCI (about 860 a CCE), an empty candidate at K = 64 (screened) and at K = 84 (threshold 0)
    case.table([entry_word(0, 2, 0, 0b0001), entry_word(4, 2, 0, 0b0001), entry_word(4, 2, 0, 0b0011)])

    def slot():
        for i, llrs in enumerate(case.dci(40, cfg[0][0][3], 4)):
            case.cce(i, llrs)
        for addr in range(4, 8):
            case.cce(addr, [0] * 108)
        case.strobe()

    # the enable is taken at the turn, so clearing it afterwards leaves the slot screened
    slot()
    case.w("CTRL", value=case.ctrl_word())
    assert model.ctrl_value() == 0b011
    (res,) = model.finish()
    assert [job.outcome for job in res.jobs][1] == sched.OUT_SCREENED and not res.jobs[1].descs
    assert [d.job for d in res.descs] == [0]
    assert res.counters[1] == 2 and res.counters[9] == 1 and len(res.counters) == 10
    words = [rec.alts[0][2] for rec in res.records]
    assert [(w >> 70) & 0xF for w in words] == [0, 1, 1]
    assert (words[1] >> 24) & 3 == sched.OUT_NOT_DETECTED and (words[0] >> 24) & 3 == sched.OUT_DETECTED
    assert (words[2] >> 24) & 3 == (sched.OUT_EARLY if res.jobs[2].result.early else sched.OUT_NOT_DETECTED)

    # screen off: every job decoded
    slot()
    (res,) = model.finish()
    assert res.counters[1] == 3 and res.counters[9] == 0
    assert all((rec.alts[0][2] >> 70) & 0xF == 0 for rec in res.records)

    # a cut slot may retire the screened job or drop it
    case.w("CTRL", value=case.ctrl_word() | CTRL_SCREEN_ENABLE)
    slot()
    case.strobe("cut")
    res = model.finish()[0]
    assert res.mode == "cut" and res.counters[9] == -1
    alts = {(kind, mask): word for kind, mask, word in res.records[1].alts}
    assert (alts["C", 0] >> 70) & 0xF == 1 and (alts["C", 0] >> 24) & 3 == sched.OUT_NOT_DETECTED
    assert (alts["C", 1] >> 70) & 0xF == 0 and (alts["C", 1] >> 24) & 3 == sched.OUT_DROPPED


def test_top_screen_empty_pbch():
    """At the reset thresholds an empty PBCH region is screened instead of matching as the
    all-zero codeword."""
    from .gen_top_cases import pbch_word
    from .top_model import CTRL_SCREEN_ENABLE
    case, cfg, setup = _top_case(66)
    setup()
    case.table([pbch_word(8, 0)])
    for screen in (True, False):
        case.w("CTRL", value=case.ctrl_word() | CTRL_SCREEN_ENABLE * screen)
        for addr in range(8, 16):
            case.cce(addr, [0] * 108)
        case.strobe()
        (res,) = case.model.finish()
        word = res.records[0].alts[0][2]
        if screen:
            assert not res.descs and res.counters[9] == 1 and res.counters[1] == 0
            assert (word >> 70) & 0xF == 1 and (word >> 24) & 3 == sched.OUT_NOT_DETECTED
        else:
            assert len(res.descs) == 1 and res.counters[9] == 0 and res.counters[1] == 1
            assert (word >> 70) & 0xF == 0 and (word >> 24) & 3 == sched.OUT_DETECTED


def test_figures_truth_counts():
    """Screened counts of a truth file, counted by hand."""
    from .gen_figures import screen_counts, truth_frames
    text = "\n".join([
        "# generated by dv/model/gen_figures.py (chunk x)",
        "FRAME 1 0 0 S 1a2b 12 fff 1",
        "FRAME 1 1 0 S 0c0d 12 0 0",
        "FRAME 1 2 0 N 0000 12 0 1",
        "FRAME 2 0 0 S 1a2b 12 5 0",
        "FRAME 2 1 1 P 0000 32 abc 0",
        "FRAME 2 2 1 N 0000 32 0 0",
        "FRAME 2 3 0 N 0000 12 0 1",
        "",
    ])
    frames = truth_frames(text)
    assert frames[0] == (0, "S", True) and frames[4] == (1, "P", False) and len(frames) == 7
    assert screen_counts(frames) == {0: [3, 1, 2, 2], 1: [1, 0, 1, 0]}
    for bad in ("FRAME 1 0 0 S 1a2b 12 fff", "FRAME 1 0 0 S 1a2b 12 fff 2", "FRAME 1 0 0 X 1a2b 12 fff 0"):
        try:
            truth_frames(bad)
        except ValueError:
            continue
        raise AssertionError(f"{bad!r} accepted")


def test_figures_screen_cycles():
    """Noise-only cycles joined with the screen verdicts, against sums worked out by hand. The
    decodes come in out of order, and a signal frame between the noise-only ones takes no job."""
    from .gen_figures import screen_cycles

    def line(job, k, cycles):
        return f"decode job={job} N=256 K={k} early=1 metric_stop=0 cycles={cycles}"

    frames = [(0, "N", True), (0, "S", False), (0, "N", False), (0, "N", True)]
    jobs = [(2, 36, 50), (0, 36, 100), (1, 36, 200), (3, 36, 240), (4, 36, 70), (5, 36, 230)]
    log = "\n".join(["passes job=0 N=256 E=216 K=36"] + [line(*job) for job in jobs])
    # kept 50 (candidate 1), on 100 + 50 + 70, off 200 + 240 + 230
    assert screen_cycles(frames, log, {0: 36}) == {0: [3, 2, 50, 220, 670]}

    frames = [(0, "N", False), (1, "N", True), (1, "N", False)]
    log = "\n".join(line(*job) for job in ((0, 36, 90), (1, 36, 244), (2, 80, 300), (3, 80, 535), (4, 80, 310),
                                           (5, 80, 535)))
    assert screen_cycles(frames, log, {0: 36, 1: 80}) == {0: [1, 0, 90, 90, 244], 1: [2, 1, 310, 610, 1070]}

    # a missing decode, and a decode of another K
    for frames, log in (([(0, "N", False)], line(0, 36, 90)),
                        ([(0, "N", False)], line(0, 36, 90) + "\n" + line(1, 80, 244))):
        try:
            screen_cycles(frames, log, {0: 36})
        except ValueError:
            continue
        raise AssertionError("a bad join accepted")


def test_figures_screened_entries():
    """The truth file's verdicts of a figures chunk against a direct count: every candidate's
    energy from the soft bits that the case streams, against T x AL of its table."""
    import tempfile
    from .gen_figures import CARRIER_CCES, Chunk, generate, read_points, screened_entries, truth_frames
    from .top_model import NUM_CARRIERS

    point = read_points(pbch_path=None)[0]
    assert (point.k, point.al) == (36, 2)
    table = 4 * 1 + sum(1 for bound in MSTOP_BOUNDS_RESET if bound <= point.k)
    limit = sched.SCREEN_THRESH_RESET[table] * point.al
    chunk = Chunk("noise_p0_c00", True, 65, ((0, 40),))
    for screen in (True, False):
        with tempfile.TemporaryDirectory() as folder:
            generate(chunk, [point], folder, top=True, engine=False, screen=screen)
            lines = (pathlib.Path(folder) / "noise_p0_c00.txt").read_text().splitlines()
            truth = (pathlib.Path(folder) / "noise_p0_c00_truth.txt").read_text()
        ctrl = [line.split()[4] for line in lines if line.startswith("W CTRL")]
        assert ctrl == ["b" if screen else "3"]
        energy = {}
        for line in lines:
            if line.startswith("CCE "):
                _, addr, soft = line.split()
                codes = [int(soft[i:i + 2], 16) for i in range(0, len(soft), 2)]
                energy[int(addr, 16)] = sum(min(abs(c - 64 if c >= 32 else c), 31) for c in codes)
        expected = []
        for n in range(40):
            base = CARRIER_CCES * (n % NUM_CARRIERS) + point.al * (n // NUM_CARRIERS)
            expected.append(screen and sum(energy[base + i] for i in range(point.al)) < limit)
        assert [screened for _, _, screened in truth_frames(truth)] == expected
        if screen:
            assert 5 < sum(expected) < 35, "the chunk should hold screened and decoded candidates"
        counted = [line for line in lines if line.startswith("CNT ")]
        assert [int(line.split()[10]) for line in counted] == [sum(expected)]

    # the record field that the verdicts are read from
    class Rec:
        def __init__(self, slot, entry, screened):
            word = sched.StatusRecord(slot, entry, size_screened=screened).value()
            self.alts = [("C", 0, word)]

    class Res:
        mode = "walked"
        records = [Rec(7, 0, 0), Rec(7, 1, 0b1000), Rec(7, 63, 0b0001)]

    assert screened_entries([Res()]) == {(7, 1), (7, 63)}


def test_figures_screen_report():
    """The screen figures of make figures from the lines of two chunks, against shares worked out
    by hand."""
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "scripts"))
    import rtl_figures
    from .gen_figures import Chunk, Point

    points = [Point(36, 2, -3.6, 0.0091, 4000), Point(56, 8, -7.92, 0.0114, 4000, pbch=True)]
    chunks = [Chunk("signal_p0_c00", False, 10000, ((0, 20),)), Chunk("noise_p0_c00", True, 20000, ((0, 10),)),
              Chunk("noise_p0_c01", True, 20001, ((0, 10),)), Chunk("signal_p1_c00", False, 11000, ((1, 8),)),
              Chunk("noise_p1_c00", True, 21000, ((1, 8),))]
    lines = [
        ["figures: signal point 0 frames 20 errors 1 wrong 0", "figures: screened point 0 frames 1 noise 0"],
        ["figures: noise point 0 decodes 10 false_alarms 0 detected 0 early 6",
         "figures: screened point 0 frames 0 noise 4",
         "figures: cycles k 36 n 256 off jobs 10 early 0 rtl 2400 own 2410 on jobs 10 early 10 rtl 1500 own 1510",
         "figures: screen point 0 candidates 10 screened 4 kept 600 on 1500 off 2400"],
        ["figures: noise point 0 decodes 10 false_alarms 0 detected 0 early 4",
         "figures: screened point 0 frames 0 noise 6",
         "figures: cycles k 36 n 256 off jobs 10 early 0 rtl 2400 own 2410 on jobs 10 early 10 rtl 1400 own 1410",
         "figures: screen point 0 candidates 10 screened 6 kept 200 on 1400 off 2400"],
        ["figures: signal point 1 frames 8 errors 0 wrong 0", "figures: screened point 1 frames 0 noise 0"],
        ["figures: noise point 1 decodes 8 false_alarms 0 detected 0 early 7",
         "figures: screened point 1 frames 0 noise 2",
         "figures: cycles k 56 n 512 off jobs 8 early 0 rtl 3200 own 3210 on jobs 8 early 8 rtl 2400 own 2410",
         "figures: screen point 1 candidates 8 screened 2 kept 1800 on 2400 off 3200"],
    ]
    results = [(chunk, True, found, "") for chunk, found in zip(chunks, lines)]
    printed = []
    rtl_figures.report(points, chunks, results, printed.append, screen=True)
    text = "\n".join(printed)
    # point 0: 10 of 20 screened, 800 / 20 = 40.0 of 4800 / 20 = 240.0 cycles, 800 / 4800 = 16.7%,
    # with the screen off 2900 / 4800 = 60.4%; point 1: 2 of 8, 1800 / 3200 = 56.2%, 75.0% off
    assert "1 block errors in 20 frames = 5.00%" in text and "1 frames screened" in text
    assert "0 in 20 noise-only candidates, 10 of them decoded by an engine" in text
    assert "0 in 8 noise-only candidates, 6 of them decoded by an engine" in text
    assert ("1 frames screened, 10 of 20 noise-only candidates screened = 50.0%, mean 40.0 cycles against "
            "240.0 = 16.7% (60.4%)") in text
    assert ("0 frames screened, 2 of 8 noise-only candidates screened = 25.0%, mean 225.0 cycles against "
            "400.0 = 56.2% (75.0%)") in text
    assert "mix of the DCI points: 16.7% (60.4%)" in text

    # with the screen off the records' counts are only summed, and any of them fails the run
    off = [(chunk, True, [t for t in found if not t.startswith("figures: screen point")], "")
           for chunk, found in zip(chunks, lines)]
    printed.clear()
    assert not rtl_figures.report_screen(points, {0: [1, 10], 1: [0, 2]}, {}, printed.append, screen=False)
    rtl_figures.report(points, chunks, off, printed.append, screen=False)
    line = "Pre-screen off (CTRL.SCREEN_ENABLE cleared): 1 frames and 12 noise-only candidates screened"
    assert printed.count(line) == 2
    printed.clear()
    assert rtl_figures.report_screen(points, {0: [0, 0], 1: [0, 0]}, {}, printed.append, screen=False)


def test_top_screen_enable_at_strobe():
    """A SCREEN_ENABLE write in the strobe cycle reaches the next turn, not the one it meets."""
    from .gen_top_cases import pbch_word
    from .top_model import CTRL_SCREEN_ENABLE
    case, cfg, setup = _top_case(67)
    setup()
    case.table([pbch_word(8, 0)])
    for write, screened in ((True, False), (None, True), (False, True), (None, False)):
        for addr in range(8, 16):
            case.cce(addr, [0] * 108)
        if write is None:
            case.strobe()
        else:
            case.strobe_write("CTRL", 0, 0, case.ctrl_word() | CTRL_SCREEN_ENABLE * write)
        (res,) = case.model.finish()
        assert res.counters[9] == int(screened)


def test_screen_reset_copies():
    """The reset thresholds of hnd_pkg are the model's, table 4 x level + class first."""
    pkg = (pathlib.Path(__file__).resolve().parents[2] / "rtl" / "hnd_pkg.sv").read_text()
    block = re.search(r"ScreenResetEntries\[MstopTables\] = '\{([^}]*)\};", pkg)
    assert block, "ScreenResetEntries not found in hnd_pkg"
    rtl = tuple(int(v) for v in block.group(1).split(","))
    assert rtl == sched.SCREEN_THRESH_RESET, f"hnd_pkg screen thresholds {rtl}, model {sched.SCREEN_THRESH_RESET}"
    enable = re.search(r"ScreenEnableReset = 1'b([01]);", pkg)
    assert enable and bool(int(enable.group(1))) == sched.SCREEN_ENABLE_RESET
    assert all(0 <= t <= sched.SCREEN_THRESH_MAX for t in sched.SCREEN_THRESH_RESET)


def test_screen_magnitude_pmf():
    from .candidate import figures_amplitude
    from .screen_study import magnitude_pmf
    rng = np.random.default_rng(64)
    samples = 400_000
    for esn0 in (None, -12.86, -3.6, 4.95):
        pmf = magnitude_pmf(0.0 if esn0 is None else figures_amplitude(esn0))
        assert len(pmf) == 32 and abs(pmf.sum() - 1) < 1e-12
        if esn0 is None:
            received = noise_only(samples, 0.0, rng)
            amplitude = figures_amplitude(0.0)
        else:
            received = qpsk_channel(rng.integers(0, 2, samples), esn0, rng)
            amplitude = figures_amplitude(esn0)
        counts = np.bincount(np.minimum(np.abs(quantize(received, amplitude)), 31), minlength=32)
        sigma = np.sqrt(pmf * (1 - pmf) / samples)
        assert np.all(np.abs(counts / samples - pmf) <= 5 * sigma + 1e-6), esn0
    assert magnitude_pmf(60.0)[31] > 0.99 and magnitude_pmf(-60.0)[31] > 0.99


def test_screen_energy_distribution():
    from .screen_study import energy_cdf, largest_threshold, screen_rate
    pmf = np.array([0.1, 0.2, 0.3, 0.4])
    full = np.array([1.0])
    for _ in range(7):
        full = np.convolve(full, pmf)
    for limit in (1, 5, 12, len(full)):
        assert np.allclose(energy_cdf(pmf, 7, limit), np.cumsum(full)[:limit], rtol=1e-12, atol=0)
    cdf = np.cumsum(full)
    # P(S < T x AL) and the largest T that keeps it at or below a target
    assert screen_rate(cdf, 0, 2) == 0.0 and screen_rate(cdf, 3, 2) == cdf[5]
    for target in (cdf[3], cdf[4] * 0.999, 0.5):
        t = largest_threshold(cdf, 2, target)
        assert screen_rate(cdf, t, 2) <= target < screen_rate(cdf, t + 1, 2)


def test_screen_rate_counted():
    """The exact screen rate against counted candidates of the demodulator model, at a rate
    that a few thousand candidates can show."""
    from .candidate import figures_amplitude
    from .screen_study import (CCE_LLRS, count_screened, energy_cdf, largest_threshold, magnitude_pmf,
                               screen_rate, wilson)
    count = 3000
    z = 3.2905
    for k, al, esn0, signal, rate in ((36, 2, -3.60, True, 0.05), (36, 1, -0.32, False, 0.3)):
        pmf = magnitude_pmf(figures_amplitude(esn0) if signal else 0.0)
        cdf = energy_cdf(pmf, CCE_LLRS * al, 32 * CCE_LLRS * al)
        threshold = largest_threshold(cdf, al, rate)
        exact = screen_rate(cdf, threshold, al)
        assert 0.5 * rate < exact <= rate
        hits = count_screened((k, al, esn0, threshold, count, 65, signal))
        low, high = wilson(hits, count, z)
        assert low <= exact <= high, (k, al, signal, hits, exact)


def test_screen_reset_values():
    """The reset thresholds are those of the study at the reset class boundaries."""
    from .screen_study import reset_thresholds
    assert reset_thresholds() == sched.SCREEN_THRESH_RESET


# PBCH

def pbch_job(soft, *, et=False, fast=True, dci=False, rnti=(0,) * 8, valid=0, mstop=MSTOP_TABLE_RESET):
    code = build_code(PBCH_K, PBCH_E)
    ch = rate_recover(code, soft)
    return DecodeJob(code.n_log, PBCH_K, PBCH_A, code.info_mask, ch, tuple(rnti), valid, et, mstop, fast, dci, True)


def test_pbch_code():
    code = build_code(PBCH_K, PBCH_E)
    assert (code.n, code.mode) == (512, MODE_REPEAT)
    assert ones_term(PBCH_K) >> 16, "a DCI RNTI hypothesis must never expect the PBCH syndrome 0"
    rng = np.random.default_rng(41)
    payload = random_payload(PBCH_A, rng)
    c = pbch_crc_attach(payload)
    assert np.array_equal(c[:PBCH_A], payload) and len(c) == PBCH_K
    assert np.array_equal(c[PBCH_A:], nrCRCEncode(payload, "24C")[PBCH_A:, 0])
    # the DCI of the same code differs only in the CRC
    dci = transmit_bits(payload, 0x1234, PBCH_K, PBCH_E)
    assert len(pbch_transmit_bits(payload)) == PBCH_E and not np.array_equal(dci, pbch_transmit_bits(payload))


def test_pbch_clean_decode():
    rng = np.random.default_rng(42)
    for et, fast in ((False, False), (False, True), (True, False), (True, True)):
        payload = random_payload(PBCH_A, rng)
        rntis = tuple(int(v) for v in rng.integers(1, 0x10000, 8))
        soft = quantize(qpsk_channel(pbch_transmit_bits(payload), None, rng))
        for dci in (False, True):
            res = decode(pbch_job(soft, et=et, fast=fast, dci=dci, rnti=rntis, valid=0xFF), record_events=False)
            want = sum(int(b) << i for i, b in enumerate(payload))
            assert not res.early, (et, fast, dci)
            assert [(m.rnti_idx, m.pbch, m.rnti, m.payload) for m in res.matches] == [(PBCH_HYP, True, 0, want)]
            assert res.metrics[res.matches[0].path] == 0 and res.syndromes[res.matches[0].path] == 0
        # a PBCH decoded as a DCI only finds nothing, and with early termination every path fails
        job = pbch_job(soft, et=et, fast=fast, rnti=rntis, valid=0xFF)
        job.dci, job.pbch = True, False
        res = decode(job, record_events=False)
        assert res.matches == [] and res.early == et


def test_pbch_crc_against_py3gpp():
    """The model's zero-start syndrome passes exactly the blocks that nrCRCDecode passes."""
    rng = np.random.default_rng(43)
    code = build_code(PBCH_K, PBCH_E)
    blocks = []
    for _ in range(3):
        c = pbch_crc_attach(random_payload(PBCH_A, rng))
        blocks.append(c)
        bad = c.copy()
        bad[int(rng.integers(0, PBCH_K))] ^= 1
        blocks.append(bad)
        blocks.append(rng.integers(0, 2, PBCH_K).astype(np.int64))
    for c in blocks:
        # noiseless, so the best path carries exactly c
        soft = quantize(qpsk_channel(rate_match(polar_encode(c, code), code), None, rng))
        res = decode(pbch_job(soft, fast=False), record_events=False)
        best = min((s for s in range(8) if (res.active >> s) & 1), key=lambda s: (res.metrics[s], s))
        assert res.metrics[best] == 0 and res.payloads[best] == sum(int(b) << i for i, b in enumerate(c[:PBCH_A]))
        remainder = int(np.asarray(nrCRCDecode(c, "24C")[1]).ravel()[0])
        assert (remainder == 0) == (res.syndromes[best] == 0)
        assert any(m.path == best for m in res.matches) == (remainder == 0)


def test_dci_syndrome_zero_start():
    rng = np.random.default_rng(44)
    for k, e in ((56, 864), (36, 108), (164, 1728)):
        rnti = int(rng.integers(0, 0x10000))
        payload = random_payload(k - 24, rng)
        soft = quantize(qpsk_channel(transmit_bits(payload, rnti, k, e), None, rng))
        code = build_code(k, e)
        job = DecodeJob(code.n_log, k, k - 24, code.info_mask, rate_recover(code, soft), (rnti,) * 8, 0x01, True,
                        MSTOP_TABLE_RESET, True)
        res = decode(job, record_events=False)
        win = res.matches[0].path
        assert res.syndromes[win] == ones_term(k) ^ rnti and not res.matches[0].pbch


def test_pbch_shared_job():
    rng = np.random.default_rng(45)
    rntis = tuple(int(v) for v in rng.integers(1, 0x10000, 8))
    carriers = [sched.Carrier(rntis, 0xFF, (40, 32, 57, 60), 64 * c, 64) for c in range(4)]
    pdcch, pbch = sched.KIND_PDCCH, sched.KIND_PBCH
    entries = [sched.Entry(8, 3, 0, 0b0010, 2, pdcch), sched.Entry(8, 3, 0, 0, 1, pbch),
               sched.Entry(16, 3, 0, 0, 0, pbch), sched.Entry(16, 3, 0, 0b0010, 3, pdcch),
               sched.Entry(24, 3, 0, 0b0001, 0, pdcch), sched.Entry(24, 3, 0, 0, 0, pbch),
               sched.Entry(56, 3, 0, 0, 0, pbch), sched.Entry(60, 3, 0, 0, 0, pbch),
               sched.Entry(0, 2, 0, 0b0001, 0, pbch), sched.Entry(0, 3, 0, 0b0001, 0, pbch),
               sched.Entry(0, 5, 0, 0, 0, pbch)]
    table = sched.SlotTable(9, entries, carriers)
    store = [np.zeros(108, dtype=np.int64) for _ in range(256)]
    payloads = [random_payload(PBCH_A, rng) for _ in range(3)]
    signals = {8: pbch_transmit_bits(payloads[0]), 16: transmit_bits(payloads[1], rntis[3], PBCH_K, PBCH_E),
               24: pbch_transmit_bits(payloads[2])}
    for first, bits in signals.items():
        soft = quantize(qpsk_channel(bits, None, rng))
        for i in range(8):
            store[first + i] = soft[108 * i:108 * (i + 1)]
    out = sched.run_slot(table, store, [True] * 256)
    walk = out["walk"]
    assert [(j.key, j.dci, j.pbch, j.entry, j.prio) for j in walk.jobs] == [
        ((0, 8, 3, 32), True, True, 0, 1), ((0, 16, 3, 32), True, True, 2, 0), ((0, 24, 3, 40), True, False, 4, 0),
        ((0, 24, 3, 32), False, True, 5, 0), ((0, 56, 3, 32), False, True, 6, 0)]
    assert walk.merged == 2 and out["counters"]["jobs"] == 5
    reasons = [w.reason for w in walk.entries]
    assert reasons[7] == sched.CCE_RANGE and reasons[8] == sched.PBCH_FORM
    assert reasons[9] == sched.PBCH_FORM and reasons[10] == sched.BAD_AL | sched.PBCH_FORM
    recs = out["records"]
    det, nod, early = sched.OUT_DETECTED, sched.OUT_NOT_DETECTED, sched.OUT_EARLY
    # All-zero soft bits are the all-zero PBCH codeword, whose CRC over the payload alone is zero, so
    # entry 6 is detected with margin 0 (every path ties).
    assert [r.outcome for r in recs[:7]] == [nod, det, nod, det, early, det, det]
    assert [r.size_detected for r in recs[:7]] == [0, 1, 0, 2, 0, 1, 1]
    assert [(d.margin, d.payload) for d in out["descriptors"][4]] == [(0, 0)]
    assert [r.kind for r in recs] == [e.kind for e in entries]
    assert recs[1].value() >> 59 & 1 and recs[8].value() >> 69 & 1 and recs[8].size_mask == 1
    descs = {j: d for j, d in out["descriptors"].items() if d}
    assert sorted(descs) == [0, 1, 3, 4]
    pbch_desc, dci_desc = descs[0][0], descs[1][0]
    b0 = pbch_desc.beats()[0]
    assert (b0 >> 51) & 1 and (b0 >> 48) & 7 == 0 and (b0 >> 64) & 0xFFFF == 0 and (b0 >> 40) & 0xFF == 32
    assert (b0 >> 16) & 0x3F == 0 and pbch_desc.beats()[1] >> 96 == int("".join(str(b) for b in payloads[0]), 2)
    b0 = dci_desc.beats()[0]
    assert not (b0 >> 51) & 1 and (b0 >> 48) & 7 == 3 and (b0 >> 64) & 0xFFFF == rntis[3] and (b0 >> 16) & 0x3F == 2



# adaptive list, first pass with a list of 2

def _reference_scl(ch, mask, size):
    """Plain-build list decoder written from the specification's leaf and fork rules, one bit at a
    time from each path's own decisions. Returns the final metric of every slot (None when free)
    and the normalization sum."""
    n = len(ch)

    def bit_llr(alpha, u):
        if len(alpha) == 1:
            return int(alpha[0])
        h = len(alpha) // 2
        a, b = np.asarray(alpha[:h]), np.asarray(alpha[h:])
        if len(u) < h:
            return bit_llr(np.where((a < 0) ^ (b < 0), -1, 1) * np.minimum(abs(a), abs(b)), u)
        left = polar_transform(np.array(u[:h], dtype=np.int64))
        return bit_llr(np.clip(np.where(left == 0, b + a, b - a), -127, 127), u[h:])

    slots = [None] * size
    slots[0] = (0, [])
    normsum = 0
    for i in range(n):
        x = [None if p is None else bit_llr(ch, p[1]) for p in slots]
        c = [None if p is None else [0 if (x[s] < 0) == bool(b) else abs(x[s]) for b in (0, 1)]
             for s, p in enumerate(slots)]
        if not mask[i]:
            slots = [None if p is None else (min(p[0] + c[s][0], 4095), p[1] + [0]) for s, p in enumerate(slots)]
        else:
            cands = sorted((min(p[0] + c[s][b], 4095), 2 * s + b) for s, p in enumerate(slots)
                           if p is not None for b in (0, 1))[:size]
            keep = {idx for _, idx in cands}
            metric = dict((idx, m) for m, idx in cands)
            new = [None] * size
            movers = []
            for s, p in enumerate(slots):
                if p is None:
                    continue
                for b in (0, 1):
                    if 2 * s + b in keep:
                        new[s] = (metric[2 * s + b], p[1] + [b])
                        break
                if 2 * s in keep and 2 * s + 1 in keep:
                    movers.append(s)
            for s, free in zip(movers, [t for t in range(size) if new[t] is None]):
                new[free] = (metric[2 * s + 1], slots[s][1] + [1])
            slots = new
        low = min(p[0] for p in slots if p is not None)
        slots = [None if p is None else (p[0] - low, p[1]) for p in slots]
        normsum += low
    return [None if p is None else p[0] for p in slots], normsum


def _small_job(mask, ch, fast):
    return DecodeJob(len(mask).bit_length() - 1, sum(mask), sum(mask) - CRC_LEN, tuple(mask),
                     np.asarray(ch, dtype=np.int64), fast=fast)


def test_list2_leaves_against_reference():
    """Plain build at L = 2 (and L = 4 and 8) against the specification's rules run path by path."""
    rng = np.random.default_rng(71)
    for trial in range(24):
        n = (32, 64)[trial % 2]
        mask = [False] * n
        for q in rng.choice(n, int(rng.integers(4, n // 2)), replace=False):
            mask[q] = True
        ch = rng.integers(-40, 41, n)
        if trial % 3 == 0:
            ch = rng.integers(-3, 4, n)
        for size in ((2, 4, 8) if trial < 6 else (2,)):
            res = decode(_small_job(mask, ch, False), record_events=True, list_size=size)
            want, normsum = _reference_scl(ch, mask, size)
            got = [m if (res.active >> s) & 1 else None for s, m in enumerate(res.metrics)]
            assert got == want + [None] * (8 - size) and res.normsum == normsum, (trial, size)
            assert all(ev.active < (1 << size) for ev in res.events)


def test_list2_fast_nodes():
    """Each fast-node class alone at L = 2: forks, metrics and the slots in use."""
    rng = np.random.default_rng(72)
    for _ in range(20):
        ch = rng.integers(-30, 31, 32)
        mag = np.abs(ch)
        order = np.lexsort((np.arange(32), mag))
        hard = (ch < 0).astype(int)

        # Rate-1 root: one fork on the least reliable bit
        res = decode(_small_job([True] * 32, ch, True), list_size=2)
        assert res.forks == 1 and res.active == 0b11 and res.normsum == 0
        assert sorted(res.metrics[:2]) == [0, int(mag[order[0]])]

        # SPC root: parity fix on q0, then one fork on q1 that keeps parity
        res = decode(_small_job([False] + [True] * 31, ch, True), list_size=2)
        q0, q1 = order[0], order[1]
        parity = int(hard.sum() & 1)
        base = int(mag[q0]) if parity else 0
        flip = int(mag[q1]) + (int(mag[q0]) if not parity else -int(mag[q0]))
        pair = sorted([base, base + flip])
        assert res.forks == 1 and res.active == 0b11 and res.normsum == pair[0]
        assert sorted(res.metrics[:2]) == [0, pair[1] - pair[0]]

        # REP root: one fork on the sum of costs
        res = decode(_small_job([False] * 31 + [True], ch, True), list_size=2)
        costs = sorted([int(mag[ch < 0].sum()), int(mag[ch >= 0].sum())])
        assert res.forks == 1 and res.active == 0b11 and res.normsum == costs[0]
        assert sorted(res.metrics[:2]) == [0, costs[1] - costs[0]]

        # Rate-0 half, then a Rate-1 half: the penalty, then one fork
        res = decode(_small_job([False] * 16 + [True] * 16, ch, True), list_size=2)
        a, b = ch[:16], ch[16:]
        left = np.where((a < 0) ^ (b < 0), -1, 1) * np.minimum(np.abs(a), np.abs(b))
        penalty = int(np.abs(left[left < 0]).sum())
        right = np.abs(np.clip(a + b, -127, 127))
        assert res.forks == 1 and res.normsum == penalty
        assert sorted(res.metrics[:2]) == [0, int(right.min())]


def test_list2_fork_counts_at_512():
    """Forks of a list of 2 on real frozen sets: Rate-1 min(L - 1, Ns), SPC min(L, Ns) - 1, REP one."""
    from .adaptive_study import count_walk
    from .decoder import RATE1, REP, SPC, LEAF
    for k, e in ((36, 432), (80, 432), (120, 864), (164, 864), (164, 1728)):
        code = build_code(k, e)
        job = DecodeJob(code.n_log, k, k - CRC_LEN, code.info_mask, np.zeros(code.n, dtype=np.int64), fast=True)
        runs = {}
        for size in (2, 8):
            res = runs[size] = decode(job, record_events=False, list_size=size)
            acct, forks, nodes = count_walk(code.info_mask, size)
            assert res.forks == sum(forks.values()) and np.array_equal(acct, res.acct), (k, e, size)
            assert forks[REP] == nodes[REP] and forks[LEAF] == 0
            if size == 2:
                assert forks[RATE1] == nodes[RATE1] and forks[SPC] == nodes[SPC]
        # same walk, fewer node forks and f/g cycles with four slots' PEs a path
        assert runs[2].acct[0] == runs[8].acct[0] and runs[2].acct[1] < runs[8].acct[1]
        assert runs[2].acct[7] < runs[8].acct[7]


def test_list2_four_equal_metrics():
    """All-zero LLRs at L = 2: the four candidates tie, so slot 0's two children survive."""
    n = 32
    mask = [False] * 8 + [True] * 24
    res = decode(_small_job(mask, np.zeros(n), False), list_size=2)
    forks = [ev for ev in res.events if ev.kind == "FORK"]
    assert res.tie16 and res.metrics == (0,) * 8 and res.active == 0b11
    assert forks[0].parent[:2] == (0, 0) and forks[0].active == 0b11
    for ev in forks[1:]:
        assert ev.parent == (0, 0) + (0,) * 6 and ev.bits[:2] == (0, 1) and ev.active == 0b11


def _adaptive_frames(k, e, esn0, seed):
    rng = np.random.default_rng(seed)
    code = build_code(k, e)
    rntis = tuple(int(v) for v in rng.integers(0, 0x10000, 8))
    while True:
        payload = random_payload(k - CRC_LEN, rng)
        soft = quantize(qpsk_channel(transmit_bits(payload, rntis[0], k, e), esn0, rng))
        job = DecodeJob(code.n_log, k, k - CRC_LEN, code.info_mask, rate_recover(code, soft), rntis, 0xFF, False,
                        MSTOP_TABLE_RESET, True)
        yield job, sum(int(b) << i for i, b in enumerate(payload))


def test_adaptive_first_pass_matches():
    from . import adaptive
    frames = _adaptive_frames(60, 432, None, 73)
    for _ in range(4):
        job, want = next(frames)
        out = adaptive.decode_job(job, adaptive.Settings(et_enable=True), adaptive.gate_never)
        first = decode(dataclasses_replace(job, et_enable=True), record_events=False, list_size=2)
        assert out.list_sizes == (2,) and not out.escalated and not out.gated and out.outcome == "detected"
        assert [vars(m) for m in out.reported] == [vars(m) for m in first.matches]
        assert out.reported[0].payload == want and out.reported[0].rnti_idx == 0
        assert out.cycles == (adaptive.pass_cycles(first) + adaptive.GATE_CYCLES,)
        # adaptive list off: one pass with a list of 8, as before
        off = adaptive.decode_job(job, adaptive.Settings(adaptive=False))
        assert off.list_sizes == (8,) and [vars(m) for m in off.reported] == [vars(m) for m in decode(job).matches]


def test_adaptive_escalates():
    """A frame that the list of 2 misses and the list of 8 finds, both with early termination on and off."""
    from . import adaptive
    found = 0
    for job, want in itertools.islice(_adaptive_frames(36, 216, -3.6, 74), 400):
        short = decode(job, record_events=False, list_size=2)
        full = decode(job, record_events=False, list_size=8)
        if short.matches or not any(m.payload == want for m in full.matches):
            continue
        for et in (False, True):
            out = adaptive.decode_job(job, adaptive.Settings(et_enable=et), adaptive.gate_always)
            assert out.escalated and out.list_sizes == (2, 8)
            second = decode(dataclasses_replace(job, et_enable=et), record_events=False, list_size=8)
            assert [vars(m) for m in out.reported] == [vars(m) for m in second.matches]
            assert len(out.cycles) == 2 and out.cycles[1] == adaptive.pass_cycles(second)
            assert out.total_cycles == sum(out.cycles)
        assert any(m.payload == want for m in out.reported)
        found += 1
        if found == 2:
            break
    assert found == 2

    # a first-pass match under MARGIN_THRESH escalates too
    job, want = next(_adaptive_frames(60, 432, None, 75))
    first = decode(job, record_events=False, list_size=2)
    thresh = first.matches[0].margin + 1
    out = adaptive.decode_job(job, adaptive.Settings(et_enable=False, margin_thresh=thresh), adaptive.gate_always)
    assert out.escalated and all(m.margin >= thresh for m in out.reported)


def test_adaptive_gate_stops():
    from . import adaptive
    rng = np.random.default_rng(76)
    code = build_code(80, 432)
    ch = rate_recover(code, quantize(noise_only(432, -3.27, rng)))
    low = tuple(8 * (j + 1) for j in range(MSTOP_STEPS))
    job = DecodeJob(code.n_log, 80, 80 - CRC_LEN, code.info_mask, ch, (1,) * 8, 0xFF, False, low, True)
    first = decode(dataclasses_replace(job, et_enable=True), record_events=False, list_size=2)
    assert first.early_cause == "metric"
    out = adaptive.decode_job(job, adaptive.Settings(et_enable=True), adaptive.gate_no_metric_stop)
    assert out.gated and not out.escalated and out.list_sizes == (2,) and out.outcome == "terminated early"

    # with early termination off the metric gate decides from the unnormalized best metric
    first = decode(job, record_events=False, list_size=2)
    best = adaptive.unnormalized_best(first)
    assert not first.early and best > 0 and first.mean > 0
    entry = (best << 4) // first.mean
    while adaptive.gate_limit(entry, first.mean) >= best:
        entry -= 1
    out = adaptive.decode_job(job, adaptive.Settings(et_enable=False), adaptive.gate_metric(entry))
    assert out.gated and out.list_sizes == (2,) and out.outcome == "not detected" and not out.reported
    out = adaptive.decode_job(job, adaptive.Settings(et_enable=False), adaptive.gate_metric(entry + 1))
    assert out.escalated and out.list_sizes == (2, 8)


def test_adaptive_gate_reset():
    from . import adaptive
    from .decoder import DecodeResult
    assert len(adaptive.GATE_ENTRIES_RESET) == MSTOP_TABLE_COUNT
    assert all(0 <= entry <= adaptive.GATE_NO_LIMIT for entry in adaptive.GATE_ENTRIES_RESET)

    # far above any scaled entry, so only the no-limit entry lets the job through
    first = DecodeResult(False, "", [], 0b11, (0, 9) + (0,) * 6, 60000, 0, False, [], (), (), mean=1)
    assert adaptive.unnormalized_best(first) == 60000
    assert adaptive.gate_metric(adaptive.GATE_NO_LIMIT)(None, first)
    assert not adaptive.gate_metric(adaptive.GATE_NO_LIMIT - 1)(None, first)
    for table, entry in enumerate(adaptive.GATE_ENTRIES_RESET):
        assert adaptive.gate_reset(table)(None, first) == adaptive.gate_rule(entry)(None, first)


def test_figures_adaptive_against_list_off():
    """The adaptive figures decode the list-off figures' frames. At the reset gate every first pass
    without a report escalates, so an escalated frame is lost exactly when the list-off figures
    lose it with the reset table, and a noise-only decode costs the list-off figures' cycles in
    its second pass."""
    import functools
    from . import adaptive, figures
    point = [(36, 216, -3.60, "K = 36, AL2", False, False)]
    table = MSTOP_TABLES_RESET[mstop_table_index(2, 36, MSTOP_BOUNDS_RESET)]
    assert adaptive.GATE_ENTRIES_RESET[mstop_table_index(2, 36, MSTOP_BOUNDS_RESET)] == adaptive.GATE_NO_LIMIT
    off = figures.Point(figures.simulate(point, 100, 100, "report", lambda text: None, workers=2)[0], 0, "report")
    chunks = tuple(functools.partial(figures._adaptive_chunk, noise=noise, margin_thresh=0) for noise in (False, True))
    on = figures.simulate(point, 100, 100, "report", lambda text: None, workers=2, chunks=chunks)[0]

    lost = off.lost(table)
    escalated = [i for i, row in enumerate(on["signal"]) if row["escalated"]]
    assert escalated and len(escalated) < 100
    for i in escalated:
        assert on["signal"][i]["ok"] == (not lost[i]), i
    assert all(row["ok"] for row in on["signal"] if not row["escalated"])

    _, share = off.noise_figures(table)
    for i, row in enumerate(on["noise"]):
        assert row["escalated"] or row["reported"], i
        assert np.isclose(row["list_off"] / off.full, share[i]), i
        if row["escalated"]:
            assert len(row["passes"]) == 2 and row["passes"][1] == row["list_off"]
            assert np.isclose(row["total"], sum(row["passes"]) + adaptive.GATE_CYCLES + adaptive.RESTART_CYCLES)


def test_adaptive_gate_compare():
    from . import adaptive
    from .decoder import DecodeResult

    def first_pass(best, mean):
        # the lowest active metric sits in slot 1, so U needs both the sum and the metric
        lowest = min(best, 3)
        return DecodeResult(False, "", [], 0b11, (7, lowest) + (0,) * 6, best - lowest, 0, False, [], (), (),
                            mean=mean)

    def escalates(entry, best, mean):
        return adaptive.gate_metric(entry)(None, first_pass(best, mean))

    # no-limit entry with mean 0
    for best in (1, 2, 4095, 65535, 70000):
        assert adaptive.unnormalized_best(first_pass(best, 0)) == best
        assert escalates(adaptive.GATE_NO_LIMIT, best, 0)
        assert not escalates(adaptive.GATE_NO_LIMIT - 1, best, 0)
        assert not escalates(0, best, 0)

    # 16 U exactly at entry x mean, and one above
    for entry, mean in ((4094, 8), (1168, 5), (2592, 3), (1136, 6), (16, 1), (1, 16), (4088, 254)):
        best = entry * mean // 16
        assert 16 * best == entry * mean
        assert escalates(entry, best, mean)
        assert not escalates(entry, best + 1, mean)

    # a limit with a fraction keeps its integer part
    assert escalates(4094, 767, 3) and not escalates(4094, 768, 3)

    # against the integer compare on a grid around each limit
    for entry in list(range(0, adaptive.GATE_NO_LIMIT, 37)) + [adaptive.GATE_NO_LIMIT - 1]:
        for mean in range(0, 20):
            middle = entry * mean // 16
            for best in range(max(0, middle - 2), middle + 3):
                assert escalates(entry, best, mean) == (16 * best <= entry * mean), (entry, mean, best)


def main():
    tests = [(name, fn) for name, fn in sorted(globals().items()) if name.startswith("test_") and callable(fn)]
    failed = 0
    for name, fn in tests:
        start = time.time()
        try:
            fn()
            print(f"PASS {name} ({time.time() - start:.1f} s)")
        except Exception as exc:
            failed += 1
            print(f"FAIL {name}: {exc!r}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
