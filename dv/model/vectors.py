"""Writers for the engine and CRC vector files."""
from .decoder import NUM_RNTIS, PBCH_HYP, job_table, mstop_level

PAYLOAD_DIGITS = 35


def hex_payload(value):
    return f"{value:0{PAYLOAD_DIGITS}x}"


def job_rntis(job):
    return " ".join(f"{r & 0xFFFF:04x}" for r in job.rnti)


def job_flags(job):
    """DCI and PBCH flags, written only for jobs other than a plain DCI job, so older files keep their form."""
    return "" if job.dci and not job.pbch else f" {int(job.dci)} {int(job.pbch)}"


def engine_block(job, res):
    n = 1 << job.n_log
    mask = sum(1 << i for i, b in enumerate(job.info_mask) if b)
    lines = [
        f"JOB {job.n_log} {job.k} {job.a} {job.rnti_valid:02x} {job_rntis(job)} "
        f"{int(job.et_enable)} " + " ".join(f"{v:03x}" for v in job_table(job)) + f" {int(job.fast)}"
        + job_flags(job),
    ]
    if job.mstop_tables is not None:
        # the level, the class boundaries and all 20 tables, table 4 x level + class first
        lines.append(f"TABLES {mstop_level(job.al)} " + " ".join(str(b) for b in job.mstop_bounds) + " "
                     + " ".join(f"{v:03x}" for table in job.mstop_tables for v in table))
    lines += [
        f"MASK {mask:0{n // 4}x}",
        "CH " + " ".join(f"{int(v) & 0xFF:02x}" for v in job.ch),
        f"RES {int(res.early)} {len(res.matches)} {int(res.early_cause == 'metric')}",
    ]
    for m in res.matches:
        lines.append(f"MATCH {m.rnti_idx} {m.rnti:04x} {m.metric} {m.margin} {m.path} {hex_payload(m.payload)}")
    lines.append(f"LIST {res.active:02x} " + " ".join(str(v) for v in res.metrics) + f" {res.normsum}")
    lines.append("END")
    return lines


def crc_block(job, res):
    lines = [f"JOB {job.k} {job.a} {job.rnti_valid:02x} {job_rntis(job)} {int(job.et_enable)}" + job_flags(job)]
    for ev in res.events:
        if ev.kind == "FORK":
            bits = sum(b << s for s, b in enumerate(ev.bits))
            lines.append(f"FORK {ev.count} {ev.active:02x} " + " ".join(str(p) for p in ev.parent) + f" {bits:02x}")
        elif ev.kind == "BITS":
            lines.append(f"BITS {ev.count} {ev.active:02x} " + " ".join(f"{w:02x}" for w in ev.bits))
        elif ev.kind == "END":
            lines.append(f"ENDEVT {ev.active:02x} " + " ".join(str(v) for v in ev.metric))
    lines.append(f"FAILED {res.marks:02x} {int(res.all_failed)}")
    if not res.early:
        by_index = {m.rnti_idx: m for m in res.matches}
        match = sum(1 << r for r in by_index if r < NUM_RNTIS)
        fields = []
        for r in range(NUM_RNTIS):
            m = by_index.get(r)
            if m is None:
                fields.append("0 0 0 0")
            else:
                fields.append(f"{m.path} {m.metric} {m.margin} {hex_payload(m.payload)}")
        lines.append(f"FINAL {match:02x} " + " ".join(fields))
        if job.pbch:
            m = by_index.get(PBCH_HYP)
            lines.append("PBCH " + (f"1 {m.path} {m.metric} {m.margin} {hex_payload(m.payload)}" if m else "0 0 0 0 0"))
    lines.append("END")
    return lines

