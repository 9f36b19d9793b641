"""Code construction and rate recovery."""
import functools
from dataclasses import dataclass

import numpy as np

from .tables import RELIABILITY, subblock_map

N_MAX_LOG = 9
N_MIN_LOG = 5
LLR_MAX = 127

MODE_REPEAT = 0
MODE_PUNCTURE = 1
MODE_SHORTEN = 2
MODE_NAMES = {MODE_REPEAT: "repeat", MODE_PUNCTURE: "puncture", MODE_SHORTEN: "shorten"}


def ceil_log2(value):
    return (value - 1).bit_length()


def ceil_div(num, den):
    return -((-num) // den)


@dataclass(frozen=True)
class Code:
    k: int
    e: int
    n_log: int
    mode: int
    info_mask: tuple

    @property
    def n(self):
        return 1 << self.n_log

    @property
    def info_positions(self):
        return [i for i, bit in enumerate(self.info_mask) if bit]

    def mask_int(self):
        return sum(1 << i for i, bit in enumerate(self.info_mask) if bit)


def mother_log(k, e):
    log_e = ceil_log2(e)
    if 8 * e <= 9 * (1 << (log_e - 1)) and 16 * k < 9 * e:
        n1 = log_e - 1
    else:
        n1 = log_e
    n2 = ceil_log2(8 * k)
    return max(min(n1, n2, N_MAX_LOG), N_MIN_LOG)


def set_n_max_log(n_log):
    """Mother-code limit of the build being modelled (9 unless the build sets HND_NMAX)."""
    global N_MAX_LOG
    N_MAX_LOG = n_log
    build_code.cache_clear()


def rm_mode(k, e, n):
    if e >= n:
        return MODE_REPEAT
    if 16 * k <= 7 * e:
        return MODE_PUNCTURE
    return MODE_SHORTEN


def prefrozen(n, e, mode):
    frozen = np.zeros(n, dtype=bool)
    jmap = subblock_map(n)
    if mode == MODE_PUNCTURE:
        frozen[jmap[: n - e]] = True
        if 4 * e >= 3 * n:
            low = ceil_div(3 * n - 2 * e, 4)
        else:
            low = ceil_div(9 * n - 4 * e, 16)
        frozen[: max(low, 0)] = True
    elif mode == MODE_SHORTEN:
        frozen[jmap[e:]] = True
    return frozen


@functools.lru_cache(maxsize=None)
def build_code(k, e):
    n_log = mother_log(k, e)
    n = 1 << n_log
    mode = rm_mode(k, e, n)
    frozen = prefrozen(n, e, mode)
    info = np.zeros(n, dtype=bool)
    taken = 0
    for q in RELIABILITY[::-1]:
        if taken == k:
            break
        if q >= n or frozen[q]:
            continue
        info[q] = True
        taken += 1
    if taken != k:
        raise ValueError(f"no code for K={k} E={e}")
    return Code(k, e, n_log, mode, tuple(bool(b) for b in info))


def llr_in(value):
    """6-bit stream code to the engine's integer, -32 read as -31."""
    value = int(value)
    if value >= 32:
        value -= 64
    return max(value, -31)


def sat(value):
    return max(-LLR_MAX, min(LLR_MAX, value))


def rate_recover(code, e_llrs):
    """Received sequence e[0..E-1] (integers -32..31) to channel LLRs ch in codeword order."""
    n, e = code.n, code.e
    seq = [llr_in(v) for v in e_llrs]
    assert len(seq) == e
    if code.mode == MODE_REPEAT:
        y = [0] * n
        for k in range(e):
            y[k % n] = sat(y[k % n] + seq[k])
    elif code.mode == MODE_PUNCTURE:
        y = [0] * (n - e) + seq
    else:
        y = seq + [LLR_MAX] * (n - e)
    ch = np.zeros(n, dtype=np.int64)
    ch[subblock_map(n)] = y
    return ch
