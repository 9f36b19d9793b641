"""Frames, top-level cases and engine vectors of the RTL accuracy, false-alarm and early-termination
figures (make figures, and a sample in make test). The files are described in the model's README
under RTL figures."""
import argparse
import contextlib
import dataclasses
import pathlib
import re
from dataclasses import dataclass

import numpy as np

from . import adaptive
from .candidate import (figures_amplitude, noise_only, pbch_transmit_bits, qpsk_channel, quantize, random_payload,
                        transmit_bits)
from .code import build_code, rate_recover
from .decoder import LIST_SIZE, MSTOP_STEPS, MSTOP_TABLE_COUNT, NUM_RNTIS, DecodeJob, decode, mstop_table_index
from .figures import PBCH_POINTS_FILE, POINTS_FILE, read_point_file
from .gen_top_cases import AL_CODE, Case
from .top_model import LOST, NUM_CARRIERS, TopModel, entry_word, pbch_word, tables_key
from .vectors import engine_block

GENERATOR = "dv/model/gen_figures.py"

CCE_LLRS = 108
STORE_CCES = 256
TABLE_DEPTH = 64
CARRIER_CCES = STORE_CCES // NUM_CARRIERS
RNTI_VALID = (1 << NUM_RNTIS) - 1
NOISE_DECODES = 20000
PBCH_FRAMES = 4000
PBCH_NOISE_DECODES = 20000
CHUNK_FRAMES = 512
SAMPLE_FRAMES = 100
SAMPLE_NOISE = 500
SLOT_CYCLES = 200_000
RECORD_SCREENED_LSB = 70
RECORD_SIZES = 4

# Chunk c of point p draws from seed BASE + 1000 p + c; the samples have their own seeds
SIGNAL_SEED = 10_000
NOISE_SEED = 20_000
SAMPLE_SIGNAL_SEED = 31
SAMPLE_NOISE_SEED = 32


@dataclass(frozen=True)
class Point:
    k: int
    al: int
    esn0: float
    float_bler: float
    frames: int
    pbch: bool = False

    @property
    def e(self):
        return CCE_LLRS * self.al

    @property
    def a(self):
        return self.k - 24

    def label(self):
        kind = "PBCH, " if self.pbch else ""
        return f"{kind}K = {self.k}, AL{self.al}, E = {self.e}, Es/N0 {self.esn0:+.2f} dB"


def read_points(path=POINTS_FILE, pbch_path=PBCH_POINTS_FILE, only=None):
    """The DCI points, then the PBCH point when pbch_path is given. The PBCH point runs PBCH_FRAMES
    frames, whatever number of frames its floating-point figure took. only, a set of (K, AL),
    keeps those DCI points of the file and no other."""
    points = []
    for file, pbch in ((path, False), (pbch_path, True)):
        if file is None:
            continue
        for k, al, esn0, bler, frames in read_point_file(file, pbch):
            if pbch or only is None or (k, al) in only:
                points.append(Point(k, al, esn0, bler, PBCH_FRAMES if pbch else frames, pbch))
    missing = set(only or ()) - {(point.k, point.al) for point in points if not point.pbch}
    if missing:
        raise ValueError(f"{path}: no point " + ", ".join(f"K = {k}, AL{al}" for k, al in sorted(missing)))
    return points


def point_list(text):
    """The (K, AL) pairs of an option such as "100,4 80,8"."""
    pairs = set()
    for item in text.split():
        k, al = item.split(",")
        pairs.add((int(k), int(al)))
    return pairs


@dataclass(frozen=True)
class Chunk:
    name: str
    noise: bool
    seed: int
    segments: tuple     # (point index, candidates), in slot order


def plan(points, frames=None, noise=NOISE_DECODES, size=CHUNK_FRAMES, pbch_noise=PBCH_NOISE_DECODES):
    """Chunks of the full run: signal and noise-only candidates of one point each. The DCI points
    share noise, and the PBCH point has pbch_noise decodes of its own."""
    chunks = []
    dci = sum(1 for point in points if not point.pbch)
    for p, point in enumerate(points):
        total = point.frames if frames is None else frames
        for i, start in enumerate(range(0, total, size)):
            chunks.append(Chunk(f"signal_p{p}_c{i:02d}", False, SIGNAL_SEED + 1000 * p + i,
                                ((p, min(size, total - start)),)))
        share = pbch_noise if point.pbch else noise // dci + (1 if p < noise % dci else 0)
        for i, start in enumerate(range(0, share, size)):
            chunks.append(Chunk(f"noise_p{p}_c{i:02d}", True, NOISE_SEED + 1000 * p + i,
                                ((p, min(size, share - start)),)))
    return chunks


