import sys
from dataclasses import dataclass
from functools import lru_cache
from pathlib import Path
from typing import Callable

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "vectors"))
import ht_code as hc

LIST = 8
PARITY_BITS = 8
LLR_MAX = 127


class Tables:
    def __init__(self, code):
        self.code = code
        self.frozen = hc.frozen_mask(code)
        self.role = np.array(hc.interleaver(code.k))
        self.crc_init = hc.crc_init(code.a)

        # crc rows from py3gpp's CRC by linearity, row of a_j at index j
        self.crc_row = np.zeros(code.a, dtype=np.int64)
        for j in range(code.a):
            unit = np.zeros(code.a, dtype=int)
            unit[j] = 1
            parity = hc.crc_attach(unit, 0)[code.a :]
            self.crc_row[j] = hc.bits_to_int(parity) ^ self.crc_init


@lru_cache(maxsize=None)
def tables(a, level):
    return Tables(hc.code_params(a, level))


def recover(llr_e, code):
    return np.stack([hc.rate_recover(row, code) for row in np.atleast_2d(llr_e)])


# f written as a min-sum term and two corrections, so large LLRs never reach atanh(1)
def f_exact(a, b):
    hard = np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))
    return hard + np.log1p(np.exp(-np.abs(a + b))) - np.log1p(np.exp(-np.abs(a - b)))


def f_minsum(a, b):
    return np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))


def g(a, b, s):
    return b + np.where(s, -a, a)


def penalty(u, llr):
    return np.logaddexp(0.0, np.where(u, llr, -llr))


def penalty_hard(u, llr):
    return np.maximum(np.where(u, llr, -llr), 0.0)


# saturation of the bit-exact decoder, for cross-checks on integer LLRs only
def g_saturated(a, b, s):
    return np.clip(g(a, b, s), -LLR_MAX, LLR_MAX)


@dataclass(frozen=True)
class Rules:
    f: Callable
    g: Callable
    penalty: Callable


EXACT = Rules(f_exact, g, penalty)
MINSUM = Rules(f_minsum, g, penalty_hard)
FIXED = Rules(f_minsum, g_saturated, penalty_hard)


def decode(llr_d, tab, rnti, list_size=LIST, rules=EXACT, distributed=True, margin=None):
    """Decode a batch of frames (B, N) and return found, RNTI index and payload bits.

    rnti holds the job's RNTIs of every frame (B, R), -1 where unused. With distributed the CRC
    is checked bit by bit as in the bit-exact decoder: a failed path keeps its lane and metric
    with an empty mask, and a frame aborts once every path has failed. Without it only the
    final list is checked. With a margin, the best passing path is reported only when its metric
    is within the margin of the list's best, as in the bit-exact decoder.
    """
    code = tab.code
    n_log, a = code.n_log, code.a
    llr_d = np.asarray(llr_d, dtype=float)
    rnti = np.atleast_2d(np.asarray(rnti, dtype=np.int64))
    frames = llr_d.shape[0]
    lanes = list_size
    rows = np.arange(frames)[:, None]

    root = llr_d[:, None, :]
    alpha = [np.zeros((frames, lanes, 1 << s)) for s in range(n_log)]
    beta = [np.zeros((frames, lanes, 1 << s), dtype=bool) for s in range(n_log)]
    pm = np.full((frames, lanes), np.inf)
    pm[:, 0] = 0.0
    payload = np.zeros((frames, lanes, a), dtype=bool)
    syndrome = np.full((frames, lanes), tab.crc_init, dtype=np.int64)
    rnti_alive = np.broadcast_to((rnti >= 0)[:, None, :], (frames, lanes, rnti.shape[1])).copy()
    crc_ok = np.ones((frames, lanes), dtype=bool)
    aborted = np.zeros(frames, dtype=bool)

    info = 0
    for leaf in range(code.n):
        top = n_log if leaf == 0 else (leaf & -leaf).bit_length()

        # llrs down to the leaf
        for s in range(top - 1, -1, -1):
            half = 1 << s
            parent = root if s + 1 == n_log else alpha[s + 1]
            upper, lower = parent[..., :half], parent[..., half:]
            if s == top - 1 and leaf > 0:
                alpha[s][...] = rules.g(upper, lower, beta[s])
            else:
                alpha[s][...] = rules.f(upper, lower)
        llr = alpha[0][..., 0]

        if tab.frozen[leaf]:
            u = np.zeros((frames, lanes), dtype=bool)
            pm = pm + rules.penalty(u, llr)
        else:
            # fork, ties to the lower child index
            child = [pm + rules.penalty(False, llr), pm + rules.penalty(True, llr)]
            child = np.stack(child, axis=2).reshape(frames, 2 * lanes)
            order = np.argsort(child, axis=1, kind="stable")[:, :lanes]
            pm = np.take_along_axis(child, order, axis=1)
            origin = order >> 1
            u = (order & 1).astype(bool)

            # copy only the stages that a later leaf reads before it writes them
            next_top = (leaf + 1 & -(leaf + 1)).bit_length()
            for s in range(n_log):
                if s >= next_top:
                    alpha[s] = alpha[s][rows, origin]
                if leaf >> s & 1:
                    beta[s] = beta[s][rows, origin]
            payload = payload[rows, origin]
            syndrome = syndrome[rows, origin]
            rnti_alive = rnti_alive[rows, origin]
            crc_ok = crc_ok[rows, origin]

            # distributed crc
            j = int(tab.role[info])
            if j < a:
                payload[..., j] = u
                syndrome = np.where(u, syndrome ^ tab.crc_row[j], syndrome)
            else:
                parity = ((syndrome >> (hc.CRC_LEN - 1 - (j - a))) & 1).astype(bool)
                if j < a + PARITY_BITS:
                    crc_ok &= u == parity
                else:
                    shift = hc.RNTI_BITS - 1 - (j - a - PARITY_BITS)
                    rnti_bit = ((rnti >> shift) & 1).astype(bool)[:, None, :]
                    rnti_alive &= (u == parity)[..., None] ^ rnti_bit
                    crc_ok &= rnti_alive.any(axis=2)

            # empty lanes hold an infinite metric and never count as passing
            if distributed:
                aborted |= ~(crc_ok & np.isfinite(pm)).any(axis=1)
            info += 1

        # partial sums
        cur = u[..., None]
        node = leaf
        for s in range(n_log):
            if node % 2 == 0:
                beta[s][...] = cur
                break
            cur = np.concatenate([beta[s] ^ cur, cur], axis=2)
            node >>= 1

    # most likely path with a full crc match
    passed = crc_ok & np.isfinite(pm) & ~aborted[:, None]
    best = np.argmin(np.where(passed, pm, np.inf), axis=1)
    found = passed[np.arange(frames), best]
    if margin is not None:
        found &= pm[np.arange(frames), best] - pm.min(axis=1) <= margin
    rnti_idx = np.argmax(rnti_alive[np.arange(frames), best], axis=1)
    return found, rnti_idx, payload[np.arange(frames), best]
