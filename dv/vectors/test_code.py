import re
import subprocess
import sys
from pathlib import Path

import numpy as np
import pytest
from py3gpp.helper import frozen_pos_table, generate_5g_ranking, polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarDecode import Polar_SC_decoder
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar, subblock_interleaving
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
import dump_tables
import gen_vectors
import ht_code as hc

TABLES_PKG = ROOT / "rtl" / "ht_tables_pkg.sv"
PKG = ROOT / "rtl" / "ht_pkg.sv"
CASES = sorted((ROOT / "dv" / "tests" / "cases").glob("*.case"))


def sv_array(name):
    text = TABLES_PKG.read_text()
    match = re.search(rf"\b{name}\s*\[(\d+)\]\s*=\s*'\{{(.*?)\}};", text, re.S)
    assert match, f"{name} not found in {TABLES_PKG.name}"
    values = [int(v) for v in re.findall(r"\d+'d(\d+)", match.group(2))]
    assert len(values) == int(match.group(1))
    return values


def sv_param(name):
    match = re.search(rf"\b{name}\s*=\s*(\d+)'h([0-9A-Fa-f_]+)\s*;", PKG.read_text())
    assert match, f"{name} not found in {PKG.name}"
    return int(match.group(2).replace("_", ""), 16)


def parity(bits):
    return hc.bits_to_int(np.asarray(bits).reshape(-1)[-hc.CRC_LEN :])


def crc_remainder(bits, poly):
    register = 0
    top = 1 << (hc.CRC_LEN - 1)
    for bit in bits:
        feedback = bool(register & top) != bool(bit)
        register = (register << 1) & ((1 << hc.CRC_LEN) - 1)
        if feedback:
            register ^= poly
    return register


def sc_decode(e_bits, code):
    llr = hc.rate_recover(1.0 - 2.0 * np.asarray(e_bits), code)
    u = Polar_SC_decoder(code.n, np.flatnonzero(hc.frozen_mask(code)), llr)
    c = np.empty(code.k, dtype=int)
    c[list(hc.interleaver(code.k))] = u[list(hc.info_positions(code))]
    return c


# tables of the rtl package against py3gpp


def test_reliability_sequence():
    table = sv_array("REL_SEQ")
    assert table == [int(q) for q in frozen_pos_table if q < hc.NMAX]
    assert tuple(table) == hc.reliability(hc.NMAX)
    for n_log in range(hc.N_LOG_MIN, hc.N_LOG_MAX + 1):
        n = 1 << n_log
        order, _ = generate_5g_ranking(0, n, sort=False)
        assert hc.reliability(n) == tuple(int(q) for q in order)
        assert hc.reliability(n) == tuple(q for q in table if q < n)


def test_input_interleaver():
    table = sv_array("IL_PATTERN")
    assert table == [int(p) for p in polar_precode_interleave(164)]
    for k in range(hc.A_MIN + hc.CRC_LEN, hc.A_MAX + hc.CRC_LEN + 1):
        from_table = [p - (164 - k) for p in table if p >= 164 - k]
        assert tuple(from_table) == hc.interleaver(k)
        assert list(hc.interleaver(k)) == [int(p) for p in polar_precode_interleave(k)]


