"""Worst-case fill of hnd_crc's event queue, over every K and every node sequence of a decode."""
import argparse
import concurrent.futures as cf
import sys

from .tables import INTERLEAVER_MAX, K_IL_MAX

LANES = 8
GROUPS = (K_IL_MAX + LANES - 1) // LANES
QUEUE_DEPTH = 8
LIST_PASS = 3
END_DRAIN = 24

# Smallest K that the engine takes, one payload bit
K_MIN = 25

# Node kinds of the fast build: (name, information bits, forks). A single information bit
# (leaf) or REP node forks once with one bit. Rate-1 and SPC nodes fork with no bit, up to
# seven times, and send their bits after the last fork, eight to an event.
NODES = ([("leaf", 1, 1), ("rep", 1, 1)]
         + [(f"rate1/{1 << s}", 1 << s, (1 << s) if s < 3 else 7) for s in range(1, 6)]
         + [(f"spc/{1 << s}", (1 << s) - 1, (1 << s) - 1 if s < 3 else 7) for s in range(2, 6)])


def node_events(node, drain):
    """Events of one node as {cycle: positions needed}, counted from the earliest cycle in which
    the controller could launch a node's first pass, the earliest launch of the next node, and
    whether a single bit next would wait one cycle more."""
    name, info, forks = node
    if name in ("leaf", "rep"):
        # A single bit is reached through a drain cycle, which a short wait may already cover
        place = LIST_PASS + (drain if name == "leaf" else 0)
        return {place: 1}, place + 2, 1
    events = {}
    places = [LIST_PASS * (f + 1) for f in range(forks)]
    for f, place in enumerate(places):
        # The last placement goes out in its own cycle, the others a cycle later
        events[place if f == forks - 1 else place + 1] = 0
    last = places[-1]
    chunks = (info + LANES - 1) // LANES
    for c in range(chunks):
        events[last + 1 + c] = min(LANES, info - LANES * c)
    return events, last + max(2, chunks + 1), int(chunks < 2)


def kept_per_group(k):
    return tuple(sum(1 for pi in INTERLEAVER_MAX[LANES * g:LANES * (g + 1)] if pi + k >= K_IL_MAX)
                 for g in range(GROUPS))


def worst_case(k):
    """Most events that hnd_crc's queue holds in a decode of K bits, and the node sequence that
    reaches it. The state is the queue (positions each event needs), the interleaver walk (next
    group, group in flight, positions queued) and the event on its way through the controller's
    own queue, which adds a cycle, stepped cycle by cycle as in the RTL."""
    kept = kept_per_group(k)

    def step(state, sent):
        queue, group, in_flight, landing, avail, arriving = state
        need = queue[0] if queue else 0
        pop = bool(queue) and need <= avail
        taken = need if pop else 0
        pushed = landing if in_flight else 0
        issue = group < GROUPS and avail + pushed - taken <= LANES
        queue = queue[1:] if pop else queue
        if arriving is not None:
            queue = queue + (arriving,)
        if issue:
            return (queue, group + 1, True, kept[group], avail + pushed - taken, sent)
        return (queue, group, False, 0, avail + pushed - taken, sent)

    memo = {}

    def search(state, left, drain):
        key = (state, left, drain)
        if key in memo:
            return memo[key]
        best = (0, ())
        # Once the walk has finished, every event finds its positions at once
        if state[1] < GROUPS or state[2]:
            for node in NODES:
                if node[1] > left:
                    continue
                events, span, next_drain = node_events(node, drain)
                if node[1] == left:
                    events[max(events) + 1] = 0
                    span += END_DRAIN
                here = state
                most = 0
                for cycle in range(span):
                    here = step(here, events.get(cycle))
                    most = max(most, len(here[0]))
                after = search(here, left - node[1], next_drain) if node[1] < left else (0, ())
                if max(most, after[0]) > best[0]:
                    # The sequence is kept up to the node in which the queue peaks
                    best = (most, (node[0],)) if most >= after[0] else (after[0], (node[0],) + after[1])
        memo[key] = best
        return best

    # The start event has been applied and the walk is running, three cycles after the
    # controller sent it, which is the earliest cycle of its first launch
    return search(((), 0, False, 0, 0, None), k, 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("k", nargs="*", type=int, help="K values (default: every K from 25 to 164)")
    parser.add_argument("--workers", type=int, default=2)
    args = parser.parse_args()
    ks = args.k or list(range(K_MIN, K_IL_MAX + 1))
    with cf.ProcessPoolExecutor(max_workers=args.workers) as pool:
        results = dict(zip(ks, pool.map(worst_case, ks)))
    for k in ks:
        most, sequence = results[k]
        print(f"K={k} worst={most} nodes={' '.join(sequence)}")
    top = max(most for most, _ in results.values())
    print(f"worst over {len(ks)} K: {top} of {QUEUE_DEPTH} entries")
    return 0 if top < QUEUE_DEPTH else 1


if __name__ == "__main__":
    sys.exit(main())
