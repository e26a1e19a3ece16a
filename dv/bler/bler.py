import argparse
import json
import math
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
STEP_DB = 0.25
FLOAT_BATCH = 200
NOISE_LSBS = 6.0
SEED = 20
CHECK_FRAMES = 200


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

# Float decoders see the unquantized LLRs of the same frames. Exact f is the accuracy bound.
# Min-sum with the |LLR| penalty is the algorithm of the design without its fixed point, so it
# splits the gap into approximation and quantization.
FLOATS = {
    "float_exact": dict(rules=fs.EXACT, distributed=True),
    "float_exact_end": dict(rules=fs.EXACT, distributed=False),
    "float_minsum": dict(rules=fs.MINSUM, distributed=True),
}
REFERENCE = "float_exact"
BITEXACT = "bitexact"
MISSING = "bitexact_not_found"


def sigma_of(es_n0_db):
    return 10.0 ** (-es_n0_db / 20.0)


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


def run_bitexact(binary, work, a, level, q, rnti, list_size):
    cand_path = work.parent / f"{work.name}.in"
    result_path = work.parent / f"{work.name}.out"
    write_candidates(cand_path, a, level, q, rnti)
    run = subprocess.run(
        [str(binary), f"+IN={cand_path}", f"+OUT={result_path}", f"+LIST={list_size}"],
        capture_output=True,
        text=True,
    )
    if run.returncode != 0 or "TEST bler PASS" not in run.stdout:
        raise RuntimeError(f"{binary} failed on {cand_path}:\n{run.stdout}{run.stderr}")
    rows = [line.split() for line in result_path.read_text().splitlines()]
    if len(rows) != q.shape[0]:
        raise RuntimeError(f"{result_path} holds {len(rows)} results for {q.shape[0]} frames")
    cand_path.unlink()
    result_path.unlink()
    return {
        "found": np.array([r[1] == "1" for r in rows]),
        "crc_abort": np.array([r[2] == "1" for r in rows]),
        "rnti_idx": np.array([int(r[3]) for r in rows]),
        "depth": np.array([int(r[5]) for r in rows]),
        "payload": [int(r[6], 16) for r in rows],
    }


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


def frame_task(task):
    point, es_n0_db, chunk, frames, binary, work, floats = task
    rng = np.random.default_rng([SEED, POINTS.index(point), round(100 * es_n0_db) + 10000, chunk])
    encoder = Encoder(point.a, point.level)
    payload = rng.integers(0, 2, (frames, point.a))
    rnti = rng.integers(1, 1 << hc.RNTI_BITS, frames)
    y = qpsk_awgn(encoder(payload, rnti), es_n0_db, rng)
    job_rnti = rnti[:, None]

    errors = {}
    fixed = run_bitexact(binary, Path(work), point.a, point.level,
                         quantize(y, point.scale), job_rnti, fs.LIST)
    tx = [hc.payload_to_int(row) for row in payload]
    errors[BITEXACT] = ~(fixed["found"] & (fixed["rnti_idx"] == 0)) | np.array(
        [got != want for got, want in zip(fixed["payload"], tx)]
    )
    errors[MISSING] = ~fixed["found"]
    for name in floats:
        found, rnti_idx, decided = run_float(point.a, point.level, y, sigma_of(es_n0_db),
                                             job_rnti, FLOATS[name])
        errors[name] = ~(found & (rnti_idx == 0) & (decided == payload).all(axis=1))
    return point.name, es_n0_db, frames, {k: v.tolist() for k, v in errors.items()}


def noise_task(task):
    point, rnti_count, list_size, chunk, frames, binary, work = task
    rng = np.random.default_rng([SEED, 99, rnti_count, list_size, chunk])
    code = hc.code_params(point.a, point.level)
    y = qpsk_awgn(np.zeros((frames, code.e), dtype=int), point.design_db, rng, transmit=False)
    rnti = rng.integers(1, 1 << hc.RNTI_BITS, (frames, rnti_count))
    got = run_bitexact(binary, Path(work), point.a, point.level, quantize(y, point.scale),
                       rnti, list_size)
    aborted = got["crc_abort"]
    return {
        "rnti_count": rnti_count,
        "list": list_size,
        "frames": frames,
        "found": int(got["found"].sum()),
        "aborts": int(aborted.sum()),
        "abort_depth": int(got["depth"][aborted].sum()),
        "all_depth": int(got["depth"].sum()),
        "k": code.k,
    }


