import argparse
import json
import math
import re
import subprocess
import sys
import time
from dataclasses import dataclass
from multiprocessing import Pool
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv" / "vectors"))
import float_scl as fs
import ht_code as hc

LLR_LOW = -32
LLR_HIGH = 31
LLR_CHAR_ZERO = 80
TARGET_BLER = 0.01
TARGET_GAP_DB = 0.2
TARGET_DEPTH = 0.4
STEP_DB = 0.25
FLOAT_BATCH = 200
NOISE_LSBS = 6.0
SEED = 20
CHECK_FRAMES = 200
NEIGHBOUR_SHARE = 4
NOISELESS_PAYLOADS = 8
NOISE_PAYLOADS = (40, 60)
NOISE_RNTI_COUNTS = (1, 4)
OPERATING_PAYLOADS = (39, 57)
OPERATING_DROPS_DB = (0.0, 1.0, 3.0)
OPERATING_CHUNK = 250
OFFSET_MAX = 0xFFFF
PASS_FIELDS = ("found", "crc_abort", "line_abort", "in_line", "rnti_idx", "metric", "depth",
               "payload")


# Scale sets the noise standard deviation to about six LSBs at the design point. Finer
# steps lose to the 8-bit saturation of g after repetition combining, coarser ones to rounding.
@dataclass(frozen=True)
class Point:
    name: str
    a: int
    level: int
    design_db: float

    @property
    def sigma(self):
        return sigma_of(self.design_db)

    @property
    def scale(self):
        return round(4 * NOISE_LSBS / self.sigma) / 4


POINTS = (
    Point("A40_AL4", 40, 4, -4.25),
    Point("A60_AL8", 60, 8, -6.0),
)

# Noise-only candidates of every level take the LLR scale of a design point near 1% BLER for
# A = 40 at that level (level 8 keeps the scale of its operating point).
LEVEL_DESIGN_DB = {1: 3.0, 2: -1.0, 4: -4.25, 8: -6.0, 16: -10.25}

# Float decoders see the unquantized LLRs of the same frames. Exact f is the accuracy bound.
# Min-sum with the |LLR| penalty is the algorithm of the design without its fixed point, so it
# splits the gap into approximation and quantization.
FLOATS = {
    "float_exact": dict(rules=fs.EXACT, distributed=True),
    "float_exact_end": dict(rules=fs.EXACT, distributed=False),
    "float_minsum": dict(rules=fs.MINSUM, distributed=True),
}
REFERENCE = "float_exact"
NO_LINES = "FFFF0000" * 10

# Line words of the interface specification (Metric line words): the defaults, and the words in
# force below each level's Es/N0 threshold, list size 2 then 8, levels 1 to 16.
DEFAULT_WORDS = ((0x026E0903, 0x02DC0043, 0x083E0F57, 0x1DC50028, 0x1FA80046),
                 (0x01F40007, 0x026E0042, 0x1AC70021, 0x1EBC0025, 0x20CB0044))
LOW_SNR_WORDS = ((0x00CA024B, 0x031C035B, 0x0C82275B, 0x1DB3754C, 0x23AF855A),
                 (0x01DF0025, 0x04A40045, 0x19F90039, 0x2631003B, 0x41C6003B))
THRESHOLDS_DB = (5.0, 2.0, -2.0, -4.0, -8.0)

# noise and DCIs at the SNR of the 36-candidate job, under the default words
JOB_SIGMA = 0.5
JOB_SCALE = 8.0
JOB_PAYLOADS = (39, 57)

# the default build runs the adaptive list, the build without it list 8 alone
ADAPTIVE = "adaptive"
LIST8 = "list8"
MODES = (ADAPTIVE, LIST8)
MODE_TEXT = {ADAPTIVE: "adaptive list (default build)",
             LIST8: "list 8 alone (build without adaptive list)"}
MISSING = "_not_found"
NEIGHBOUR = "_neighbour"


def sigma_of(es_n0_db):
    return 10.0 ** (-es_n0_db / 20.0)


# the ten words in force at an Es/N0, None for the defaults everywhere
def words_at(es_n0_db=None):
    text = ""
    for size in range(2):
        for g in range(len(THRESHOLDS_DB)):
            low = es_n0_db is not None and es_n0_db < THRESHOLDS_DB[g]
            text += f"{(LOW_SNR_WORDS if low else DEFAULT_WORDS)[size][g]:08X}"
    return text


class Encoder:
    def __init__(self, a, level):
        self.code = hc.code_params(a, level)
        a_bits = np.zeros(a, dtype=int)

        # the DCI code is affine in payload and RNTI, so one column a bit
        self.base = hc.encode_code(a_bits, 0, self.code)
        columns = []
        for j in range(a):
            unit = a_bits.copy()
            unit[j] = 1
            columns.append(hc.encode_code(unit, 0, self.code) ^ self.base)
        for b in range(hc.RNTI_BITS):
            columns.append(hc.encode_code(a_bits, 1 << b, self.code) ^ self.base)
        self.matrix = np.array(columns, dtype=np.int32)

    def __call__(self, payload, rnti):
        rnti_bits = (rnti[:, None] >> np.arange(hc.RNTI_BITS)) & 1
        bits = np.concatenate([payload, rnti_bits], axis=1).astype(np.int32)
        return (bits @ self.matrix + self.base) & 1


