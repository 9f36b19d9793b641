"""Cycle budget of the adaptive list's passes at N = 512, and the study of its escalation gate."""
import argparse
import sys
import time

import numpy as np

from . import adaptive, cycles
from .code import build_code
from .decoder import (MSTOP_BOUNDS_RESET, MSTOP_TABLES_RESET, ACCT_FROZEN, ACCT_LEAF_FORK, ACCT_LEN, ACCT_NODE, ACCT_NODE_FORK, ACCT_NODE_WORDS,
                      ACCT_OPS, ACCT_RATE0, ACCT_REP, ACCT_WORDS, LEAF, LEND_WORDS, LIST_SIZE, PE_LANES, RATE0,
                      RATE1, REP, SPC, DecodeJob, classify, decode, mstop_table_index)

# N = 512 levels of the DCI grid, and the slot bound of the architecture
N512_E = (432, 864, 1728)
K_RANGE = range(36, 165)
PASS_BUDGET = {2: 450, 8: 800}
SLOT_LIMIT = 41600
LEAD_IN = 808
LAST_WRITE = 50
JOBS_PER_ENGINE = 32
EXTRA = adaptive.GATE_CYCLES + adaptive.RESTART_CYCLES


def op_words(size, share, rule="every"):
    """Cycles of an f or g pass of size LLRs on the PEs of share slots. After the first fork the
    rule is every (every pass, as the decoder counts), large (borrowed PEs only for a pass of at
    least share words, as the lone path borrows them) or none (each path on its own 8 PEs)."""
    words = -(-size // PE_LANES)
    if share == 1 or rule == "none" or (rule == "large" and words < share):
        return words
    return -(-words // share)


def count_walk(mask, list_size, rule="every"):
    """Node account and forks by node kind of a fast-build decode, from the info mask alone.

    Written apart from the decoder's walk so that each checks the other."""
    n = len(mask)
    acct = np.zeros(ACCT_LEN, dtype=np.int64)
    forks = {LEAF: 0, REP: 0, RATE1: 0, SPC: 0}
    nodes = {RATE0: 0, REP: 0, RATE1: 0, SPC: 0}

    def share():
        return LEND_WORDS if sum(forks.values()) == 0 else LIST_SIZE // list_size

    def node(start, size):
        part = mask[start:start + size]
        kind = classify(part, True, n)
        if kind == LEAF:
            if part[0]:
                acct[ACCT_LEAF_FORK] += 1
                forks[LEAF] += 1
            else:
                acct[ACCT_FROZEN] += 1
            return
        if kind in nodes:
            nodes[kind] += 1
            acct[{RATE0: ACCT_RATE0, REP: ACCT_REP}.get(kind, ACCT_NODE)] += 1
            acct[ACCT_NODE_WORDS] += -(-size // PE_LANES)
            if kind == REP:
                forks[REP] += 1
            elif kind == RATE1:
                forks[RATE1] += min(list_size - 1, size)
                acct[ACCT_NODE_FORK] += min(list_size - 1, size)
            elif kind == SPC:
                forks[SPC] += min(list_size, size) - 1
                acct[ACCT_NODE_FORK] += min(list_size, size) - 1
            return
        half = size // 2
        for child in (start, start + half):
            acct[ACCT_OPS] += 1
            first = sum(forks.values()) == 0
            acct[ACCT_WORDS] += op_words(half, share(), "large" if first else rule)
            node(child, half)

    node(0, n)
    return acct, forks, nodes


def decoder_acct(k, e, list_size):
    code = build_code(k, e)
    job = DecodeJob(code.n_log, k, k - 24, code.info_mask, np.zeros(code.n, dtype=np.int64), fast=True)
    res = decode(job, record_events=False, list_size=list_size)
    return np.array(res.acct, dtype=np.int64), res.forks


def budget_rows(ks=K_RANGE, es=N512_E):
    """Per (K, E): forks by kind and cycles of both passes, the decoder's account checked against the walk."""
    rows = []
    for k in ks:
        for e in es:
            if k > e:
                continue
            mask = build_code(k, e).info_mask
            row = dict(k=k, e=e)
            for size in (2, 8):
                acct, forks, nodes = count_walk(mask, size)
                model_acct, model_forks = decoder_acct(k, e, size)
                if not np.array_equal(acct, model_acct) or sum(forks.values()) != model_forks:
                    raise AssertionError(f"K={k} E={e} L={size}: walk {acct.tolist()} decoder {model_acct.tolist()}")
                row[size] = dict(acct=acct, forks=forks, nodes=nodes, cycles=cycles.decode_cycles(acct))
            for rule in ("large", "none"):
                row[rule] = cycles.decode_cycles(count_walk(mask, 2, rule)[0]) + EXTRA
            row["first"] = row[2]["cycles"] + EXTRA
            row["both"] = row["first"] + row[8]["cycles"]
            rows.append(row)
    return rows


def slot_bound(job_cycles):
    return LEAD_IN + JOBS_PER_ENGINE * job_cycles + LAST_WRITE


def over_text(over):
    if not over:
        return ""
    if len(over) <= 8:
        return ", (K, E) = " + " ".join(f"({k}, {e})" for k, e in over)
    return f", K from {min(k for k, _ in over)} up"


def budget(args):
    rows = budget_rows()
    print("Cycles of the L = 2 pass include the gate and restart allowance of "
          f"{EXTRA} cycles; each column is the worst E of its K")
    print("  K  E  L2 forks: leaf REP Rate-1 SPC  L8 forks  L2 pass: large every none  L8 pass  job  slot bound")
    for k in K_RANGE:
        mine = [r for r in rows if r["k"] == k]
        row = max(mine, key=lambda r: r["first"])
        f = row[2]["forks"]
        l8 = max(mine, key=lambda r: r[8]["cycles"])
        both = max(r["both"] for r in mine)
        if args.every and k % args.every and k not in (K_RANGE[0], K_RANGE[-1]):
            continue
        print(f"{k:3d} {row['e']:4d}  {f[LEAF]:3d} {f[REP]:3d} {f[RATE1]:3d} {f[SPC]:3d}  "
              f"{sum(l8[8]['forks'].values()):4d}  {max(r['large'] for r in mine):6.1f} {row['first']:6.1f} "
              f"{max(r['none'] for r in mine):6.1f}  {l8[8]['cycles']:6.1f}  {both:6.1f}  {slot_bound(both):6.0f}")
    print(f"{len(rows)} codes (K = {K_RANGE[0]} to {K_RANGE[-1]}, E = {', '.join(map(str, N512_E))}); "
          "the decoder's account equals the walk's in every code at L = 2 and L = 8")
    for rule in ("large", "every", "none"):
        key = "first" if rule == "every" else rule
        worst = max(rows, key=lambda r: r[key])
        over = sorted({(r["k"], r["e"]) for r in rows if r[key] > PASS_BUDGET[2]})
        print(f"L = 2 pass, PE sharing {rule}: worst {worst[key]:.1f} cycles at K = {worst['k']}, E = {worst['e']}, "
              f"{len(over)} codes over {PASS_BUDGET[2]}" + over_text(over))
    second = max(rows, key=lambda r: r[8]["cycles"])
    print(f"L = 8 pass: worst {second[8]['cycles']:.1f} cycles at K = {second['k']}, E = {second['e']} "
          f"(budget {PASS_BUDGET[8]})")
    both = max(rows, key=lambda r: r["both"])
    print(f"escalated job: worst {both['both']:.1f} cycles at K = {both['k']}, E = {both['e']}; slot bound "
          f"{LEAD_IN} + {JOBS_PER_ENGINE} x {both['both']:.1f} + {LAST_WRITE} = {slot_bound(both['both']):.0f} "
          f"(limit {SLOT_LIMIT})")
    first = max(rows, key=lambda r: r["first"])
    fail = (first["first"] > PASS_BUDGET[2] or second[8]["cycles"] > PASS_BUDGET[8]
            or slot_bound(both["both"]) > SLOT_LIMIT)
    print("budget " + ("missed" if fail else "met"))
    return 1 if fail else 0


def queue_nodes(list_size):
    """Node kinds of crc_queue with the forks of a pass with a list of list_size."""
    return ([("leaf", 1, 1), ("rep", 1, 1)]
            + [(f"rate1/{1 << s}", 1 << s, min(list_size - 1, 1 << s)) for s in range(1, 6)]
            + [(f"spc/{1 << s}", (1 << s) - 1, min(list_size, 1 << s) - 1) for s in range(2, 6)])


def _queue_worst(args):
    from . import crc_queue
    k, list_size = args
    # worst_case reads the node kinds from the module, so each worker sets them for its list size
    crc_queue.NODES = queue_nodes(list_size)
    return crc_queue.worst_case(k)


def queue(args):
    import concurrent.futures
    from . import crc_queue
    ks = list(range(crc_queue.K_MIN, crc_queue.K_IL_MAX + 1))
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.workers) as pool:
        worst = list(pool.map(_queue_worst, [(k, args.list_size) for k in ks]))
    for k, (most, sequence) in zip(ks, worst):
        if args.all or most >= crc_queue.QUEUE_DEPTH:
            print(f"K={k} worst={most} nodes={' '.join(sequence[-4:])}")
    top = max(most for most, _ in worst)
    counts = {m: sum(1 for most, _ in worst if most == m) for m in sorted({most for most, _ in worst})}
    print(f"list of {args.list_size}: worst over {len(ks)} K {top} of {crc_queue.QUEUE_DEPTH} entries; K values by "
          f"worst fill {counts}")
    return 0 if top < crc_queue.QUEUE_DEPTH else 1


# Gate study: tuning frames of its own, on seeds that no report, check or table fit uses
GATE_SEEDS = (310, 410)
GATE_ENTRIES = tuple(range(0, 4096, 16))
ACCURACY = 0.0125


def _first(res, want=None, pbch=False):
    """What the gate and the result writer see of one pass (MARGIN_THRESH at its reset value, 0)."""
    if want is None:
        ok = False
    else:
        ok = any(m.pbch == pbch and (pbch or m.rnti_idx == 0) and m.payload == want for m in res.matches)
    return dict(ok=ok, matches=len(res.matches), early=res.early_cause, best=adaptive.unnormalized_best(res),
                mean=res.mean, cycles=adaptive.pass_cycles(res))


def _frame(job, want, pbch):
    """Both passes with early termination on and off. A pass that no stop ended is the same with
    early termination off, so it is decoded once."""
    from dataclasses import replace
    row = {}
    for size in (2, 8):
        on = decode(job, record_events=False, list_size=size)
        off = on if not on.early else decode(replace(job, et_enable=False), record_events=False, list_size=size)
        row[(size, True)] = _first(on, want, pbch)
        row[(size, False)] = _first(off, want, pbch)
    return row


def _gate_chunk(args):
    from .candidate import figures_amplitude, noise_only, pbch_transmit_bits, qpsk_channel, quantize, random_payload
    from .candidate import transmit_bits
    from .code import rate_recover
    from .figures import TX_RNTI, _job
    k, e, esn0, frames, seed, pbch, noise = args
    rng = np.random.default_rng(seed)
    code = build_code(k, e)
    rows = []
    for _ in range(frames):
        if noise:
            rntis = tuple(int(v) for v in rng.integers(0, 0x10000, 8))
            soft = quantize(noise_only(e, esn0, rng), figures_amplitude(esn0))
            want = None
        else:
            rntis = (TX_RNTI,) + tuple(int(v) for v in rng.integers(0, 0x10000, 7))
            payload = random_payload(k - 24, rng)
            bits = pbch_transmit_bits(payload) if pbch else transmit_bits(payload, TX_RNTI, k, e)
            soft = quantize(qpsk_channel(bits, esn0, rng), figures_amplitude(esn0))
            want = sum(int(b) << i for i, b in enumerate(payload))
        ch = rate_recover(code, soft)
        job = _job(k, e, ch, rntis, MSTOP_TABLES_RESET, e // 108, pbch)
        rows.append(_frame(job, want, pbch))
    return rows


def gate_points():
    from .figures import PBCH_POINTS_FILE, POINTS_FILE, read_points
    return read_points(POINTS_FILE, PBCH_POINTS_FILE)


def simulate_gate(frames, noise, workers, log, offset=0.0):
    import multiprocessing
    data = []
    with multiprocessing.Pool(workers) as pool:
        for index, (k, e, esn0, name, pbch, _) in enumerate(gate_points()):
            esn0 += offset
            point = dict(k=k, e=e, esn0=esn0, name=name, pbch=pbch)
            for kind, count, base in (("signal", frames, GATE_SEEDS[0]), ("noise", noise, GATE_SEEDS[1])):
                jobs = [(k, e, esn0, min(50, count - start), (base + index) * 100003 + start, pbch, kind == "noise")
                        for start in range(0, count, 50)]
                point[kind] = [row for rows in pool.map(_gate_chunk, jobs) for row in rows]
            data.append(point)
            log(f"{name}: {esn0:+.2f} dB, {frames} frames and {noise} noise-only decodes")
    return data


def full_cycles(k, e):
    return cycles.decode_cycles(count_walk(build_code(k, e).info_mask, LIST_SIZE)[0])


def evaluate(rows, et, gate, full):
    """Lost frames, matches (false alarms on noise), escalations and the mean cycles of a job, also
    as a share of full, for gate(first pass) -> escalate."""
    lost = alarms = escalated = 0
    spent = 0.0
    for row in rows:
        first, second = row[(2, et)], row[(8, et)]
        used = first["cycles"] + adaptive.GATE_CYCLES
        if first["matches"]:
            hit, count = first["ok"], first["matches"]
        elif gate(first):
            escalated += 1
            used += adaptive.RESTART_CYCLES + second["cycles"]
            hit, count = second["ok"], second["matches"]
        else:
            hit, count = False, 0
        lost += not hit
        alarms += count
        spent += used
    return dict(lost=lost, alarms=alarms, escalated=escalated, share=spent / len(rows) / full, count=len(rows),
                mean=spent / len(rows))


def gate_rules(entry):
    """Gate rules of the study, on the recorded first pass."""
    def metric(first):
        return entry == adaptive.GATE_NO_LIMIT or first["best"] <= adaptive.gate_limit(entry, first["mean"])

    def no_stop(first):
        return first["early"] != "metric"

    return {"always": lambda first: True, "no metric stop": no_stop, "metric": metric,
            "both": lambda first: no_stop(first) and metric(first)}


def fit_entry(rows, et, rule, budget_lost):
    """Smallest entry whose lost frames stay within budget_lost on rows. A gate that escalates
    more often never loses more frames, so the first such entry is the cheapest on noise."""
    for entry in GATE_ENTRIES:
        if evaluate(rows, et, gate_rules(entry)[rule], 1.0)["lost"] <= budget_lost:
            return entry
    return GATE_ENTRIES[-1]


def point_table(point):
    return mstop_table_index(point["e"] // 108, point["k"], MSTOP_BOUNDS_RESET)


def reset_summary(data):
    """Every gate of the study against the adaptive list off. The metric and combined gates take the
    entry fitted on the even frames to lose none beyond escalating always, apart for early
    termination on and off, and the last row is the engine's rule at its reset entries."""
    dci = [p for p in data if not p["pbch"]]
    rule = {"metric": "metric", "stop": "no metric stop", "both": "both"}[adaptive.GATE_RULE]
    print(f"\nReset: AL_ENABLE {int(adaptive.AL_ENABLE_RESET)}, rule {adaptive.GATE_RULE}, entries "
          + " ".join(f"t{point_table(p)}={adaptive.GATE_ENTRIES_RESET[point_table(p)]}" for p in data)
          + ", others " + ",".join(sorted({str(v) for v in adaptive.GATE_ENTRIES_RESET})))
    for et in (True, False):
        print(f"Early termination {'on' if et else 'off'}: block errors of each point, false alarms of all "
              "noise-only decodes, and per point the noise escalated, the noise-only share and the mean "
              "cycles of frames")
        gates = ["adaptive list off", "always", "no metric stop", "metric", "both", "reset"]
        for name in gates:
            cells, alarms, shares = [], 0, []
            for p in data:
                full = full_cycles(p["k"], p["e"])
                sig, noi = p["signal"], p["noise"]
                if name == "adaptive list off":
                    lost = sum(not r[(8, et)]["ok"] for r in sig)
                    alarms += sum(r[(8, et)]["matches"] for r in noi)
                    share = np.mean([r[(8, et)]["cycles"] for r in noi]) / full
                    mean = np.mean([r[(8, et)]["cycles"] for r in sig])
                    cells.append(f"{lost:3d}    -  {100 * share:5.1f}% {mean:4.0f}")
                else:
                    if name in ("metric", "both"):
                        entry = fit_entry(sig[0::2], et, name,
                                          evaluate(sig[0::2], et, gate_rules(0)["always"], full)["lost"])
                        gate = gate_rules(entry)[name]
                    elif name == "reset":
                        entry = adaptive.GATE_ENTRIES_RESET[point_table(p)]
                        gate = gate_rules(entry)[rule]
                    else:
                        entry, gate = None, gate_rules(0)[name]
                    s_all, n = evaluate(sig, et, gate, full), evaluate(noi, et, gate, full)
                    alarms += n["alarms"]
                    share = n["share"]
                    text = f"{s_all['lost']:3d} {n['escalated']:4d}  {100 * share:5.1f}% {s_all['mean']:4.0f}"
                    cells.append(text + (f" ({entry})" if entry is not None else ""))
                if not p["pbch"]:
                    shares.append(share)
            print(f"  {name:18s} " + " | ".join(cells) + f" | alarms {alarms}, DCI mean noise-only share "
                  f"{100 * np.mean(shares):.1f}%")
    print("points: " + ", ".join(f"{p['name']} (table {point_table(p)})" for p in data)
          + f"; DCI mean over {len(dci)} points")


def gate_study(args):
    import pickle
    log = print
    if args.rows:
        data = pickle.load(open(args.rows, "rb"))
    else:
        start = time.time()
        data = simulate_gate(args.frames, args.noise, args.workers, log, args.offset)
        log(f"simulated in {time.time() - start:.0f} s")
        if args.save:
            pickle.dump(data, open(args.save, "wb"))
    if args.summary:
        reset_summary(data)
        return 0
    for et in (True, False):
        print(f"\nEarly termination {'on (reset stop tables)' if et else 'off'}")
        print("point  rule  fit (even frames: none lost beyond escalating always, or within 1.25%)  entry  "
              "lost of all frames (of the odd frames)  false alarms  noise escalated  noise-only share  "
              "signal mean share")
        for p in data:
            full = full_cycles(p["k"], p["e"])
            sig, noi = p["signal"], p["noise"]
            even, odd = sig[0::2], sig[1::2]
            ref_even = evaluate(even, et, gate_rules(0)["always"], full)["lost"]
            off = dict(lost=sum(not r[(8, et)]["ok"] for r in sig),
                       alarms=sum(r[(8, et)]["matches"] for r in noi),
                       share=np.mean([r[(8, et)]["cycles"] for r in noi]) / full,
                       signal=np.mean([r[(8, et)]["cycles"] for r in sig]) / full)
            print(f"{p['name']}: adaptive list off: lost {off['lost']} of {len(sig)}, false alarms {off['alarms']} "
                  f"of {len(noi)}, noise-only share {100 * off['share']:.1f}%, signal {100 * off['signal']:.1f}%")
            fits = [("always", "", 0), ("no metric stop", "", 0)]
            for rule in ("metric", "both"):
                fits.append((rule, "none lost", fit_entry(even, et, rule, ref_even)))
                fits.append((rule, "1.25%", fit_entry(even, et, rule, int(ACCURACY * len(even)))))
            for rule, fit, entry in fits:
                gate = gate_rules(entry)[rule]
                s_all = evaluate(sig, et, gate, full)
                s_odd = evaluate(odd, et, gate, full)
                n = evaluate(noi, et, gate, full)
                print(f"  {rule:15s} {fit:9s} {entry:5d}  {s_all['lost']:4d} of {len(sig)} "
                      f"({s_odd['lost']} of {len(odd)})  {n['alarms']:3d} of {len(noi)}  {n['escalated']:5d}  "
                      f"{100 * n['share']:5.1f}%  {100 * s_all['share']:5.1f}% ({s_all['mean']:.0f} cycles, "
                      f"full {full:.0f})")
            if args.curve:
                for entry in args.curve:
                    s_all = evaluate(sig, et, gate_rules(entry)["metric"], full)
                    n = evaluate(noi, et, gate_rules(entry)["metric"], full)
                    print(f"    metric {entry:5d}: lost {s_all['lost']:4d}, noise escalated {n['escalated']:5d}, "
                          f"share {100 * n['share']:5.1f}%, alarms {n['alarms']}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    cmd = sub.add_parser("budget", help="forks and cycles of both passes for every DCI K at N = 512")
    cmd.add_argument("--every", type=int, default=0, help="print every n-th K only (the summary covers all)")
    cmd = sub.add_parser("queue", help="worst fill of the CRC unit's event queue for a pass with a list of L")
    cmd.add_argument("--list-size", type=int, default=2)
    cmd.add_argument("--workers", type=int, default=2)
    cmd.add_argument("--all", action="store_true", help="print every K, not only those that fill the queue")
    cmd = sub.add_parser("gate", help="gate rules on tuning frames: block errors, false alarms and cycles")
    cmd.add_argument("--frames", type=int, default=2000, help="signal frames a point")
    cmd.add_argument("--noise", type=int, default=2000, help="noise-only decodes a point, eight RNTIs each")
    cmd.add_argument("--workers", type=int, default=2)
    cmd.add_argument("--save", help="keep the recorded passes in this file")
    cmd.add_argument("--rows", help="evaluate passes recorded by an earlier --save")
    cmd.add_argument("--curve", type=int, nargs="*", help="also print the metric gate at these entries")
    cmd.add_argument("--summary", action="store_true", help="print only the gates against the reset values")
    cmd.add_argument("--offset", type=float, default=0.0, help="Es/N0 above each operating point, in dB")
    args = parser.parse_args()
    start = time.time()
    status = {"budget": budget, "queue": queue, "gate": gate_study}[args.command](args)
    print(f"{time.time() - start:.0f} s")
    return status


if __name__ == "__main__":
    sys.exit(main())