# Noiseless frames go through every decoder, and noisy ones through the float decoder under
# the integer rules, which must agree with the bit-exact model frame by frame.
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
                             quantize(y, point.scale), rnti, fs.LIST)
        if not (fixed["found"].all() and (fixed["rnti_idx"] == 1).all() and fixed["payload"] == tx):
            sys.exit(f"bit-exact model misses noiseless frames at {point.name}")
        for name, options in FLOATS.items():
            found, rnti_idx, decided = run_float(point.a, point.level, y, 0.5, rnti, options)
            if not (found.all() and (rnti_idx == 1).all() and (decided == payload).all()):
                sys.exit(f"{name} misses noiseless frames at {point.name}")

        # noisy, integer rules; ref_recover reads -32 as -31, and repetition here never saturates
        q = quantize(qpsk_awgn(e, point.design_db - 0.5, rng), point.scale)
        d = np.clip(fs.recover(np.maximum(q, -LLR_HIGH), encoder.code), -fs.LLR_MAX, fs.LLR_MAX)
        for list_size in (2, fs.LIST):
            fixed = run_bitexact(binary, out / f"check_{point.name}", point.a, point.level, q,
                                 rnti, list_size)
            found, rnti_idx, decided = fs.decode(d, fs.tables(point.a, point.level), rnti,
                                                 list_size, rules=fs.FIXED)
            decided = [hc.payload_to_int(row) for row in decided]
            same = found == fixed["found"]
            same &= ~found | (rnti_idx == fixed["rnti_idx"])
            same &= ~found | np.array([x == z for x, z in zip(decided, fixed["payload"])])
            if not same.all():
                sys.exit(f"float decoder under integer rules differs from the bit-exact model at "
                         f"{point.name}, L={list_size}, frames {np.flatnonzero(~same)[:8]}")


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