# QPSK with Gray mapping, e_2i on I and e_2i+1 on Q, unit symbol energy.
# y is returned per real dimension with amplitude 1, as the channel plant uses it.
def qpsk_awgn(e, es_n0_db, rng, transmit=True):
    frames, length = e.shape
    n0 = 10.0 ** (-es_n0_db / 10.0)
    symbols = np.zeros((frames, length // 2), dtype=complex)
    if transmit:
        symbols = ((1 - 2 * e[:, 0::2]) + 1j * (1 - 2 * e[:, 1::2])) / math.sqrt(2)
    noise = math.sqrt(n0 / 2) * (
        rng.standard_normal(symbols.shape) + 1j * rng.standard_normal(symbols.shape)
    )
    received = symbols + noise
    y = np.empty((frames, length))
    y[:, 0::2] = math.sqrt(2) * received.real
    y[:, 1::2] = math.sqrt(2) * received.imag
    return y


# python's round is half to even, as in the channel plant
def quantize(y, scale):
    return np.clip(np.round(scale * y), LLR_LOW, LLR_HIGH).astype(int)


def write_candidates(path, a, level, q, rnti):
    with open(path, "w") as out:
        for frame in range(q.shape[0]):
            text = (q[frame] + LLR_CHAR_ZERO).astype(np.uint8).tobytes().decode("ascii")
            words = [f"{r:04x}" if r >= 0 else "0" for r in rnti[frame]]
            words += ["0"] * (4 - len(words))
            out.write(f"{frame} {a} {level} {len(rnti[frame])} {' '.join(words)} {text}\n")


def run_bitexact(binary, work, a, level, q, rnti, lines=None, nodes=True):
    cand_path = work.parent / f"{work.name}.in"
    result_path = work.parent / f"{work.name}.out"
    write_candidates(cand_path, a, level, q, rnti)
    command = [str(binary), f"+IN={cand_path}", f"+OUT={result_path}"]
    if lines:
        command.append(f"+LINES={lines}")
    if not nodes:
        command.append("+NODES=0")
    run = subprocess.run(command, capture_output=True, text=True)
    passed = re.search(r"TEST bler PASS: \d+ frames, DETECT_MARGIN (\d+)", run.stdout)
    defaults = re.search(r"LINE_DEFAULTS((?: [0-9a-fA-F]{8}){10})", run.stdout)
    if run.returncode != 0 or not passed or not defaults:
        raise RuntimeError(f"{binary} failed on {cand_path}:\n{run.stdout}{run.stderr}")
    rows = [line.split() for line in result_path.read_text().splitlines()]
    if len(rows) != q.shape[0] or any(len(r) != 1 + 2 * len(PASS_FIELDS) for r in rows):
        raise RuntimeError(f"{result_path} does not hold one full result for each of "
                           f"{q.shape[0]} frames")
    cand_path.unlink()
    result_path.unlink()
    passes = []
    for size in range(2):
        fields = {}
        for index, name in enumerate(PASS_FIELDS):
            column = [r[1 + size * len(PASS_FIELDS) + index] for r in rows]
            if name == "payload":
                fields[name] = [int(x, 16) for x in column]
            else:
                fields[name] = np.array([int(x) for x in column])
        for name in ("found", "crc_abort", "line_abort", "in_line"):
            fields[name] = fields[name].astype(bool)
        passes.append(fields)
    result = outcomes(*passes)
    result["margin"] = int(passed.group(1))
    result["package_defaults"] = "".join(defaults.group(1).split()).upper()
    return result


# The adaptive list follows the decoding rules: a list-2 pass that is found or crosses its line
# is final, any other is decoded again at list size 8 while its end lies on or below the line.
# The list-8 pass is the same with or without the list-2 pass before it, so one run serves both.
def outcomes(list2, list8):
    rerun = ~list2["found"] & ~list2["line_abort"] & list2["in_line"]
    aborted2 = list2["crc_abort"] | list2["line_abort"]
    aborted8 = list8["crc_abort"] | list8["line_abort"]
    adaptive = {
        "found": np.where(rerun, list8["found"], list2["found"]),
        "rnti_idx": np.where(rerun, list8["rnti_idx"], list2["rnti_idx"]),
        "payload": [p8 if r else p2 for r, p2, p8 in zip(rerun, list2["payload"],
                                                         list8["payload"])],
        "rerun": rerun,
        "aborts": aborted2.astype(int) + (rerun & aborted8),
        "abort_depth": np.where(aborted2, list2["depth"], 0)
        + np.where(rerun & aborted8, list8["depth"], 0),
        "metric": np.where(rerun, list8["metric"], list2["metric"]),
    }
    alone = {
        "found": list8["found"],
        "rnti_idx": list8["rnti_idx"],
        "payload": list8["payload"],
        "rerun": np.zeros_like(rerun),
        "aborts": aborted8.astype(int),
        "abort_depth": np.where(aborted8, list8["depth"], 0),
        "metric": list8["metric"],
    }
    return {ADAPTIVE: adaptive, LIST8: alone, "passes": (list2, list8)}


def run_float(a, level, y, sigma, rnti, options):
    tab = fs.tables(a, level)
    d = fs.recover(2.0 * y / sigma**2, tab.code)
    found, rnti_idx, payload = [], [], []
    for start in range(0, d.shape[0], FLOAT_BATCH):
        part = slice(start, start + FLOAT_BATCH)
        f, r, p = fs.decode(d[part], tab, rnti[part], **options)
        found.append(f)
        rnti_idx.append(r)
        payload.append(p)
    return np.concatenate(found), np.concatenate(rnti_idx), np.concatenate(payload)


def neighbour(rnti, rng):
    return rnti ^ (1 << rng.integers(0, hc.RNTI_BITS, rnti.shape))


# Signal frames carry the job's RNTI, neighbour frames one of its one-bit neighbours. Both go
# through the bit-exact model in one run and through the float decoders.
def frame_task(task):
    point, es_n0_db, chunk, frames, binary, work, floats, lines = task
    rng = np.random.default_rng([SEED, POINTS.index(point), round(100 * es_n0_db) + 10000, chunk])
    encoder = Encoder(point.a, point.level)
    others = frames // NEIGHBOUR_SHARE
    payload = rng.integers(0, 2, (frames + others, point.a))
    rnti = rng.integers(1, 1 << hc.RNTI_BITS, frames + others)
    sent = rnti.copy()
    sent[frames:] = neighbour(rnti[frames:], rng)
    y = qpsk_awgn(encoder(payload, sent), es_n0_db, rng)
    job_rnti = rnti[:, None]
    signal = slice(0, frames)
    wrong = slice(frames, frames + others)

    counts = {}
    fixed = run_bitexact(binary, Path(work), point.a, point.level, quantize(y, point.scale),
                         job_rnti, lines or words_at(es_n0_db))
    tx = [hc.payload_to_int(row) for row in payload]
    for mode in MODES:
        got = fixed[mode]
        right = got["found"] & (got["rnti_idx"] == 0) & np.array(
            [x == z for x, z in zip(got["payload"], tx)])
        counts[mode] = ~right[signal]
        counts[mode + MISSING] = ~got["found"][signal]
        counts[mode + NEIGHBOUR] = got["found"][wrong]
    for name in floats:
        found, rnti_idx, decided = run_float(point.a, point.level, y, sigma_of(es_n0_db),
                                             job_rnti, FLOATS[name])
        right = found & (rnti_idx == 0) & (decided == payload).all(axis=1)
        counts[name] = ~right[signal]
        counts[name + NEIGHBOUR] = found[wrong]
    return point.name, es_n0_db, frames, others, {k: int(v.sum()) for k, v in counts.items()}


def noise_task(task):
    point, rnti_count, chunk, frames, binary, work, lines = task
    rng = np.random.default_rng([SEED, 99, point.level, point.a, rnti_count, chunk])
    code = hc.code_params(point.a, point.level)
    y = qpsk_awgn(np.zeros((frames, code.e), dtype=int), point.design_db, rng, transmit=False)
    rnti = rng.integers(1, 1 << hc.RNTI_BITS, (frames, rnti_count))
    got = run_bitexact(binary, Path(work), point.a, point.level, quantize(y, point.scale),
                       rnti, lines or words_at(point.design_db))
    part = {"key": (point.level, point.a, rnti_count), "frames": frames, "k": code.k}
    for mode in MODES:
        part[mode] = {
            "found": int(got[mode]["found"].sum()),
            "reruns": int(got[mode]["rerun"].sum()),
            "aborts": int(got[mode]["aborts"].sum()),
            "abort_depth": int(got[mode]["abort_depth"].sum()),
        }
    return part


# Noiseless one-bit neighbours of the job's RNTI, on every RNTI bit, at the LLR amplitude of the
# level's design point and at full scale. Every path of the list pays nothing on a noiseless
# frame except where it leaves the sent codeword, so the metric reported for a neighbour path
# that passes the CRC is its excess over the list's best.
def noiseless_task(task):
    point, amplitude, binary, work, lines = task
    rng = np.random.default_rng([SEED, 13, point.level, point.a, amplitude])
    encoder = Encoder(point.a, point.level)
    frames = NOISELESS_PAYLOADS * hc.RNTI_BITS
    payload = rng.integers(0, 2, (frames, point.a))
    rnti = rng.integers(1, 1 << hc.RNTI_BITS, frames)
    sent = rnti ^ (1 << np.tile(np.arange(hc.RNTI_BITS), NOISELESS_PAYLOADS))
    q = np.clip(amplitude * (1 - 2 * encoder(payload, sent)), LLR_LOW, LLR_HIGH)
    got = run_bitexact(binary, Path(work), point.a, point.level, q, rnti[:, None],
                       lines or words_at())
    excess = []
    for size in got["passes"]:
        passed = ~size["crc_abort"] & ~size["line_abort"]
        excess.append(int(size["metric"][passed].min()) if passed.any() else None)
    return {
        "key": (point.level, point.a, amplitude),
        "frames": frames,
        "found": {mode: int(got[mode]["found"].sum()) for mode in MODES},
        "excess": excess,
    }


# Noise-only candidates and DCIs at the SNR of the 36-candidate job under the default words,
# which hold the abort-depth target there and may lose no DCI.
def job_noise_task(task):
    level, a, rnti_count, chunk, frames, binary, work, lines = task
    rng = np.random.default_rng([SEED, 38, level, a, rnti_count, chunk])
    code = hc.code_params(a, level)
    y = JOB_SIGMA * rng.standard_normal((frames, code.e))
    rnti = rng.integers(1, 1 << hc.RNTI_BITS, (frames, rnti_count))
    got = run_bitexact(binary, Path(work), a, level, quantize(y, JOB_SCALE), rnti,
                       lines or words_at())
    part = {"key": (level, a, rnti_count), "frames": frames, "k": code.k}
    for mode in MODES:
        part[mode] = {field: int(got[mode][name].sum()) for field, name in
                      (("found", "found"), ("reruns", "rerun"), ("aborts", "aborts"),
                       ("abort_depth", "abort_depth"))}
    return part


def job_signal_task(task):
    level, a, chunk, frames, binary, work, lines = task
    q, rnti, tx = operating_frames(level, a, 0.0, chunk, frames, JOB_SIGMA, JOB_SCALE)
    part = {"key": (level, a), "frames": frames}
    runs = [run_bitexact(binary, Path(work), a, level, q, rnti, text)
            for text in (NO_LINES, lines or words_at())]
    for mode in MODES:
        right = [run[mode]["found"] & (run[mode]["rnti_idx"] == 0) & np.array(
            [x == z for x, z in zip(run[mode]["payload"], tx)]) for run in runs]
        part[mode] = {"right": int(right[0].sum()), "lost": int((right[0] & ~right[1]).sum())}
    return part


# Noiseless frames go through every decoder, and noisy ones through the float decoder under
# the integer rules, which must agree with the bit-exact passes frame by frame.
def self_check(binary, out):
    for point in POINTS:
        rng = np.random.default_rng([SEED, 7])
        encoder = Encoder(point.a, point.level)
        payload = rng.integers(0, 2, (CHECK_FRAMES, point.a))
        rnti = rng.integers(1, 1 << hc.RNTI_BITS, (CHECK_FRAMES, 2))
        e = encoder(payload, rnti[:, 1])
        for frame in range(4):
            direct = hc.encode_code(payload[frame], int(rnti[frame, 1]), encoder.code)
            if not np.array_equal(direct, e[frame]):
                sys.exit(f"affine encoder differs from ht_code at {point.name}")
        tx = [hc.payload_to_int(row) for row in payload]

        # noiseless
        y = 1.0 - 2.0 * e
        fixed = run_bitexact(binary, out / f"check_{point.name}", point.a, point.level,
                             quantize(y, point.scale), rnti)
        package = fixed["package_defaults"]
        for mode in MODES:
            got = fixed[mode]
            if not (got["found"].all() and (got["rnti_idx"] == 1).all() and got["payload"] == tx):
                sys.exit(f"bit-exact model, {MODE_TEXT[mode]}, misses noiseless frames at "
                         f"{point.name}")
        for name, options in FLOATS.items():
            found, rnti_idx, decided = run_float(point.a, point.level, y, 0.5, rnti, options)
            if not (found.all() and (rnti_idx == 1).all() and (decided == payload).all()):
                sys.exit(f"{name} misses noiseless frames at {point.name}")

        # noisy, leaf by leaf, lines that never end, integer rules and the same detection
        # margin; ref_recover reads -32 as -31, and repetition here never saturates
        q = quantize(qpsk_awgn(e, point.design_db - 0.5, rng), point.scale)
        d = np.clip(fs.recover(np.maximum(q, -LLR_HIGH), encoder.code), -fs.LLR_MAX, fs.LLR_MAX)
        fixed = run_bitexact(binary, out / f"check_{point.name}", point.a, point.level, q, rnti,
                             NO_LINES, nodes=False)
        for size, list_size in enumerate((2, fs.LIST)):
            got = fixed["passes"][size]
            found, rnti_idx, decided = fs.decode(d, fs.tables(point.a, point.level), rnti,
                                                 list_size, rules=fs.FIXED,
                                                 margin=fixed["margin"])
            decided = [hc.payload_to_int(row) for row in decided]
            same = found == got["found"]
            same &= ~found | (rnti_idx == got["rnti_idx"])
            same &= ~found | np.array([x == z for x, z in zip(decided, got["payload"])])
            if not same.all():
                sys.exit(f"float decoder under integer rules differs from the bit-exact model at "
                         f"{point.name}, L={list_size}, frames {np.flatnonzero(~same)[:8]}")
    return package


# Line words at one operating point, as software writes them for a CORESET of known SNR.
# Signal frames are judged against the same frames under open lines, and each word is also
# lowered on its own to the least offset that still loses no DCI, which gives its headroom.
def line_words(text):
    words = [int(text[8 * w:8 * w + 8], 16) for w in range(2 * len(hc.LEVELS))]
    return [[(words[size * len(hc.LEVELS) + g] >> 16, words[size * len(hc.LEVELS) + g] & 0xFFFF)
             for g in range(len(hc.LEVELS))] for size in range(2)]


def line_text(words):
    return "".join(f"{o << 16 | s:08x}" for size in words for o, s in size)


def operating_frames(level, a, drop_db, chunk, frames, sigma, scale):
    es_n0_db = -20.0 * math.log10(sigma) - drop_db
    rng = np.random.default_rng([SEED, 36, level, a, round(100 * drop_db), chunk])
    encoder = Encoder(a, level)
    payload = rng.integers(0, 2, (frames, a))
    rnti = rng.integers(1, 1 << hc.RNTI_BITS, frames)
    y = qpsk_awgn(encoder(payload, rnti), es_n0_db, rng)
    return quantize(y, scale), rnti[:, None], [hc.payload_to_int(row) for row in payload]


# per frame, whether the list-2 word or the list-8 word ends a pass that open lines carry on
def operating_task(task):
    level, a, drop_db, chunk, frames, sigma, scale, binary, work, candidates = task
    q, rnti, tx = operating_frames(level, a, drop_db, chunk, frames, sigma, scale)
    runs = [run_bitexact(binary, Path(work), a, level, q, rnti, text)
            for text in (NO_LINES, *candidates)]
    open_adaptive = runs[0][ADAPTIVE]
    right = open_adaptive["found"] & (open_adaptive["rnti_idx"] == 0) & np.array(
        [x == z for x, z in zip(open_adaptive["payload"], tx)])
    needs8 = right & open_adaptive["rerun"]
    result = {"key": (level, a, drop_db), "frames": frames, "right": int(right.sum()),
              "bound": (int(right.sum()), int(needs8.sum())), "lost": [], "fail": []}
    for run in runs[1:]:
        list2, list8 = run["passes"]
        fail2 = right & (list2["line_abort"] | ~list2["in_line"])
        fail8 = needs8 & list8["line_abort"]
        got = run[ADAPTIVE]
        kept = got["found"] & (got["rnti_idx"] == 0) & np.array(
            [x == z for x, z in zip(got["payload"], tx)])
        result["lost"].append(int((right & ~kept).sum()))
        result["fail"].append((int(fail2.sum()), int(fail8.sum())))
    return result


def operating_noise_task(task):
    level, a, rnti_count, chunk, frames, sigma, scale, binary, work, text = task
    rng = np.random.default_rng([SEED, 37, level, a, rnti_count, chunk])
    code = hc.code_params(a, level)
    y = sigma * rng.standard_normal((frames, code.e))
    rnti = rng.integers(1, 1 << hc.RNTI_BITS, (frames, rnti_count))
    got = run_bitexact(binary, Path(work), a, level, quantize(y, scale), rnti, text)[ADAPTIVE]
    return {"key": (level, a, rnti_count), "frames": frames, "k": code.k,
            "found": int(got["found"].sum()), "reruns": int(got["rerun"].sum()),
            "aborts": int(got["aborts"].sum()), "abort_depth": int(got["abort_depth"].sum())}


def operating_point(args, binary, work):
    sigma, scale = args.point
    words = line_words(args.lines)
    frames = args.frames or 1000
    chunks = [(c, min(OPERATING_CHUNK, frames - c)) for c in range(0, frames, OPERATING_CHUNK)]
    cells = [(level, a) for level in hc.LEVELS for a in OPERATING_PAYLOADS
             if hc.code_valid(a, level)]
    lines = [f"line words at sigma {sigma} per coded bit, LLR scale {scale}, adaptive list"]
    lines.append("  size  level  offset  slope")
    for size, list_size in enumerate((2, fs.LIST)):
        for g, level in enumerate(hc.LEVELS):
            lines.append(f"  line {list_size} {level} {words[size][g][0]} {words[size][g][1]}")
    lines.append("")
    missed = []

    def tasks(drop_db, candidates):
        return [(level, a, drop_db, c, n, sigma, scale, binary,
                 work / f"op_{level}_{a}_{round(10 * drop_db)}_{c}", candidates)
                for level, a in cells for c, n in chunks]

    with Pool(args.jobs) as pool:
        # DCIs at the operating point and below it
        lines.append("DCIs found under open lines and lost to the line words")
        lines.append("  level   A  SNR drop dB  frames  found open  lost")
        for drop_db in OPERATING_DROPS_DB:
            total = {}
            for part in pool.map(operating_task, tasks(drop_db, [args.lines])):
                cell = total.setdefault(part["key"], [0, 0, 0])
                cell[0] += part["frames"]
                cell[1] += part["right"]
                cell[2] += part["lost"][0]
            for key in sorted(total):
                lines.append(f"  {key[0]:5d} {key[1]:3d} {key[2]:12.1f} {total[key][0]:7d} "
                             f"{total[key][1]:11d} {total[key][2]:5d}")
            lost = sum(cell[2] for cell in total.values())
            name = f"DCIs lost to the line words, SNR drop {drop_db} dB"
            if drop_db == 0.0:
                ok = lost == 0
                lines.append(f"{name}: {lost}, target none, {verdict(ok)}")
                if not ok:
                    missed.append(f"{name}: {lost}")
            else:
                lines.append(f"{name}: {lost}, for information")
        lines.append("")

        # least offset of each word that loses no DCI, every word lowered at once
        low = [[0] * len(hc.LEVELS) for _ in range(2)]
        high = [[o for o, _ in size] for size in words]
        bound = {}
        first = True
        while any(low[size][g] < high[size][g] for size in range(2)
                  for g in range(len(hc.LEVELS))):
            trial = [[((low[size][g] + high[size][g]) // 2, words[size][g][1])
                      for g in range(len(hc.LEVELS))] for size in range(2)]
            fails = {}
            for part in pool.map(operating_task, tasks(0.0, [line_text(trial)])):
                cell = fails.setdefault(part["key"][0], [0, 0])
                cell[0] += part["fail"][0][0]
                cell[1] += part["fail"][0][1]
                if first:
                    cell = bound.setdefault(part["key"][0], [0, 0])
                    cell[0] += part["bound"][0]
                    cell[1] += part["bound"][1]
            first = False
            for size in range(2):
                for g, level in enumerate(hc.LEVELS):
                    if low[size][g] >= high[size][g]:
                        continue
                    if fails[level][size] == 0:
                        high[size][g] = trial[size][g][0]
                    else:
                        low[size][g] = trial[size][g][0] + 1
        lines.append("headroom of each word over the least offset that loses no DCI at the "
                     "operating point")
        lines.append("  size  level  DCIs that bound it  offset  least offset  headroom")
        for size, list_size in enumerate((2, fs.LIST)):
            for g, level in enumerate(hc.LEVELS):
                offset = words[size][g][0]
                count = bound.get(level, (0, 0))[size]
                lines.append(f"  {list_size:4d} {level:6d} {count:19d} {offset:7d} "
                             f"{high[size][g]:13d} {offset - high[size][g]:9d}")
        lines.append("")

        # noise-only candidates
        noise_tasks = [(level, a, count, c, min(250, frames), sigma, scale, binary,
                        work / f"opnoise_{level}_{a}_{count}_{c}", args.lines)
                       for level, a in cells for count in NOISE_RNTI_COUNTS
                       for c in range(max(frames // 250, 1))]
        noise = {}
        for part in pool.map(operating_noise_task, noise_tasks):
            cell = noise.setdefault(part["key"], {"frames": 0, "k": part["k"], "found": 0,
                                                  "reruns": 0, "aborts": 0, "abort_depth": 0})
            for field in ("frames", "found", "reruns", "aborts", "abort_depth"):
                cell[field] += part[field]
    lines.append("noise-only candidates under the line words")
    lines.append("  level   A  RNTIs  frames  found  reruns  aborts  depth/K at abort")
    for key in sorted(noise):
        cell = noise[key]
        depth = cell["abort_depth"] / max(cell["aborts"], 1) / cell["k"]
        lines.append(f"  {key[0]:5d} {key[1]:3d} {key[2]:6d} {cell['frames']:7d} "
                     f"{cell['found']:6d} {cell['reruns']:7d} {cell['aborts']:7d} {depth:17.3f}")

    def depth_figure(name, parts):
        aborts = sum(p["aborts"] for p in parts)
        depth = sum(p["abort_depth"] / p["k"] for p in parts) / max(aborts, 1)
        found = sum(p["found"] for p in parts)
        ok = aborts > 0 and depth < TARGET_DEPTH and found == 0
        lines.append(f"{name}: {100 * depth:.1f}% of the information bits over {aborts} aborted "
                     f"passes, {found} found, target under {100 * TARGET_DEPTH:.0f}% and none "
                     f"found, {verdict(ok)}")
        if not ok:
            missed.append(f"{name}: {100 * depth:.1f}%, {found} found")

    for level in hc.LEVELS:
        depth_figure(f"noise-only candidates, level {level}",
                     [p for key, p in noise.items() if key[0] == level])
    depth_figure("noise-only candidates, every level", list(noise.values()))
    return lines, missed


def build(out):
    binary = out / "obj" / "Vtb_bler"
    command = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-O2",
        "--build-jobs", "2", "-CFLAGS", "-O2", "-Mdir", str(out / "obj"),
        "-f", "dv/bler/tb_bler.f", "--top-module", "tb_bler", "-o", "Vtb_bler",
    ]
    log = out / "build.log"
    with open(log, "w") as handle:
        status = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if status.returncode != 0 or not binary.exists():
        sys.exit(f"verilator build failed, see {log}")
    return binary


# Es/N0 where log10 BLER crosses the target, linear between the two bracketing steps
def crossing(rows):
    rows = sorted(rows)
    for (x0, n0, e0), (x1, n1, e1) in zip(rows, rows[1:]):
        b0, b1 = e0 / n0, e1 / n1
        if b0 >= TARGET_BLER > b1 and e1 > 0:
            l0, l1 = math.log10(b0), math.log10(b1)
            w = (l0 - math.log10(TARGET_BLER)) / (l0 - l1)
            slope = (l0 - l1) / (x1 - x0)
            spread = math.sqrt((1 - w) ** 2 / e0 + w**2 / e1) / math.log(10) / slope
            return x0 + w * (x1 - x0), spread
    return None, None


def verdict(ok):
    return "met" if ok else "MISSED"


def summarize(results, noise, noiseless, job_noise, job_signal, package, names, elapsed,
              quick):
    lines = []
    missed = []

    def figure(name, result, target, ok):
        lines.append(f"{name}: {result}, target {target}, {verdict(ok)}")
        if not ok:
            missed.append(f"{name}: {result}, target {target}")

    for point in POINTS:
        table = results[point.name]
        lines.append(f"{point.name}: A = {point.a}, level {point.level}, "
                     f"{hc.MODE_NAMES[fs.tables(point.a, point.level).code.mode]}, "
                     f"SCALE {point.scale}, block errors")
        lines.append("  Es/N0 dB  frames  " + "  ".join(f"{n:>16}" for n in names))
        for snr in sorted(table):
            frames = table[snr]["frames"]
            cells = [f"{table[snr][n]:>6} {table[snr][n] / frames:9.2e}" for n in names]
            lines.append(f"  {snr:8.2f} {frames:7d}  " + "  ".join(f"{c:>16}" for c in cells))
        lines.append("  one-bit-neighbour RNTI frames reported found")
        lines.append("  Es/N0 dB  frames  " + "  ".join(f"{n:>16}" for n in names))
        for snr in sorted(table):
            frames = table[snr]["neighbours"]
            cells = [f"{table[snr][n + NEIGHBOUR]:>6} {table[snr][n + NEIGHBOUR] / frames:9.2e}"
                     for n in names]
            lines.append(f"  {snr:8.2f} {frames:7d}  " + "  ".join(f"{c:>16}" for c in cells))

        measured = {}
        for n in names:
            rows = [(snr, table[snr]["frames"], table[snr][n]) for snr in table]
            measured[n], spread = crossing(rows)
            text = "not bracketed" if measured[n] is None else \
                f"{measured[n]:.3f} dB (+-{spread:.2f} dB)"
            lines.append(f"  {n:>16} at 1% BLER: {text}")
        for mode in MODES:
            errors = sum(cell[mode] for cell in table.values())
            missing = sum(cell[mode + MISSING] for cell in table.values())
            lines.append(f"  {mode} errors without a payload: {missing} of {errors}")
        lines.append("")

        ref = measured[REFERENCE]
        for mode in MODES:
            name = f"{point.name} Es/N0 gap to float CA-SCL L=8 at 1% BLER, {MODE_TEXT[mode]}"
            if measured[mode] is None or ref is None:
                figure(name, "1% BLER not bracketed by the sweep", f"at most {TARGET_GAP_DB} dB",
                       False)
            elif quick:
                lines.append(f"{name}: {measured[mode] - ref:+.3f} dB, target at most "
                             f"{TARGET_GAP_DB} dB, not judged on a quick run")
            else:
                figure(name, f"{measured[mode] - ref:+.3f} dB", f"at most {TARGET_GAP_DB} dB",
                       measured[mode] - ref <= TARGET_GAP_DB)
        frames = sum(cell["neighbours"] for cell in table.values())
        floats = sum(cell[REFERENCE + NEIGHBOUR] for cell in table.values())
        for mode in MODES:
            count = sum(cell[mode + NEIGHBOUR] for cell in table.values())
            figure(f"{point.name} one-bit-neighbour RNTI frames found, {MODE_TEXT[mode]}",
                   f"{count} of {frames} (float CA-SCL L=8 on the same frames {floats})",
                   "not above float", count <= floats)
        lines.append("")

    def noise_table(title, cells):
        lines.append(title)
        lines.append("  level   A  RNTIs  frames  found adaptive/list8  reruns  "
                     "depth/K at abort adaptive/list8")
        for key in sorted(cells):
            part = cells[key]
            depth = {m: part[m]["abort_depth"] / max(part[m]["aborts"], 1) / part["k"]
                     for m in MODES}
            lines.append(f"  {key[0]:5d} {key[1]:3d} {key[2]:6d} {part['frames']:7d}  "
                         f"{part[ADAPTIVE]['found']:9d} {part[LIST8]['found']:6d}  "
                         f"{part[ADAPTIVE]['reruns']:6d}  {depth[ADAPTIVE]:15.3f} "
                         f"{depth[LIST8]:6.3f}")
        for mode in MODES:
            frames = sum(part["frames"] for part in cells.values())
            found = sum(part[mode]["found"] for part in cells.values())
            figure(f"{title}, reported found, {MODE_TEXT[mode]}", f"{found} of {frames}", "none",
                   found == 0)

    def depth_lines(title, cells, judged):
        for mode in MODES:
            for level in [*hc.LEVELS, None]:
                parts = [p for key, p in cells.items() if level is None or key[0] == level]
                if not parts:
                    continue
                aborts = sum(p[mode]["aborts"] for p in parts)
                depth = sum(p[mode]["abort_depth"] / p["k"] for p in parts) / max(aborts, 1)
                name = (f"mean depth at abort, {title}, "
                        f"{'every level' if level is None else f'level {level}'}, "
                        f"{MODE_TEXT[mode]}")
                result = f"{100 * depth:.1f}% of the information bits over {aborts} aborted passes"
                if judged:
                    figure(name, result, f"under {100 * TARGET_DEPTH:.0f}%",
                           aborts > 0 and depth < TARGET_DEPTH)
                else:
                    lines.append(f"{name}: {result}, reported")

    noise_table("noise-only candidates at the BLER operating points, words in force there",
                noise)
    depth_lines("noise at the BLER operating points", noise, judged=False)
    lines.append("")
    noise_table(f"noise-only candidates at the SNR of the 36-candidate job (sigma {JOB_SIGMA}, "
                f"scale {JOB_SCALE}), default words", job_noise)
    depth_lines("noise at the SNR of the 36-candidate job", job_noise, judged=True)
    lines.append("")

    lines.append(f"DCIs at the SNR of the 36-candidate job, found under open lines and lost to "
                 f"the default words")
    lines.append("  level   A  frames  found open adaptive/list8  lost adaptive/list8")
    for key in sorted(job_signal):
        part = job_signal[key]
        lines.append(f"  {key[0]:5d} {key[1]:3d} {part['frames']:7d}  "
                     f"{part[ADAPTIVE]['right']:14d} {part[LIST8]['right']:6d}  "
                     f"{part[ADAPTIVE]['lost']:13d} {part[LIST8]['lost']:6d}")
    for mode in MODES:
        lost = sum(part[mode]["lost"] for part in job_signal.values())
        right = sum(part[mode]["right"] for part in job_signal.values())
        figure(f"DCIs lost to the default words at the SNR of the 36-candidate job, "
               f"{MODE_TEXT[mode]}", f"{lost} of {right}", "none", lost == 0)
    figure("LINE_DEFAULTS of the package against the defaults of the interface specification",
           package, words_at(), package == words_at())
    lines.append("")

    lines.append("noiseless one-bit-neighbour RNTI frames, every RNTI bit")
    lines.append("  level   A  amplitude  frames  found adaptive/list8  smallest excess list 2/list 8")
    for key in sorted(noiseless):
        part = noiseless[key]
        excess = ["-" if x is None else str(x) for x in part["excess"]]
        lines.append(f"  {key[0]:5d} {key[1]:3d} {key[2]:10d} {part['frames']:7d}  "
                     f"{part['found'][ADAPTIVE]:9d} {part['found'][LIST8]:6d}  "
                     f"{excess[0]:>20} {excess[1]:>6}")
    for level in hc.LEVELS:
        excess = [x for key, p in noiseless.items() if key[0] == level for x in p["excess"]
                  if x is not None]
        if excess:
            lines.append(f"level {level}: a detection margin below {min(excess)} rejects every "
                         f"noiseless neighbour path that passes the CRC")
        else:
            lines.append(f"level {level}: no noiseless neighbour path passed the CRC")
    for mode in MODES:
        frames = sum(part["frames"] for part in noiseless.values())
        found = sum(part["found"][mode] for part in noiseless.values())
        figure(f"noiseless one-bit-neighbour RNTI frames found, {MODE_TEXT[mode]}",
               f"{found} of {frames}", "none", found == 0)
    lines.append("")
    lines.append(f"run time {elapsed / 60:.1f} min")
    return "\n".join(lines), missed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/bler", type=Path)
    parser.add_argument("--quick", action="store_true")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--frames", type=int, help="signal frames per Es/N0 step")
    parser.add_argument("--lines", help="ten line words in hex in place of the defaults")
    parser.add_argument("--point", nargs=2, type=float, metavar=("SIGMA", "SCALE"),
                        help="judge the --lines words at one operating point in place of the sweep")
    parser.add_argument("--all-floats", action="store_true",
                        help="add the float decoders that split the gap")
    args = parser.parse_args()

    start = time.time()
    out = args.out if args.out.is_absolute() else ROOT / args.out
    work = out / "work"
    work.mkdir(parents=True, exist_ok=True)
    binary = build(out)
    package = self_check(binary, work)

    if args.point:
        if not args.lines:
            sys.exit("--point needs --lines")
        lines, missed = operating_point(args, binary, work)
        lines.append(f"run time {(time.time() - start) / 60:.1f} min")
        report = "\n".join(lines)
        print(report)
        (out / "bler.txt").write_text(report + "\n")
        for line in missed:
            print(f"BLER FAIL: {line}")
        if missed:
            sys.exit(1)
        print("BLER PASS (operating point)")
        return

    floats = list(FLOATS) if args.all_floats else [REFERENCE]
    names = [*MODES, *floats]
    if args.quick:
        steps, frames, chunk, noise_frames = range(-2, 2), 4000, 1000, 250
    else:
        steps, frames, chunk, noise_frames = range(-2, 3), 10000, 1000, 1000
    if args.frames:
        frames = args.frames
        chunk = min(chunk, frames)

    tasks = []
    for point in POINTS:
        for step in steps:
            snr = point.design_db + STEP_DB * step
            for index in range(frames // chunk):
                name = f"{point.name}_{round(100 * snr)}_{index}"
                tasks.append((point, snr, index, chunk, binary, work / name, floats, args.lines))
    noise_tasks = []
    noiseless_tasks = []
    for level in hc.LEVELS:
        for a in NOISE_PAYLOADS:
            if not hc.code_valid(a, level):
                continue
            point = Point(f"A{a}_AL{level}", a, level, LEVEL_DESIGN_DB[level])
            for rnti_count in NOISE_RNTI_COUNTS:
                for index in range(max(noise_frames // 250, 1)):
                    name = f"noise_{level}_{a}_{rnti_count}_{index}"
                    noise_tasks.append((point, rnti_count, index, min(250, noise_frames), binary,
                                        work / name, args.lines))
            for amplitude in sorted({max(round(point.scale), 1), LLR_HIGH}):
                name = f"noiseless_{level}_{a}_{amplitude}"
                noiseless_tasks.append((point, amplitude, binary, work / name, args.lines))
    job_noise_tasks = []
    job_signal_tasks = []
    for level in hc.LEVELS:
        for a in JOB_PAYLOADS:
            for rnti_count in NOISE_RNTI_COUNTS:
                for index in range(max(noise_frames // 250, 1)):
                    name = f"jobnoise_{level}_{a}_{rnti_count}_{index}"
                    job_noise_tasks.append((level, a, rnti_count, index, min(250, noise_frames),
                                            binary, work / name, args.lines))
            for index in range(max(noise_frames // 250, 1)):
                name = f"jobsignal_{level}_{a}_{index}"
                job_signal_tasks.append((level, a, index, min(250, noise_frames), binary,
                                         work / name, args.lines))

    results = {p.name: {} for p in POINTS}
    with Pool(args.jobs) as pool:
        noise_parts = pool.map_async(noise_task, noise_tasks)
        noiseless_parts = pool.map_async(noiseless_task, noiseless_tasks)
        job_noise_parts = pool.map_async(job_noise_task, job_noise_tasks)
        job_signal_parts = pool.map_async(job_signal_task, job_signal_tasks)
        for done, (name, snr, count, others, counts) in enumerate(
            pool.imap_unordered(frame_task, tasks), start=1
        ):
            if done % max(len(tasks) // 10, 1) == 0:
                print(f"{done} of {len(tasks)} chunks, {(time.time() - start) / 60:.1f} min",
                      file=sys.stderr, flush=True)
            cell = results[name].setdefault(snr, {"frames": 0, "neighbours": 0})
            cell["frames"] += count
            cell["neighbours"] += others
            for key, value in counts.items():
                cell[key] = cell.get(key, 0) + value
        noise_parts = noise_parts.get()
        noiseless_parts = noiseless_parts.get()
        job_noise_parts = job_noise_parts.get()
        job_signal_parts = job_signal_parts.get()

    def merge(parts, extra):
        cells = {}
        for part in parts:
            total = cells.setdefault(part["key"], {"frames": 0, **{k: part[k] for k in extra},
                                                   **{m: {} for m in MODES}})
            total["frames"] += part["frames"]
            for mode in MODES:
                for field, value in part[mode].items():
                    total[mode][field] = total[mode].get(field, 0) + value
        return cells

    noise = merge(noise_parts, ("k",))
    job_noise = merge(job_noise_parts, ("k",))
    job_signal = merge(job_signal_parts, ())
    noiseless = {part["key"]: part for part in noiseless_parts}

    report, missed = summarize(results, noise, noiseless, job_noise, job_signal, package, names,
                               time.time() - start, args.quick)
    print(report)
    (out / "bler.txt").write_text(report + "\n")
    (out / "bler.json").write_text(json.dumps(
        {"points": {p.name: {"a": p.a, "level": p.level, "scale": p.scale,
                             "sweep": {f"{s:.2f}": c for s, c in sorted(results[p.name].items())}}
                    for p in POINTS},
         "noise_only": [{"level": k[0], "a": k[1], "rntis": k[2], **v}
                        for k, v in sorted(noise.items())],
         "job_noise_only": [{"level": k[0], "a": k[1], "rntis": k[2], **v}
                            for k, v in sorted(job_noise.items())],
         "job_dcis": [{"level": k[0], "a": k[1], **v} for k, v in sorted(job_signal.items())],
         "noiseless_neighbours": [{"level": k[0], "a": k[1], "amplitude": k[2],
                                   "frames": v["frames"], "found": v["found"],
                                   "excess": v["excess"]}
                                  for k, v in sorted(noiseless.items())]}, indent=1) + "\n")
    for line in missed:
        print(f"BLER FAIL: {line}")
    if missed:
        sys.exit(1)
    print("BLER PASS" + (" (quick run, gap not judged)" if args.quick else ""))


if __name__ == "__main__":
    main()
