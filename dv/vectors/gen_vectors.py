import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from py3gpp.nrPolarDecode import Polar_SC_decoder

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ht_code as hc

CAND_MAX = 48
RNTI_MAX = 4
CCE_MAX = 255


class CaseError(Exception):
    pass


@dataclass
class Tx:
    first_cce: int
    level: int
    a: int
    rnti: int
    payload: int
    bits: str


@dataclass
class Job:
    base: int
    rntis: list
    noise: tuple = None
    lines: list = field(default_factory=list)
    cand_count: int = 0
    tx_cces: set = field(default_factory=set)


def number(text, base=10):
    try:
        return int(text, base)
    except ValueError:
        raise CaseError(f"bad number {text!r}") from None


def real(text):
    try:
        return float(text)
    except ValueError:
        raise CaseError(f"bad number {text!r}") from None


def args_count(words, low, high):
    if not low <= len(words) - 1 <= high:
        raise CaseError(f"{words[0]} takes {low} to {high} arguments")


# noiseless decode with py3gpp's SC decoder, so every codeword is checked before it is written
def cross_check(e_bits, a_bits, rnti, code):
    llr = hc.rate_recover(1.0 - 2.0 * e_bits, code)
    frozen = np.flatnonzero(hc.frozen_mask(code))
    u = Polar_SC_decoder(code.n, frozen, llr)
    c = np.empty(code.k, dtype=int)
    c[list(hc.interleaver(code.k))] = u[list(hc.info_positions(code))]
    if not np.array_equal(c, hc.crc_attach(a_bits, rnti)):
        raise CaseError(f"py3gpp SC decoder does not recover A = {code.a}, E = {code.e}")


def make_tx(words, rng, job):
    args_count(words, 4, 5)
    first_cce, level, a = (number(w) for w in words[1:4])
    rnti = number(words[4], 16)
    if not hc.code_valid(a, level):
        raise CaseError(f"tx with no valid code: level {level}, A = {a}")
    if not 0 <= rnti <= 0xFFFF:
        raise CaseError(f"RNTI {words[4]} out of range")
    cces = set(range(first_cce, first_cce + level))
    if first_cce < 0 or first_cce + level - 1 > CCE_MAX:
        raise CaseError(f"tx CCEs {first_cce}..{first_cce + level - 1} outside 0..{CCE_MAX}")
    if cces & job.tx_cces:
        raise CaseError(f"tx on CCE {first_cce} overlaps an earlier tx of the job")
    job.tx_cces |= cces

    if len(words) == 6:
        try:
            a_bits = hc.int_to_payload(number(words[5], 16), a)
        except ValueError as error:
            raise CaseError(str(error)) from None
    elif rng is None:
        raise CaseError("a random payload needs a seed line first")
    else:
        a_bits = rng.integers(0, 2, a)

    e_bits = hc.encode(a_bits, rnti, level)
    cross_check(e_bits, a_bits, rnti, hc.code_params(a, level))
    return Tx(first_cce, level, a, rnti, hc.payload_to_int(a_bits), "".join(str(int(b)) for b in e_bits))


def close(job, out):
    if job.cand_count == 0:
        raise CaseError("job without candidates")
    if job.noise is None:
        raise CaseError("job without a noise line")
    rntis = job.rntis + [0] * (RNTI_MAX - len(job.rntis))
    out.append(f"job {job.base:x} {len(job.rntis)} " + " ".join(f"{r:04x}" for r in rntis))
    sigma, scale, nseed = job.noise
    out.append(f"noise {sigma!r} {scale!r} {nseed}")
    out.extend(job.lines)
    out.append("end")


