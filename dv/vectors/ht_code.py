from dataclasses import dataclass
from functools import lru_cache

import numpy as np
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrRateMatchPolar import subblock_interleaving

CCE_LLRS = 108
LEVELS = (1, 2, 4, 8, 16)
A_MIN = 12
A_MAX = 96
CRC_LEN = 24
RNTI_BITS = 16
N_LOG_MIN = 5
N_LOG_MAX = 9
NMAX = 1 << N_LOG_MAX

REPEAT = 0
PUNCTURE = 1
SHORTEN = 2
MODE_NAMES = ("repetition", "puncturing", "shortening")


@dataclass(frozen=True)
class Code:
    a: int
    k: int
    e: int
    n_log: int
    mode: int

    @property
    def n(self):
        return 1 << self.n_log


def ceil_log2(x):
    return (x - 1).bit_length()


# mother code size of TS 38.212 clause 5.3.1
def mother_n_log(k, e, n_log_min=N_LOG_MIN, n_log_max=N_LOG_MAX):
    c = ceil_log2(e)
    if 8 * e <= 9 * (1 << (c - 1)) and 16 * k < 9 * e:
        n1 = c - 1
    else:
        n1 = c
    n2 = ceil_log2(8 * k)
    return max(min(n1, n2, n_log_max), n_log_min)


# rate-matching mode of TS 38.212 clause 5.4.1.2
def rm_mode(k, e, n):
    if e >= n:
        return REPEAT
    if 16 * k <= 7 * e:
        return PUNCTURE
    return SHORTEN


def code_for(a, e, n_log_max=N_LOG_MAX):
    k = a + CRC_LEN
    n_log = mother_n_log(k, e, n_log_max=n_log_max)
    return Code(a, k, e, n_log, rm_mode(k, e, 1 << n_log))


def code_valid(a, level):
    return level in LEVELS and A_MIN <= a <= A_MAX and a + CRC_LEN <= CCE_LLRS * level


def code_params(a, level, n_log_max=N_LOG_MAX):
    if not code_valid(a, level):
        raise ValueError(f"no code for A = {a} at level {level}")
    return code_for(a, CCE_LLRS * level, n_log_max)


# positions below n in increasing reliability
@lru_cache(maxsize=None)
def reliability(n):
    order, _ = generate_5g_ranking(0, n, sort=False)
    return tuple(int(q) for q in order)


# y_m = d_J(m)
@lru_cache(maxsize=None)
def subblock_pattern(n):
    return tuple(int(j) for j in subblock_interleaving(np.arange(n)))


# c'_k = c_Pi(k)
@lru_cache(maxsize=None)
def interleaver(k):
    return tuple(int(p) for p in polar_precode_interleave(k))


# pre-frozen set of TS 38.212 clause 5.3.1.2
def prefrozen(code):
    n, e = code.n, code.e
    pattern = subblock_pattern(n)
    if code.mode == PUNCTURE:
        if 4 * e >= 3 * n:
            low = -((2 * e - 3 * n) // 4)
        else:
            low = -((4 * e - 9 * n) // 16)
        return frozenset(pattern[: n - e]) | frozenset(range(low))
    if code.mode == SHORTEN:
        return frozenset(pattern[e:])
    return frozenset()


@lru_cache(maxsize=None)
def info_positions(code):
    blocked = prefrozen(code)
    free = [q for q in reliability(code.n) if q not in blocked]
    if len(free) < code.k:
        raise ValueError(f"{code} leaves {len(free)} positions for K = {code.k}")
    return tuple(sorted(free[len(free) - code.k :]))


def frozen_mask(code):
    mask = np.ones(code.n, dtype=bool)
    mask[list(info_positions(code))] = False
    return mask


def bits_to_int(bits):
    value = 0
    for b in bits:
        value = (value << 1) | int(b)
    return value


def int_to_bits(value, width):
    return np.array([(value >> (width - 1 - i)) & 1 for i in range(width)], dtype=int)


def payload_to_int(a_bits):
    return sum(int(b) << i for i, b in enumerate(a_bits))


def int_to_payload(value, a):
    if value >> a:
        raise ValueError(f"payload {value:x} is wider than {a} bits")
    return np.array([(value >> i) & 1 for i in range(a)], dtype=int)


# CRC24C over 24 ones and the payload, RNTI masked onto the last 16 parity bits
def crc_attach(a_bits, rnti):
    if not 0 <= rnti < (1 << RNTI_BITS):
        raise ValueError(f"RNTI {rnti:x} out of range")
    block = np.concatenate([np.ones(CRC_LEN, dtype=int), np.asarray(a_bits, dtype=int)])
    return nrCRCEncode(block, "24C", mask=rnti)[CRC_LEN:, 0].astype(int)


# remainder of 24 ones followed by A zeros, p_0 at bit 23
def crc_init(a):
    return bits_to_int(crc_attach(np.zeros(a, dtype=int), 0)[a:])


def polar_transform(u):
    d = np.array(u, dtype=int) & 1
    n = d.shape[0]
    step = 1
    while step < n:
        for start in range(0, n, 2 * step):
            d[start : start + step] ^= d[start + step : start + 2 * step]
        step *= 2
    return d


def place(c_bits, code):
    u = np.zeros(code.n, dtype=int)
    u[list(info_positions(code))] = np.asarray(c_bits, dtype=int)[list(interleaver(code.k))]
    return u


def select_index(code):
    n, e = code.n, code.e
    if code.mode == REPEAT:
        return np.arange(e) % n
    if code.mode == PUNCTURE:
        return np.arange(e) + n - e
    return np.arange(e)


def rate_match(d, code):
    return subblock_interleaving(np.asarray(d, dtype=int))[select_index(code)]


def encode_code(a_bits, rnti, code):
    c = crc_attach(a_bits, rnti)
    return rate_match(polar_transform(place(c, code)), code)


def encode(a, rnti, level):
    a_bits = np.asarray(a, dtype=int)
    return encode_code(a_bits, rnti, code_params(len(a_bits), level))


# float rate recovery to the decoder's d order, positive LLR for bit 0
def rate_recover(llr_e, code, known=1.0e6):
    y = np.zeros(code.n)
    if code.mode == SHORTEN:
        y[code.e :] = known
    np.add.at(y, select_index(code), np.asarray(llr_e, dtype=float))
    d = np.zeros(code.n)
    d[list(subblock_pattern(code.n))] = y
    return d
