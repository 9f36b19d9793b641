"""Fast-build engine cycles of a decode from the decoder's node account, checked against the engine bench."""
import argparse
import re
import sys

import numpy as np

from .code import build_code
from .decoder import ACCT_LEN, LIST_SIZE, DecodeJob, decode

# Cycles per count of the node account (decoder.ACCT_*), fitted with --fit to the cycles that
# the engine_fast bench prints
WEIGHTS = np.array([0.0, 0.958, 0.0, 0.0, 1.305, 6.267, 6.87, 2.673, 0.0])
START = 9.9
STOP = 0.0

PERF = re.compile(r"perf N=(\d+) E=(\d+) K=(\d+) cycles=(\d+)")
DECODE = re.compile(r"decode job=(\d+) N=(\d+) K=(\d+) early=(\d) metric_stop=(\d) cycles=(\d+)")


def decode_cycles(acct, early=False):
    return float(np.dot(WEIGHTS, acct) + START + (STOP if early else 0.0))


def stop_cycles(acct_trace):
    """Cycles of a decode that the metric stop ends at each recorded normalization."""
    return np.asarray(acct_trace, dtype=np.float64) @ WEIGHTS + START + STOP


def full_acct(k, e, list_size=LIST_SIZE):
    code = build_code(k, e)
    job = DecodeJob(code.n_log, k, k - 24, code.info_mask, np.zeros(code.n, dtype=np.int64), fast=True)
    return np.array(decode(job, record_events=False, list_size=list_size).acct, dtype=np.float64)


def bench_samples(log_text):
    """(account, early stop, cycles) of every full decode of the grid and every metric-stopped decode."""
    from .gen_vectors import fast_jobs
    samples = []
    for n, e, k, cyc in PERF.findall(log_text):
        samples.append((full_acct(int(k), int(e)), False, int(cyc), f"full K={k} E={e}"))
    jobs = None
    for job_id, n, k, early, metric, cyc in DECODE.findall(log_text):
        if metric != "1":
            continue
        jobs = jobs or fast_jobs()
        job = jobs[int(job_id)]
        assert job.k == int(k) and (1 << job.n_log) == int(n)
        res = decode(job, record_events=False)
        assert res.early_cause == "metric"
        samples.append((np.array(res.acct, dtype=np.float64), True, int(cyc), f"stop job {job_id} K={k}"))
    return samples


def fit(samples):
    rows = np.array([np.append(a, [1.0, float(stop)]) for a, stop, _, _ in samples])
    target = np.array([c for _, _, c, _ in samples], dtype=np.float64)
    used = rows.any(axis=0)
    solution = np.zeros(rows.shape[1])
    solution[used] = np.linalg.lstsq(rows[:, used], target, rcond=None)[0]
    return solution


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="output of the engine_fast bench run with +print_cycles")
    parser.add_argument("--fit", action="store_true", help="print least-squares weights instead of checking")
    args = parser.parse_args()
    samples = bench_samples(open(args.log).read())
    if not samples:
        print("no cycle lines in the log")
        return 1
    if args.fit:
        solution = fit(samples)
        print("WEIGHTS", np.round(solution[:ACCT_LEN], 3).tolist(), "START", round(solution[-2], 2),
              "STOP", round(solution[-1], 2))
        return 0
    errors = []
    for acct, stop, cyc, name in samples:
        model = decode_cycles(acct, early=stop)
        errors.append((model - cyc) / cyc)
        print(f"{name}: bench {cyc}, account {model:.0f}, {100 * errors[-1]:+.1f}%")
    errors = np.abs(errors)
    print(f"{len(samples)} decodes, mean error {100 * errors.mean():.1f}%, largest {100 * errors.max():.1f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