def summarize(results, noise, names, elapsed, quick):
    lines = []
    measured = {}
    for point in POINTS:
        lines.append(f"{point.name}: A = {point.a}, level {point.level}, "
                     f"{hc.MODE_NAMES[fs.tables(point.a, point.level).code.mode]}, "
                     f"SCALE {point.scale}")
        lines.append("  Es/N0 dB  frames  " + "  ".join(f"{n:>16}" for n in names))
        table = results[point.name]
        for snr in sorted(table):
            frames = table[snr]["frames"]
            cells = []
            for n in names:
                count = table[snr][n]
                cells.append(f"{count:>6} {count / frames:9.2e}")
            lines.append(f"  {snr:8.2f} {frames:7d}  " + "  ".join(f"{c:>16}" for c in cells))
        for n in names:
            rows = [(snr, table[snr]["frames"], table[snr][n]) for snr in table]
            at, spread = crossing(rows)
            measured[(point.name, n)] = at
            text = "not bracketed" if at is None else f"{at:.3f} dB (+-{spread:.2f} dB)"
            lines.append(f"  {n:>16} at 1% BLER: {text}")
        ref = measured[(point.name, REFERENCE)]
        for n in names:
            if n == REFERENCE or measured[(point.name, n)] is None or ref is None:
                continue
            lines.append(f"  gap {n} - {REFERENCE}: {measured[(point.name, n)] - ref:+.3f} dB")
        errors = sum(cell[BITEXACT] for cell in table.values())
        missing = sum(cell[MISSING] for cell in table.values())
        lines.append(f"  bit-exact errors without a payload: {missing} of {errors}")
        lines.append("")

    if noise:
        lines.append(f"noise only at {POINTS[1].name} (sigma {POINTS[1].sigma:.3f}, "
                     f"SCALE {POINTS[1].scale}), bit-exact model, CRC abort only")
        lines.append("  RNTIs  list  frames  found  aborted  depth/K at abort  depth/K all passes")
        for n in noise:
            abort_depth = n["abort_depth"] / max(n["aborts"], 1) / n["k"]
            all_depth = n["all_depth"] / n["frames"] / n["k"]
            lines.append(f"  {n['rnti_count']:5d}  {n['list']:4d}  {n['frames']:6d}  "
                         f"{n['found'] / n['frames']:5.3f}  {n['aborts'] / n['frames']:7.3f}  "
                         f"{abort_depth:16.3f}  {all_depth:18.3f}")
        lines.append("")

    missed = []
    for point in POINTS:
        fixed = measured[(point.name, BITEXACT)]
        ref = measured[(point.name, REFERENCE)]
        if fixed is None or ref is None:
            missed.append(f"{point.name}: 1% BLER not bracketed by the sweep")
        elif not quick and fixed - ref > TARGET_GAP_DB:
            missed.append(f"{point.name}: gap {fixed - ref:.3f} dB above {TARGET_GAP_DB} dB")
    lines.append(f"run time {elapsed / 60:.1f} min")
    return "\n".join(lines), missed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/bler", type=Path)
    parser.add_argument("--quick", action="store_true")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    start = time.time()
    out = args.out if args.out.is_absolute() else ROOT / args.out
    work = out / "work"
    work.mkdir(parents=True, exist_ok=True)
    binary = build(out)
    self_check(binary, work)

    if args.quick:
        steps, frames, chunk, names = range(-2, 2), 5000, 1000, [BITEXACT, REFERENCE]
        noise_frames = 1000
    else:
        steps, frames, chunk, names = range(-2, 3), 40000, 2000, [BITEXACT, *FLOATS]
        noise_frames = 4000

    tasks = []
    for point in POINTS:
        for step in steps:
            snr = point.design_db + STEP_DB * step
            for index in range(frames // chunk):
                name = f"{point.name}_{round(100 * snr)}_{index}"
                tasks.append((point, snr, index, chunk, binary, work / name, names[1:]))
    noise_tasks = []
    for rnti_count in (1, 4):
        for list_size in (2, fs.LIST):
            for index in range(noise_frames // 1000 or 1):
                size = min(1000, noise_frames)
                name = f"noise_{rnti_count}_{list_size}_{index}"
                noise_tasks.append((POINTS[1], rnti_count, list_size, index, size, binary,
                                    work / name))

    results = {p.name: {} for p in POINTS}
    counts = ["frames", *names, MISSING, "both", "fixed_only", "ref_only"]
    with Pool(args.jobs) as pool:
        noise_parts = pool.map_async(noise_task, noise_tasks)
        for done, (name, snr, count, errors) in enumerate(
            pool.imap_unordered(frame_task, tasks), start=1
        ):
            if done % max(len(tasks) // 10, 1) == 0:
                print(f"{done} of {len(tasks)} chunks, {(time.time() - start) / 60:.1f} min",
                      file=sys.stderr, flush=True)
            cell = results[name].setdefault(snr, dict.fromkeys(counts, 0))
            cell["frames"] += count
            for n in names:
                cell[n] += sum(errors[n])
            fixed, ref = np.array(errors[BITEXACT]), np.array(errors[REFERENCE])
            cell["both"] += int((fixed & ref).sum())
            cell["fixed_only"] += int((fixed & ~ref).sum())
            cell["ref_only"] += int((~fixed & ref).sum())
            cell[MISSING] += sum(errors[MISSING])
        noise_parts = noise_parts.get()

    noise = {}
    for part in noise_parts:
        key = (part["rnti_count"], part["list"])
        if key in noise:
            for field in ("frames", "found", "aborts", "abort_depth", "all_depth"):
                noise[key][field] += part[field]
        else:
            noise[key] = part
    noise = [noise[key] for key in sorted(noise)]

    report, missed = summarize(results, noise, names, time.time() - start, args.quick)
    print(report)
    (out / "bler.txt").write_text(report + "\n")
    (out / "bler.json").write_text(json.dumps(
        {"points": {p.name: {"a": p.a, "level": p.level, "scale": p.scale,
                             "sweep": {f"{s:.2f}": c for s, c in sorted(results[p.name].items())}}
                    for p in POINTS},
         "noise_only": noise}, indent=1) + "\n")
    for line in missed:
        print(f"BLER FAIL: {line}")
    if missed:
        sys.exit(1)
    print("BLER PASS" + (" (quick run, gap not judged)" if args.quick else ""))


if __name__ == "__main__":
    main()