def sample_plan(points, frames=SAMPLE_FRAMES, noise=SAMPLE_NOISE):
    """The make test sample: one signal and one noise-only case over every point."""
    shares = [noise // len(points) + (1 if p < noise % len(points) else 0) for p in range(len(points))]
    return [Chunk("signal", False, SAMPLE_SIGNAL_SEED, tuple((p, frames) for p in range(len(points)))),
            Chunk("noise", True, SAMPLE_NOISE_SEED, tuple((p, n) for p, n in enumerate(shares) if n))]


def slot_capacity(point):
    return min(TABLE_DEPTH, STORE_CCES // point.al)


def engine_job(code, point, ch, rntis, et_enable, reset):
    return DecodeJob(n_log=code.n_log, k=point.k, a=point.a, info_mask=code.info_mask, ch=ch,
                     rnti=tuple(rntis), rnti_valid=RNTI_VALID, et_enable=et_enable,
                     mstop_tables=tables_key(reset.mstop), mstop_bounds=tuple(reset.bounds), al=point.al,
                     fast=reset.fast, dci=not point.pbch,
                     pbch=point.pbch)


def job_key(job):
    """Everything a decode reads from its job. The single table is left out where the job carries all twenty."""
    fields = []
    for field in dataclasses.fields(job):
        value = getattr(job, field.name)
        if field.name in ("ch", "info_mask"):
            value = tuple(int(v) for v in value)
        elif field.name == "mstop_table" and job.mstop_tables is not None:
            value = None
        fields.append(value)
    return tuple(fields)


@contextlib.contextmanager
def shared_decodes():
    """With the adaptive list every noise-only candidate is decoded for the top-level case, for
    the list-off vectors and for the list-on vectors, and the second pass of the list is the
    list-off decode with early termination. We keep the decodes of a chunk so that each is run
    once, which halves the generator's time."""
    cache = {}
    plain = adaptive.decode

    def decode_once(job, record_events=False, record_norm=False, list_size=LIST_SIZE):
        if record_events or record_norm:
            return plain(job, record_events, record_norm, list_size)
        key = (job_key(job), list_size)
        if key not in cache:
            cache[key] = plain(job, record_events, record_norm, list_size)
        return cache[key]

    adaptive.decode = decode_once
    try:
        yield decode_once
    finally:
        adaptive.decode = plain


def adaptive_block(job, reset):
    """Engine vectors of a job with the adaptive list on and everything else as after reset."""
    gate = reset.gate[mstop_table_index(job.al, job.k, job.mstop_bounds)]
    settings = adaptive.Settings(et_enable=job.et_enable, adaptive=True, margin_thresh=reset.margin)
    res = adaptive.decode_job(job, settings, adaptive.gate_rule(gate))
    lines = engine_block(job, res.last)
    lines.insert(1, f"AL 1 {reset.margin} {gate:03x} {int(res.escalated)} {res.list_sizes[-1]}")
    return lines


def generate(chunk, points, out, top=True, engine=True, adaptive_list=False, screen=True):
    """Writes the chunk's files. The random draws do not depend on which files are written or on
    the screen, so a noise-only chunk gives the same candidates to the top-level case and the
    engine vectors in either setting. With adaptive_list the block runs with CTRL.AL_ENABLE set,
    and every candidate also goes into a second vector file with the list on. screen is
    CTRL.SCREEN_ENABLE, set after reset."""
    if not adaptive_list:
        return write_chunk(chunk, points, out, top, engine, False, decode, screen)
    with shared_decodes() as decode_once:
        return write_chunk(chunk, points, out, top, engine, True, decode_once, screen)


def screened_entries(results):
    """(slot, entry) of every status record with a screened size, from the model's slot results."""
    found = set()
    for res in results:
        assert res.mode != LOST
        for rec in res.records:
            assert len(rec.alts) == 1, "a figures slot has exactly one record per entry"
            word = rec.alts[0][2]
            if (word >> RECORD_SCREENED_LSB) & ((1 << RECORD_SIZES) - 1):
                found.add((word & 0xFFFF, (word >> 16) & 0x3F))
    return found


def write_chunk(chunk, points, out, top, engine, adaptive_list, run_decode, screen):
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(chunk.seed)
    reset = TopModel()
    segments = ", ".join(f"{n} x {points[p].label()}" for p, n in chunk.segments)
    head = f"# generated by {GENERATOR} (chunk {chunk.name}, seed {chunk.seed}: {segments})"

    slots = sum(-(-n // slot_capacity(points[p])) for p, n in chunk.segments)
    case = Case(chunk.name, chunk.seed)
    case.lines[0] = head
    case.watchdog(SLOT_CYCLES * (slots + 1))
    case.r("MARGIN_THRESH", reset.margin)
    case.r("MSTOP_BOUNDS", reset.static_value("MSTOP_BOUNDS"))
    for t in range(len(reset.mstop)):
        for i in range(MSTOP_STEPS // 2):
            case.r("MSTOP_TABLE", reset.static_value("MSTOP_TABLE", t, i), t, i)
    for t in range(MSTOP_TABLE_COUNT):
        case.r("SCREEN_THRESH", reset.static_value("SCREEN_THRESH", t), t)
    case.r("CTRL", reset.ctrl_value())
    # CNT_SCREENED is compared in both settings, so with the screen off it must read 0
    case.screen_counted = True
    if adaptive_list:
        for t in range(MSTOP_TABLE_COUNT):
            case.r("GATE_THRESH", reset.static_value("GATE_THRESH", t), t)
    case.rings(desc_log=8, stat_log=9)
    frames_sent = []
    screened = set()
    vectors = [head]
    al_vectors = [head]
    slot = 0

    for p, count in chunk.segments:
        point = points[p]
        code = build_code(point.k, point.e)
        for c in range(NUM_CARRIERS):
            case.w("CAR_RNTI_VALID", c, value=RNTI_VALID)
            case.w("CAR_SIZES", c, value=sum(point.a << (8 * q) for q in range(4)))
            case.w("CAR_CCE_BASE", c, value=CARRIER_CCES * c)
            case.w("CAR_CCE_COUNT", c, value=CARRIER_CCES)
        if slot == 0:
            case.start(et=reset.et_enable, al=adaptive_list or None, screen=screen)

        for first_frame in range(0, count, slot_capacity(point)):
            frames = min(slot_capacity(point), count - first_frame)
            rntis = [[int(v) for v in rng.integers(1, 0x10000, NUM_RNTIS)] for _ in range(NUM_CARRIERS)]
            for c in range(NUM_CARRIERS):
                for j, value in enumerate(rntis[c]):
                    case.w("CAR_RNTI", c, j, value)

            entries, store, rows = [], {}, []
            for n in range(frames):
                carrier, first = n % NUM_CARRIERS, point.al * (n // NUM_CARRIERS)
                prio = int(rng.integers(0, 4))
                if point.pbch:
                    entries.append(pbch_word(first, carrier, prio=prio))
                else:
                    entries.append(entry_word(first, AL_CODE[point.al], carrier, 0b0001, prio=prio))
                if chunk.noise:
                    soft = quantize(noise_only(point.e, point.esn0, rng), figures_amplitude(point.esn0))
                    rows.append((n, "N", 0, 0))
                    if engine:
                        ch = rate_recover(code, soft)
                        for et in (reset.early_build and reset.et_enable, False):
                            job = engine_job(code, point, ch, rntis[carrier], et, reset)
                            vectors += engine_block(job, run_decode(job))
                elif point.pbch:
                    payload = random_payload(point.a, rng)
                    soft = quantize(qpsk_channel(pbch_transmit_bits(payload), point.esn0, rng),
                                    figures_amplitude(point.esn0))
                    rows.append((n, "P", 0, sum(int(b) << i for i, b in enumerate(payload))))
                else:
                    rnti = rntis[carrier][int(rng.integers(0, NUM_RNTIS))]
                    payload = random_payload(point.a, rng)
                    soft = quantize(qpsk_channel(transmit_bits(payload, rnti, point.k, point.e), point.esn0, rng),
                                   figures_amplitude(point.esn0))
                    rows.append((n, "S", rnti, sum(int(b) << i for i, b in enumerate(payload))))
                if engine and adaptive_list:
                    et = reset.early_build and reset.et_enable
                    job = engine_job(code, point, rate_recover(code, soft), rntis[carrier], et, reset)
                    al_vectors += adaptive_block(job, reset)
                base = CARRIER_CCES * carrier + first
                for i in range(point.al):
                    store[base + i] = [int(v) for v in soft[CCE_LLRS * i:CCE_LLRS * (i + 1)]]

            # The table and soft bits of this slot go in while the previous slot decodes
            order = [int(addr) for addr in rng.permutation(sorted(store))]
            slot += 1
            if top:
                case.table(entries)
                for addr in order:
                    case.cce(addr, store[addr])
                if slot > 1:
                    screened |= screened_entries(case.check())
                case.sync()
                case.strobe()
                assert case.model.slot_count == slot
            frames_sent += [(slot, n, p, kind, rnti, point.a, payload) for n, kind, rnti, payload in rows]
    written = []
    if top:
        screened |= screened_entries(case.check())
        truth = [head] + [f"FRAME {slot} {n} {p} {kind} {rnti:04x} {a} {payload:x} {int((slot, n) in screened)}"
                          for slot, n, p, kind, rnti, a, payload in frames_sent]
        case.lines.append("END")
        path = out / f"{chunk.name}.txt"
        path.write_text("\n".join(case.lines) + "\n")
        (out / f"{chunk.name}_truth.txt").write_text("\n".join(truth) + "\n")
        written.append(path)
    if engine and chunk.noise:
        path = out / f"{chunk.name}_engine.txt"
        path.write_text("\n".join(vectors) + "\n")
        written.append(path)
    if engine and adaptive_list:
        path = out / f"{chunk.name}_engine_al.txt"
        path.write_text("\n".join(al_vectors) + "\n")
        written.append(path)
    return written


# Tallies of a chunk's runs
TRUTH_RE = re.compile(r"^FRAME \d+ \d+ (\d+) ([SPN]) [0-9a-f]+ \d+ [0-9a-f]+ ([01])$")
DECODE_RE = re.compile(r"^decode job=(\d+) N=\d+ K=(\d+) early=[01] metric_stop=[01] cycles=(\d+)$", re.M)


def truth_frames(text):
    """(point, kind, screened) of every FRAME line of a truth file, in file order."""
    frames = []
    for line in text.splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        m = TRUTH_RE.match(line)
        if not m:
            raise ValueError(f"bad truth line {line!r}")
        frames.append((int(m[1]), m[2], m[3] == "1"))
    return frames


def screen_counts(frames):
    """Per point: frames, frames screened, noise-only candidates and noise-only candidates screened."""
    counts = {}
    for p, kind, screened in frames:
        row = counts.setdefault(p, [0, 0, 0, 0])
        column = 2 if kind == "N" else 0
        row[column] += 1
        row[column + 1] += int(screened)
    return counts


def screen_cycles(frames, engine_log, ks):
    """Engine cycles of a chunk's noise-only candidates with the screen on, where a screened
    candidate takes none. Noise-only candidate i of the truth file is engine job 2i with early
    termination on and job 2i + 1 with it off, and every decode must carry the K of its point
    (ks[p]). Per point: candidates, screened, cycles with early termination on of the candidates
    not screened, then of all candidates with it on and with it off."""
    decodes = sorted((int(job), int(k), int(cycles)) for job, k, cycles in DECODE_RE.findall(engine_log))
    noise = [(p, screened) for p, kind, screened in frames if kind == "N"]
    if [job for job, _, _ in decodes] != list(range(2 * len(noise))):
        raise ValueError(f"{len(decodes)} decodes for {len(noise)} noise-only candidates")
    tally = {}
    for i, (p, screened) in enumerate(noise):
        (_, k_on, on), (_, k_off, off) = decodes[2 * i], decodes[2 * i + 1]
        if k_on != ks[p] or k_off != ks[p]:
            raise ValueError(f"noise-only candidate {i} of point {p}: decodes of K = {k_on} and {k_off}, "
                             f"expected {ks[p]}")
        row = tally.setdefault(p, [0, 0, 0, 0, 0])
        row[0] += 1
        row[1] += int(screened)
        row[2] += 0 if screened else on
        row[3] += on
        row[4] += off
    return tally


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--points", default=str(POINTS_FILE), help="operating points file")
    parser.add_argument("--pbch-points", default=str(PBCH_POINTS_FILE), help="PBCH operating point file")
    parser.add_argument("--no-pbch", action="store_true", help="DCI points only")
    parser.add_argument("--only", type=point_list, help="DCI points of the file to run, as K,AL pairs")
    parser.add_argument("--out", required=True, help="folder for the generated files")
    parser.add_argument("--sample", action="store_true", help="the make test sample")
    parser.add_argument("--chunk", help="one chunk of the full run, by name")
    parser.add_argument("--frames", type=int, help="frames a point instead of the points file's")
    parser.add_argument("--noise", type=int, default=NOISE_DECODES, help="noise-only DCI decodes in all")
    parser.add_argument("--pbch-noise", type=int, default=PBCH_NOISE_DECODES, help="noise-only PBCH decodes")
    parser.add_argument("--top", action="store_true", help="top-level cases only")
    parser.add_argument("--engine", action="store_true", help="engine vectors only")
    parser.add_argument("--adaptive", action="store_true", help="adaptive list enabled")
    parser.add_argument("--screen", choices=("on", "off"), default="on",
                        help="CTRL.SCREEN_ENABLE, on after reset")
    args = parser.parse_args()
    points = read_points(args.points, None if args.no_pbch else args.pbch_points, args.only)
    chunks = sample_plan(points) if args.sample else plan(points, args.frames, args.noise,
                                                           pbch_noise=args.pbch_noise)
    if args.chunk:
        chunks = [c for c in chunks if c.name == args.chunk]
        if not chunks:
            parser.error(f"no chunk named {args.chunk}")
    top = args.top or not args.engine
    engine = args.engine or not args.top
    for chunk in chunks:
        for path in generate(chunk, points, args.out, top, engine, args.adaptive, args.screen == "on"):
            print(f"{path}: chunk {chunk.name}, seed {chunk.seed}")


if __name__ == "__main__":
    main()