def test_subblock_pattern():
    table = sv_array("SUBBLOCK_PATTERN")
    assert tuple(table) == tuple(int(j) for j in subblock_interleaving(np.arange(32)))
    for n_log in range(hc.N_LOG_MIN, hc.N_LOG_MAX + 1):
        n = 1 << n_log
        size = n // 32
        expected = tuple(table[m // size] * size + m % size for m in range(n))
        assert hc.subblock_pattern(n) == expected


# crc


def test_crc_polynomial_and_bit_order():
    poly = sv_param("CRC_POLY")
    rng = np.random.default_rng(11)
    for a in (12, 31, 57, 96):
        a_bits = rng.integers(0, 2, a)
        block = np.concatenate([np.ones(hc.CRC_LEN, dtype=int), a_bits])
        reference = nrCRCEncode(block, "24C")[:, 0]
        assert np.array_equal(reference[: len(block)], block)
        assert parity(reference) == crc_remainder(block, poly)
        assert np.array_equal(hc.crc_attach(a_bits, 0)[:a], a_bits)
        assert parity(hc.crc_attach(a_bits, 0)) == crc_remainder(block, poly)


def test_crc_rnti_mask():
    rng = np.random.default_rng(12)
    for a in (12, 40, 96):
        a_bits = rng.integers(0, 2, a)
        plain = hc.crc_attach(a_bits, 0)
        for rnti in (0x0001, 0x8000, 0x4601, 0xFFFF):
            masked = hc.crc_attach(a_bits, rnti)
            block = np.concatenate([np.ones(hc.CRC_LEN, dtype=int), a_bits])
            assert np.array_equal(masked, nrCRCEncode(block, "24C", mask=rnti)[hc.CRC_LEN :, 0])
            # p_8 .. p_23 carry r_15 .. r_0, p_0 .. p_7 are untouched
            assert np.array_equal(masked[: a + 8], plain[: a + 8])
            assert np.array_equal(masked[a + 8 :] ^ plain[a + 8 :], hc.int_to_bits(rnti, hc.RNTI_BITS))


def test_package_crc_tables():
    poly = sv_param("CRC_POLY")
    k_max = hc.A_MAX + hc.CRC_LEN
    mask = (1 << hc.CRC_LEN) - 1

    # crc_rows() and crc_inits() of the package, recomputed
    rows = []
    register = poly
    for _ in range(k_max):
        rows.append(register)
        register = ((register << 1) & mask) ^ (poly if register >> (hc.CRC_LEN - 1) else 0)
    inits = []
    for a in range(hc.A_MAX + 1):
        value = 0
        if a + hc.CRC_LEN <= k_max:
            for m in range(a, a + hc.CRC_LEN):
                value ^= rows[m]
        inits.append(value)

    for j in range(k_max):
        message = np.zeros(j + 1, dtype=int)
        message[0] = 1
        assert rows[j] == parity(nrCRCEncode(message, "24C")), f"CRC_ROWS[{j}]"
    for a in range(hc.A_MIN, hc.A_MAX + 1):
        message = np.concatenate([np.ones(hc.CRC_LEN, dtype=int), np.zeros(a, dtype=int)])
        assert inits[a] == parity(nrCRCEncode(message, "24C")), f"CRC_INITS[{a}]"
        assert inits[a] == hc.crc_init(a)

    # the syndrome walk of the decoding rules gives the parity bits
    rng = np.random.default_rng(13)
    for a in (12, 45, 96):
        for _ in range(4):
            a_bits = rng.integers(0, 2, a)
            syndrome = inits[a]
            for j in range(a):
                if a_bits[j]:
                    syndrome ^= rows[a - 1 - j]
            assert syndrome == parity(hc.crc_attach(a_bits, 0))


# polar transform and rate matching


def test_polar_transform():
    rng = np.random.default_rng(21)
    for n_log in range(hc.N_LOG_MIN, hc.N_LOG_MAX + 1):
        generator = np.array([[1]])
        for _ in range(n_log):
            generator = np.kron(generator, np.array([[1, 0], [1, 1]]))
        for _ in range(3):
            u = rng.integers(0, 2, 1 << n_log)
            assert np.array_equal(hc.polar_transform(u), (u @ generator) % 2)


def test_placement_against_nrpolarencode():
    rng = np.random.default_rng(22)
    for n_log in range(6, hc.N_LOG_MAX + 1):
        n = 1 << n_log
        for a in (12, 40, 96):
            k = a + hc.CRC_LEN
            if k > n:
                continue
            code = hc.Code(a, k, n, n_log, hc.REPEAT)
            c = hc.crc_attach(rng.integers(0, 2, a), int(rng.integers(0, 1 << 16)))
            expected = nrPolarEncode(c, n, nmax=n_log, iil=True)
            assert np.array_equal(hc.polar_transform(hc.place(c, code)), expected)


@pytest.mark.parametrize("level", [8, 16])
def test_encode_n512_against_py3gpp(level):
    rng = np.random.default_rng(23 + level)
    for a in (12, 39, 57, 96):
        code = hc.code_params(a, level)
        assert (code.n, code.mode) == (512, hc.REPEAT)
        a_bits = rng.integers(0, 2, a)
        rnti = int(rng.integers(0, 1 << 16))
        c = hc.crc_attach(a_bits, rnti)
        mother = nrPolarEncode(c, code.e, nmax=hc.N_LOG_MAX, iil=True)
        expected = nrRateMatchPolar(mother, code.k, code.e)
        assert np.array_equal(hc.encode(a_bits, rnti, level), expected)


def test_repetition_rate_match():
    rng = np.random.default_rng(24)
    for n_log in range(hc.N_LOG_MIN, hc.N_LOG_MAX + 1):
        n = 1 << n_log
        for e in sorted({n, n + 1, n + 37, 2 * n + 5, hc.CCE_LLRS * 16}):
            if e < n:
                continue
            code = hc.Code(12, 36, e, n_log, hc.REPEAT)
            d = rng.integers(0, 2, n)
            assert np.array_equal(hc.rate_match(d, code), nrRateMatchPolar(d, code.k, e))
            llr = rng.normal(size=e)
            recovered = nrRateRecoverPolar(llr, code.k, n, discardRepetition=False)
            assert np.allclose(hc.rate_recover(llr, code), recovered)


# rules that py3gpp lacks, worked from TS 38.212 clauses 5.3.1 and 5.4.1


@pytest.mark.parametrize(
    "k, e, n, mode",
    [
        (36, 144, 128, hc.REPEAT),
        (36, 145, 256, hc.PUNCTURE),
        (100, 120, 128, hc.SHORTEN),
        (20, 40, 64, hc.SHORTEN),
        (12, 25, 32, hc.SHORTEN),
        (35, 80, 128, hc.PUNCTURE),
        (36, 80, 128, hc.SHORTEN),
        (120, 1728, 512, hc.REPEAT),
        (164, 576, 512, hc.REPEAT),
        (164, 577, 512, hc.REPEAT),
        (12, 200, 128, hc.REPEAT),
        (1, 20, 32, hc.PUNCTURE),
    ],
)
def test_mother_code_examples(k, e, n, mode):
    n_log = hc.mother_n_log(k, e)
    assert (1 << n_log, hc.rm_mode(k, e, 1 << n_log)) == (n, mode)


def test_level_codes():
    for level in hc.LEVELS:
        for a in range(hc.A_MIN, hc.A_MAX + 1):
            if not hc.code_valid(a, level):
                assert level == 1 and a > 84
                continue
            code = hc.code_params(a, level)
            assert code.n == {1: 128, 2: 256}.get(level, 512)
            if level == 1:
                expected = hc.PUNCTURE if a <= 23 else hc.SHORTEN
            elif level == 2:
                expected = hc.PUNCTURE if a <= 70 else hc.SHORTEN
            elif level == 4:
                expected = hc.PUNCTURE
            else:
                expected = hc.REPEAT
            assert code.mode == expected, (a, level)


@pytest.mark.parametrize(
    "n_log, e, low",
    [(7, 108, 42), (8, 216, 84), (9, 432, 168), (7, 97, 48), (7, 96, 48), (9, 300, 213), (9, 301, 213), (8, 100, 119)],
)
def test_puncturing_prefrozen(n_log, e, low):
    n = 1 << n_log
    code = hc.Code(12, 36, e, n_log, hc.PUNCTURE)
    pattern = hc.subblock_pattern(n)
    assert hc.prefrozen(code) == frozenset(pattern[: n - e]) | frozenset(range(low))


def test_shortening_prefrozen_and_zero_tail():
    rng = np.random.default_rng(31)
    for a, level in ((24, 1), (60, 1), (84, 1), (71, 2), (96, 2)):
        code = hc.code_params(a, level)
        assert code.mode == hc.SHORTEN
        assert hc.prefrozen(code) == frozenset(hc.subblock_pattern(code.n)[code.e :])
        for _ in range(4):
            c = hc.crc_attach(rng.integers(0, 2, a), int(rng.integers(0, 1 << 16)))
            y = subblock_interleaving(hc.polar_transform(hc.place(c, code)))
            assert not y[code.e :].any()


def test_info_positions_avoid_prefrozen():
    for level in hc.LEVELS:
        for a in range(hc.A_MIN, hc.A_MAX + 1):
            if hc.code_valid(a, level):
                code = hc.code_params(a, level)
                info = hc.info_positions(code)
                assert len(info) == code.k
                assert not set(info) & hc.prefrozen(code)
                order = [q for q in hc.reliability(code.n) if q not in hc.prefrozen(code)]
                assert set(info) == set(order[-code.k :])


@pytest.mark.parametrize(
    "level, sizes",
    [(1, (12, 23, 24, 50, 84)), (2, (12, 70, 71, 96)), (4, (12, 57, 96)), (8, (12, 57, 96)), (16, (12, 96))],
)
def test_noiseless_sc_decode(level, sizes):
    rng = np.random.default_rng(40 + level)
    for a in sizes:
        code = hc.code_params(a, level)
        a_bits = rng.integers(0, 2, a)
        rnti = int(rng.integers(0, 1 << 16))
        c = sc_decode(hc.encode(a_bits, rnti, level), code)
        assert np.array_equal(c[:a], a_bits), (a, level)
        assert np.array_equal(c, hc.crc_attach(a_bits, rnti)), (a, level)


# generated files


# the full size and the small layout size (NMAX 128), where every level above 1 repeats at N = 128
@pytest.mark.parametrize("n_log_max", [hc.N_LOG_MAX, 7])
def test_table_dump(n_log_max):
    nmax = 1 << n_log_max
    lines = dump_tables.table_lines(n_log_max)
    pairs = [(a, lv) for a in range(hc.A_MIN, hc.A_MAX + 1) for lv in hc.LEVELS if a + hc.CRC_LEN <= 108 * lv]
    assert len(lines) == len(pairs)
    for line, (a, level) in zip(lines, pairs):
        fields = line.split()
        assert len(fields) == 7
        assert (int(fields[0]), int(fields[1])) == (a, level)
        code = hc.code_params(a, level, n_log_max)
        assert code.n <= nmax
        assert int(fields[2]) == code.n_log and int(fields[3]) == code.mode
        message = np.concatenate([np.ones(hc.CRC_LEN, dtype=int), np.zeros(a, dtype=int)])
        assert len(fields[4]) == 6 and int(fields[4], 16) == parity(nrCRCEncode(message, "24C"))
        assert len(fields[5]) == nmax // 4
        frozen = int(fields[5], 16)
        assert bin(frozen).count("1") == nmax - code.k
        assert frozen >> code.n == (1 << (nmax - code.n)) - 1
        leaves = [i for i in range(code.n) if not frozen >> i & 1]
        assert tuple(leaves) == hc.info_positions(code)
        assert [int(r) for r in fields[6].split(",")] == [int(p) for p in polar_precode_interleave(code.k)]


def read_vectors(path):
    jobs = []
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if words[0] == "job":
            count = int(words[2])
            assert len(words) == 7 and 1 <= count <= 4
            assert int(words[1], 16) % 16 == 0
            jobs.append(dict(rntis=[int(r, 16) for r in words[3 : 3 + count]], cands=[], txs=[], noise=None))
        elif words[0] == "noise":
            assert len(words) == 4 and jobs[-1]["noise"] is None
            jobs[-1]["noise"] = (float(words[1]), float(words[2]), int(words[3]))
        elif words[0] == "cand":
            assert len(words) == 4
            jobs[-1]["cands"].append(tuple(int(w) for w in words[1:]))
        elif words[0] == "tx":
            assert len(words) == 8
            first, level, a = (int(w) for w in words[1:4])
            e = int(words[6])
            assert e == hc.CCE_LLRS * level and len(words[7]) == e and set(words[7]) <= {"0", "1"}
            assert len(words[5]) == (a + 3) // 4
            jobs[-1]["txs"].append((first, level, a, int(words[4], 16), int(words[5], 16), words[7]))
        elif words[0] == "line":
            assert len(words) == 3 and 0 <= int(words[1]) < 10 and len(words[2]) == 8
            jobs[-1].setdefault("lines", {})[int(words[1])] = int(words[2], 16)
        elif words[0] == "lines":
            # the testbench takes the words of the interface table for the job's Es/N0
            assert words == ["lines", "table"] and jobs[-1]["noise"] is not None
            jobs[-1]["table_lines"] = True
        else:
            assert words == ["end"]
            assert jobs[-1]["noise"] is not None and 1 <= len(jobs[-1]["cands"]) <= 48
    assert line == "end"
    return jobs


def check_tx(tx):
    first, level, a, rnti, payload, bits = tx
    code = hc.code_params(a, level)
    e_bits = np.array([int(ch) for ch in bits])
    a_bits = hc.int_to_payload(payload, a)
    assert np.array_equal(e_bits, hc.encode(a_bits, rnti, level))
    c = sc_decode(e_bits, code)
    assert hc.payload_to_int(c[:a]) == payload
    assert parity(c) ^ parity(hc.crc_attach(c[:a], 0)) == rnti


def generate(case, out):
    subprocess.run([sys.executable, str(HERE / "gen_vectors.py"), str(case), str(out)], check=True)
    return read_vectors(out)


def test_smoke_vector(tmp_path):
    jobs = generate(ROOT / "dv" / "tests" / "cases" / "smoke.case", tmp_path / "smoke.vec")
    assert len(jobs) == 1
    job = jobs[0]
    assert job["rntis"] == [0x4601] and job["noise"] == (0.0, 8.0, 1)
    assert [c[1] for c in job["cands"]] == [1, 2, 4, 8]
    assert len({c[2] for c in job["cands"]}) == 4
    assert [(t[0], t[1], t[2]) for t in job["txs"]] == [(2, 2, 40), (8, 8, 70)]
    for tx in job["txs"]:
        check_tx(tx)


@pytest.mark.parametrize("case", CASES, ids=[c.stem for c in CASES])
def test_case_files(case, tmp_path):
    jobs = generate(case, tmp_path / f"{case.stem}.vec")
    for job in jobs:
        # a case may add DCIs on CCEs no candidate reads, to keep their LLRs non-zero,
        # but every job that sends a DCI has a candidate on at least one of them
        txs = [(first, level, a) for first, level, a, *_ in job["txs"]]
        for first, level, _ in txs:
            assert 0 <= first and first + level <= 256
        if txs:
            assert any(tx in job["cands"] for tx in txs)


def test_expected_case_contents():
    assert len(CASES) >= 10
    noise = read_vectors_text(ROOT / "dv" / "tests" / "cases" / "noise_only.case")
    assert len(noise["cand"]) == 36 and not noise["tx"]
    target = read_vectors_text(ROOT / "dv" / "tests" / "cases" / "target36.case")
    assert len(target["cand"]) == 36 and len(target["tx"]) == 2
    assert {int(c[1]) for c in target["cand"]} == set(hc.LEVELS)
    both = read_vectors_text(ROOT / "dv" / "tests" / "cases" / "48cand.case")
    assert both["job"] == 2 and len(both["cand"]) == 96


def read_vectors_text(path):
    found = dict(job=0, cand=[], tx=[])
    for raw in Path(path).read_text().splitlines():
        words = raw.split("#", 1)[0].split()
        if words and words[0] == "job":
            found["job"] += 1
        elif words and words[0] in ("cand", "tx"):
            found[words[0]].append(words[1:])
    return found


def test_random_mode(tmp_path):
    for seed in (1, 2, 3):
        first = tmp_path / f"r{seed}a.vec"
        second = tmp_path / f"r{seed}b.vec"
        for out in (first, second):
            subprocess.run([sys.executable, str(HERE / "gen_vectors.py"), "--random", str(seed), str(out)], check=True)
        assert first.read_text() == second.read_text()
        jobs = read_vectors(first)
        assert len(jobs) == 1
        for tx in jobs[0]["txs"]:
            check_tx(tx)


@pytest.mark.parametrize(
    "text, message",
    [
        ("seed 1\njob 100 1\nnoise 0 8 1\ncand 0 4 40\ntx 0 4 40 1\ntx 2 2 40 1\n", "overlaps"),
        ("seed 1\njob 100 1\ncand 0 4 40\n", "noise"),
        ("job 100 1\nnoise 0 8 1\ncand 0 4 40\ntx 0 4 40 1\n", "seed"),
        ("seed 1\njob 108 1\nnoise 0 8 1\ncand 0 4 40\n", "aligned"),
        ("seed 1\njob 100 1\nnoise 0 8 1\ncand 0 1 40\ntx 0 1 90 1\n", "no valid code"),
        ("seed 1\njob 100 1\nnoise 0 8 1\ncand 0 1 12\ntx 0 1 12 1 1000\n", "wider"),
        ("seed 1\njob 100 1\nnoise 0 8 1\ncand 0 1 12\nline 4 1 0 0\n", "no line word"),
        ("seed 1\njob 100 1\nnoise 0 8 1\ncand 0 1 12\nline 2 3 0 0\n", "no line word"),
        ("seed 1\njob 100 1\nnoise 0 8 1\ncand 0 1 12\nline 2 1 65536 0\n", "16-bit"),
    ],
)
def test_case_errors(text, message):
    with pytest.raises(gen_vectors.CaseError, match=message):
        gen_vectors.parse(text)
