"""Floating-point CA-SCL decoder (L = 8, min-sum), the accuracy reference."""
import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

from .code import MODE_PUNCTURE, MODE_REPEAT
from .tables import CRC_LEN, interleaver, subblock_map

LIST = 8
SHORTENED = 1.0e6


def recover(code, llr):
    """Float rate recovery of E channel LLRs into N codeword-order LLRs."""
    n, e = code.n, code.e
    llr = np.asarray(llr, dtype=np.float64)
    if code.mode == MODE_REPEAT:
        return nrRateRecoverPolar(llr, code.k, n, discardRepetition=False)
    if code.mode == MODE_PUNCTURE:
        y = np.concatenate([np.zeros(n - e), llr])
    else:
        y = np.concatenate([llr, np.full(n - e, SHORTENED)])
    out = np.empty(n)
    out[subblock_map(n)] = y
    return out


class _ListDecoder:
    def __init__(self, code, llr):
        self.frozen = ~np.array(code.info_mask)
        self.n_log = code.n_log
        self.alive = 1
        self.pm = np.zeros(LIST)
        self.u = np.zeros((LIST, code.n), dtype=np.int8)
        self.llr = {code.n_log: np.tile(llr, (LIST, 1))}
        self.left = {}

    def _select(self, pm0, pm1):
        cand = np.concatenate([pm0[: self.alive], pm1[: self.alive]])
        keep = np.argsort(cand, kind="stable")[:LIST]
        parents = keep % self.alive
        bits = keep // self.alive
        count = len(keep)
        for s in self.llr:
            self.llr[s][:count] = self.llr[s][parents]
        for s in self.left:
            self.left[s][:count] = self.left[s][parents]
        self.u[:count] = self.u[parents]
        self.pm[:count] = cand[keep]
        self.alive = count
        return bits

    def node(self, s, start):
        llr = self.llr[s]
        if s == 0:
            x = llr[: self.alive, 0]
            if self.frozen[start]:
                self.pm[: self.alive] += np.where(x < 0, -x, 0)
                bits = np.zeros(self.alive, dtype=np.int8)
            else:
                bits = self._select(self.pm[: self.alive] + np.where(x < 0, -x, 0),
                                    self.pm[: self.alive] + np.where(x > 0, x, 0)).astype(np.int8)
            self.u[: self.alive, start] = bits
            out = np.zeros((LIST, 1), dtype=np.int8)
            out[: self.alive, 0] = bits
            return out
        half = 1 << (s - 1)
        a, b = llr[:, :half], llr[:, half:]
        self.llr[s - 1] = np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))
        self.left[s] = self.node(s - 1, start)
        llr = self.llr[s]
        a, b = llr[:, :half], llr[:, half:]
        self.llr[s - 1] = b + (1 - 2 * self.left[s].astype(np.float64)) * a
        right = self.node(s - 1, start + half)
        return np.concatenate([self.left[s] ^ right, right], axis=1)

    def run(self):
        self.node(self.n_log, 0)
        order = np.argsort(self.pm[: self.alive], kind="stable")
        return [self.u[p] for p in order]


def crc_ok(c, a_len, rnti):
    """DCI check for an RNTI, or the PBCH check (no leading ones, no mask) when rnti is None."""
    if rnti is None:
        crc = nrCRCEncode(np.asarray(c[:a_len]), "24C")[-CRC_LEN:, 0]
        return np.array_equal(crc, c[a_len:])
    block = np.concatenate([np.ones(CRC_LEN, dtype=np.int64), c[:a_len]])
    crc = nrCRCEncode(block, "24C", int(rnti))[-CRC_LEN:, 0]
    return np.array_equal(crc, c[a_len:])


def decode(code, llr_e, rnti):
    """Returns the payload bits of the best CRC-passing path, or None. rnti None means PBCH."""
    llr = recover(code, llr_e)
    paths = _ListDecoder(code, llr).run()
    info = np.flatnonzero(code.info_mask)
    pi = np.array(interleaver(code.k))
    a_len = code.k - CRC_LEN
    for u in paths:
        c = np.zeros(code.k, dtype=np.int64)
        c[pi] = u[info]
        if crc_ok(c, a_len, rnti):
            return c[:a_len]
    return None
