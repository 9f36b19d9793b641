"""Transmitted candidates built on py3gpp: CRC, interleaving, polar code, rate matching, QPSK."""
import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

from .code import MODE_PUNCTURE, MODE_REPEAT, MODE_SHORTEN, build_code
from .decoder import polar_transform
from .tables import CRC_LEN, interleaver, subblock_map

# Demodulator output: a noiseless QPSK component lands at +-LLR_AMPLITUDE
LLR_AMPLITUDE = 8
LLR_CLIP = 31
# Noise of the figures runs in soft-bit units. At 10 units the engine's LLR limit clipped K = 36 with AL16.
FIGURES_NOISE = 6

# PBCH code of TS 38.212 section 7.1
PBCH_A = 32
PBCH_K = PBCH_A + CRC_LEN
PBCH_E = 864


def crc_attach(payload, rnti):
    """c = payload followed by CRC24C over 24 ones and the payload, RNTI on the last 16 bits."""
    payload = np.asarray(payload, dtype=np.int64)
    block = np.concatenate([np.ones(CRC_LEN, dtype=np.int64), payload])
    coded = nrCRCEncode(block, "24C", int(rnti))[:, 0]
    plain = nrCRCEncode(block, "24C", 0)[:, 0]
    crc, crc_plain = coded[-CRC_LEN:], plain[-CRC_LEN:]
    mask_bits = [(int(rnti) >> (15 - i)) & 1 for i in range(16)]
    assert np.array_equal(crc[:8], crc_plain[:8])
    assert np.array_equal(crc[8:] ^ crc_plain[8:], mask_bits)
    return np.concatenate([payload, crc]).astype(np.int64)


def pbch_crc_attach(payload):
    """c = payload followed by CRC24C over the payload alone (no leading ones, no RNTI)."""
    payload = np.asarray(payload, dtype=np.int64)
    assert len(payload) == PBCH_A
    return np.asarray(nrCRCEncode(payload, "24C")[:, 0], dtype=np.int64)


def polar_encode(c, code):
    """Input interleaving and polar encoding with the specification's frozen set."""
    k, n = code.k, code.n
    if code.mode == MODE_REPEAT and code.n_log == 9:
        # py3gpp builds its frozen set for N = 512 without pre-freezing, which matches repetition
        return np.asarray(nrPolarEncode(np.asarray(c), code.e, nmax=9, iil=True), dtype=np.int64)
    u = np.zeros(n, dtype=np.int64)
    u[code.info_positions] = np.asarray(c)[list(interleaver(k))]
    return polar_transform(u)


def rate_match(x, code):
    n, e = code.n, code.e
    if code.mode == MODE_REPEAT:
        return np.asarray(nrRateMatchPolar(np.asarray(x), code.k, e), dtype=np.int64)
    y = np.asarray(x)[subblock_map(n)]
    if code.mode == MODE_PUNCTURE:
        return y[n - e:].astype(np.int64)
    assert code.mode == MODE_SHORTEN
    return y[:e].astype(np.int64)


def transmit_bits(payload, rnti, k, e, code=None):
    """Rate-matched bits of a DCI, on the specification's code for (K, E) unless another is given."""
    code = code or build_code(k, e)
    c = crc_attach(payload, rnti)
    assert len(c) == k
    return rate_match(polar_encode(c, code), code)


def pbch_transmit_bits(payload):
    """The 864 rate-matched bits of one PBCH occasion, bit 108j + i in packet j."""
    code = build_code(PBCH_K, PBCH_E)
    return rate_match(polar_encode(pbch_crc_attach(payload), code), code)


def noise_sigma(esn0_db):
    """Noise standard deviation per real dimension for unit-energy QPSK."""
    n0 = 10.0 ** (-esn0_db / 10.0)
    return np.sqrt(n0 / 2.0)


def qpsk_channel(bits, esn0_db, rng):
    """QPSK over AWGN, returns the received real components (one per bit)."""
    amp = 1.0 / np.sqrt(2.0)
    tx = amp * (1.0 - 2.0 * np.asarray(bits, dtype=np.float64))
    if esn0_db is None:
        return tx
    return tx + noise_sigma(esn0_db) * rng.standard_normal(tx.shape)


def noise_only(length, esn0_db, rng):
    return noise_sigma(esn0_db) * rng.standard_normal(length)


def exact_llr(received, esn0_db):
    """Floating-point LLR, positive favours 0."""
    n0 = 10.0 ** (-esn0_db / 10.0)
    return 2.0 * np.sqrt(2.0) * np.asarray(received) / n0


def quantize(received, amplitude=LLR_AMPLITUDE):
    """6-bit soft bits: round(clip(amplitude x sqrt(2) x y, -31, 31))."""
    scaled = np.clip(np.asarray(received) * np.sqrt(2.0) * amplitude, -LLR_CLIP, LLR_CLIP)
    return np.rint(scaled).astype(np.int64)


def figures_amplitude(esn0_db):
    """Soft-bit amplitude of the accuracy, false-alarm and early-termination runs. The demodulator's
    gain control holds the noise at a standard deviation of FIGURES_NOISE soft-bit units, so that
    low Es/N0 points are not clipped as they are at the fixed amplitude."""
    return FIGURES_NOISE * 10.0 ** (esn0_db / 20.0)


def random_payload(a, rng):
    return rng.integers(0, 2, a).astype(np.int64)