def parse(text):
    rng = None
    job = None
    out = []
    for number_line, raw in enumerate(text.splitlines(), 1):
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        try:
            key = words[0]
            if key == "seed":
                args_count(words, 1, 1)
                rng = np.random.default_rng(number(words[1]))
            elif key == "job":
                args_count(words, 2, 1 + RNTI_MAX)
                if job is not None:
                    close(job, out)
                base = number(words[1], 16)
                if base % 16 or base >> 40:
                    raise CaseError(f"LLR base {words[1]} is not a 16-byte aligned 40-bit address")
                rntis = [number(w, 16) for w in words[2:]]
                if any(not 0 <= r <= 0xFFFF for r in rntis):
                    raise CaseError("RNTI out of range")
                job = Job(base, rntis)
            elif job is None:
                raise CaseError(f"{key} before the first job")
            elif key == "cand":
                args_count(words, 3, 3)
                first_cce, level, a = (number(w) for w in words[1:])
                if job.cand_count == CAND_MAX:
                    raise CaseError(f"more than {CAND_MAX} candidates in a job")
                job.cand_count += 1
                job.lines.append(f"cand {first_cce} {level} {a}")
            elif key == "tx":
                tx = make_tx(words, rng, job)
                job.lines.append(
                    f"tx {tx.first_cce} {tx.level} {tx.a} {tx.rnti:04x} "
                    f"{tx.payload:0{(tx.a + 3) // 4}x} {len(tx.bits)} {tx.bits}"
                )
            elif key == "line":
                args_count(words, 4, 4)
                size, level, offset, slope = (number(w) for w in words[1:])
                if size not in (2, 8) or level not in hc.LEVELS:
                    raise CaseError(f"no line word for list size {size} and level {level}")
                if not (0 <= offset <= 0xFFFF and 0 <= slope <= 0xFFFF):
                    raise CaseError("line offset and slope are 16-bit values")
                word = 5 * (size == 8) + hc.LEVELS.index(level)
                job.lines.append(f"line {word} {offset << 16 | slope:08x}")
            elif key == "lines":
                args_count(words, 1, 1)
                if words[1] != "table":
                    raise CaseError("lines takes the word table")
                if job.noise is None:
                    raise CaseError("lines table needs the noise line of its job first")
                job.lines.append("lines table")
            elif key == "noise":
                args_count(words, 3, 3)
                if job.noise is not None:
                    raise CaseError("second noise line in a job")
                sigma, scale = real(words[1]), real(words[2])
                if sigma < 0 or scale <= 0:
                    raise CaseError("noise needs sigma >= 0 and scale > 0")
                job.noise = (sigma, scale, number(words[3]))
            else:
                raise CaseError(f"unknown directive {key}")
        except CaseError as error:
            raise CaseError(f"line {number_line}: {error}") from None
    if job is None:
        raise CaseError("no job")
    close(job, out)
    return out


def random_case(seed):
    rng = np.random.default_rng(seed)
    rnti_count = int(rng.integers(1, RNTI_MAX + 1))
    rntis = [int(r) for r in rng.choice(np.arange(1, 0xFFF0), rnti_count, replace=False)]
    base = 16 * int(rng.integers(0, 1 << 16))
    lines = [f"seed {seed}", f"job {base:x} " + " ".join(f"{r:x}" for r in rntis)]
    lines.append(f"noise {round(float(rng.uniform(0.3, 0.6)), 3)} 8.0 {int(rng.integers(0, 1 << 16))}")

    cce_count = int(rng.choice([16, 32, 48, 64, 96]))
    cands = []
    for _ in range(int(rng.integers(4, CAND_MAX + 1))):
        level = int(rng.choice(hc.LEVELS))
        first_cce = level * int(rng.integers(0, cce_count // level))
        a = int(rng.integers(hc.A_MIN, min(hc.A_MAX, hc.CCE_LLRS * level - hc.CRC_LEN) + 1))
        cands.append((first_cce, level, a))
        lines.append(f"cand {first_cce} {level} {a}")

    used = set()
    wanted = int(rng.integers(0, 5))
    for index in rng.permutation(len(cands)):
        if wanted == 0:
            break
        first_cce, level, a = cands[index]
        cces = set(range(first_cce, first_cce + level))
        if cces & used:
            continue
        wanted -= 1
        used |= cces
        rnti = rntis[int(rng.integers(0, rnti_count))] if rng.random() < 0.85 else 0xFFFF
        lines.append(f"tx {first_cce} {level} {a} {rnti:x}")
    return "\n".join(lines) + "\n"


# several random jobs, each drawn on its own seed
def random_jobs(seed, count):
    if count == 1:
        return random_case(seed)
    return "".join(random_case(1000 * seed + j) for j in range(count))


def main():
    parser = argparse.ArgumentParser(description="case file to vector file")
    parser.add_argument("case", nargs="?", help="case file")
    parser.add_argument("out", nargs="?", help="vector file")
    parser.add_argument("--random", nargs=2, metavar=("SEED", "OUT"), help="write a random job")
    parser.add_argument("--jobs", type=int, default=1, help="random jobs in the file")
    args = parser.parse_args()

    if args.random:
        if args.jobs < 1:
            parser.error("--jobs takes a count of at least 1")
        text = random_jobs(int(args.random[0]), args.jobs)
        out_path = Path(args.random[1])
    elif args.case and args.out:
        text = Path(args.case).read_text()
        out_path = Path(args.out)
    else:
        parser.error("give CASE OUT or --random SEED OUT")

    try:
        lines = parse(text)
    except CaseError as error:
        sys.exit(f"gen_vectors: {args.case or 'random case'}: {error}")
    out_path.parent.mkdir(parents=True, exist_ok=True)
    out_path.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
