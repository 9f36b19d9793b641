"""Constant tables, taken from py3gpp at run time."""
import functools

import numpy as np
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrRateMatchPolar import subblock_interleaving

K_IL_MAX = 164
CRC_LEN = 24

# Reliability sequence Q, least reliable first
RELIABILITY = np.asarray(frozen_pos_table, dtype=np.int64)

# Input interleaver pattern for K_IL_MAX
INTERLEAVER_MAX = np.asarray(polar_precode_interleave(K_IL_MAX), dtype=np.int64)

# Sub-block interleaver pattern P(i), i = 0..31
SUBBLOCK_PATTERN = np.asarray(subblock_interleaving(np.arange(32)), dtype=np.int64)


def crc24c_poly_low():
    # x^24 mod g(x), read back from py3gpp's CRC of the one-bit message "1"
    bits = nrCRCEncode(np.array([1]), "24C")[1:, 0]
    value = 0
    for bit in bits:
        value = (value << 1) | int(bit)
    return value


CRC_POLY_LOW = crc24c_poly_low()
CRC_MASK = (1 << CRC_LEN) - 1


@functools.lru_cache(maxsize=None)
def crc_columns(count=K_IL_MAX + CRC_LEN):
    """col[d] = x^d mod g(x) for d = 0..count-1, as 24-bit integers."""
    columns = []
    value = 1
    for _ in range(count):
        columns.append(value)
        carry = (value >> (CRC_LEN - 1)) & 1
        value = (value << 1) & CRC_MASK
        if carry:
            value ^= CRC_POLY_LOW
    return tuple(columns)


@functools.lru_cache(maxsize=None)
def interleaver(k):
    """Pi_K: entries of the 164-entry pattern at or above 164 - K, shifted down."""
    cut = K_IL_MAX - k
    return tuple(int(p) - cut for p in INTERLEAVER_MAX if p >= cut)


@functools.lru_cache(maxsize=None)
def subblock_map(n):
    """J(m) for m = 0..N-1."""
    m = np.arange(n)
    return SUBBLOCK_PATTERN[(32 * m) // n] * (n // 32) + (m % (n // 32))


def crc_order_violations(k):
    """CRC bits of Pi_K that come before a payload bit feeding their syndrome bit."""
    a = k - CRC_LEN
    cols = crc_columns()
    position = {p: step for step, p in enumerate(interleaver(k))}
    bad = []
    for j in range(CRC_LEN):
        d = CRC_LEN - 1 - j
        for p in range(a):
            if (cols[k - 1 - p] >> d) & 1 and position[p] > position[a + j]:
                bad.append((j, p))
    return bad
