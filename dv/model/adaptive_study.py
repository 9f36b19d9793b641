"""Cycle budget of the adaptive list's passes at N = 512, and the study of its escalation gate."""
import argparse
import sys
import time

import numpy as np

from . import adaptive, cycles
from .code import build_code
from .decoder import (ACCT_FROZEN, ACCT_LEAF_FORK, ACCT_LEN, ACCT_NODE, ACCT_NODE_FORK, ACCT_NODE_WORDS,
                      ACCT_OPS, ACCT_RATE0, ACCT_REP, ACCT_WORDS, LEAF, LEND_WORDS, LIST_SIZE, PE_LANES, RATE0,
                      RATE1, REP, SPC, DecodeJob, classify, decode)

# N = 512 levels of the DCI grid, and the slot bound of the architecture
N512_E = (432, 864, 1728)
K_RANGE = range(36, 165)
PASS_BUDGET = {2: 450, 8: 800}
SLOT_LIMIT = 41600
LEAD_IN = 808
LAST_WRITE = 50
JOBS_PER_ENGINE = 32
EXTRA = adaptive.GATE_CYCLES + adaptive.RESTART_CYCLES


# PE sharing after the first fork: borrowed PEs only on passes of at least as many words as
# slots shared (the rule of the lone path before the first fork, and the decoder's account),
# on passes of every size, or none at all
SHARE_RULES = ("large", "every", "none")


def op_words(size, share, rule="large"):
    words = -(-size // PE_LANES)
    if share == 1 or rule == "none" or (rule == "large" and words < share):
        return words
    return -(-words // share)


def count_walk(mask, list_size, rule="large"):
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
            for rule in ("every", "none"):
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
              f"{sum(l8[8]['forks'].values()):4d}  {row['first']:6.1f} {max(r['every'] for r in mine):6.1f} "
              f"{max(r['none'] for r in mine):6.1f}  {l8[8]['cycles']:6.1f}  {both:6.1f}  {slot_bound(both):6.0f}")
    print(f"{len(rows)} codes (K = {K_RANGE[0]} to {K_RANGE[-1]}, E = {', '.join(map(str, N512_E))}); "
          "the decoder's account equals the walk's in every code at L = 2 and L = 8")
    for rule in ("large", "every", "none"):
        key = "first" if rule == "large" else rule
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    cmd = sub.add_parser("budget", help="forks and cycles of both passes for every DCI K at N = 512")
    cmd.add_argument("--every", type=int, default=0, help="print every n-th K only (the summary covers all)")
    args = parser.parse_args()
    start = time.time()
    status = {"budget": budget}[args.command](args)
    print(f"{time.time() - start:.0f} s")
    return status


if __name__ == "__main__":
    sys.exit(main())
