import contextlib
import io
import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
VENV_PYTHON = Path(os.environ.get("SIONNA_PYTHON", ROOT / "build" / "vectors" / "venv" / "bin" / "python"))
SIONNA_VERSION = "2.2.0"

# torch and sionna live in their own venv, so rerun there when the caller's python lacks them
try:
    import torch
    import sionna
    from sionna.phy.fec.polar import Polar5GEncoder
    from sionna.phy.fec.polar.utils import generate_5g_ranking as sionna_ranking
except ImportError as missing:
    if os.environ.get("HT_SIONNA_REEXEC") != "1" and VENV_PYTHON.exists():
        os.environ["HT_SIONNA_REEXEC"] = "1"
        os.execv(str(VENV_PYTHON), [str(VENV_PYTHON), str(Path(__file__).resolve()), *sys.argv[1:]])
    sys.exit(
        f"compare_sionna: cannot import sionna ({missing}). Install it with\n"
        f"  python3 -m venv {VENV_PYTHON.parent.parent}\n"
        f"  {VENV_PYTHON.parent / 'pip'} install sionna-no-rt=={SIONNA_VERSION} -r {HERE / 'requirements.txt'}"
    )

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode

sys.path.insert(0, str(HERE))
import ht_code as hc

E_MIN = 25
E_MAX = 576


def sionna_prefrozen(code):
    # the two departures read in sionna's set-up: the punctured positions come from the
    # interleaver of length 32 ceil((N - E) / 32) and the extra freezing stops one short
    n, e = code.n, code.e
    if code.mode == hc.PUNCTURE:
        short = 32 * -(-(n - e) // 32)
        pattern = hc.subblock_pattern(short)
        low = -((2 * e - 3 * n) // 4) if 4 * e >= 3 * n else -((4 * e - 9 * n) // 16)
        return frozenset(pattern[: n - e]) | frozenset(range(low - 1))
    return hc.prefrozen(code)


def frozen_from(code, blocked):
    free = [q for q in hc.reliability(code.n) if q not in blocked]
    info = set(free[len(free) - code.k :])
    return frozenset(range(code.n)) - info


def spec_frozen(code):
    return frozenset(np.flatnonzero(hc.frozen_mask(code)).tolist())


def grid():
    points = set()
    a_all = range(hc.A_MIN, hc.A_MAX + 1)

    def add(a, e):
        if E_MIN <= e <= E_MAX and a + hc.CRC_LEN <= e:
            points.add((a, e))

    for n in (64, 128, 256, 512):
        for e in list(range(3 * n // 4 - 4, 3 * n // 4 + 5)) + list(range(n - 3, n + 4)):
            for a in a_all:
                add(a, e)

    # mother code size steps at E = 9/8 2^(c-1)
    for step in (72, 144, 288, 576):
        for e in range(step - 1, step + 2):
            for a in a_all:
                add(a, e)

    # puncturing against shortening at K/E = 7/16
    for a in a_all:
        e0 = -(-16 * (a + hc.CRC_LEN) // 7)
        for e in range(e0 - 3, e0 + 4):
            add(a, e)

    for a in (12, 23, 40, 70, 96):
        for e in range(E_MIN, E_MAX + 1):
            add(a, e)

    for level in hc.LEVELS:
        for a in a_all:
            add(a, hc.CCE_LLRS * level)

    return sorted(points, key=lambda p: (p[1], p[0]))


def sionna_encoder(a, e):
    text = io.StringIO()
    with contextlib.redirect_stdout(text):
        encoder = Polar5GEncoder(a, e, channel_type="downlink", verbose=True, device="cpu")
    log = text.getvalue()
    if "puncturing" in log:
        mode = hc.PUNCTURE
    elif "shortening" in log:
        mode = hc.SHORTEN
    elif "repetition" in log:
        mode = hc.REPEAT
    else:
        mode = None
    return encoder, mode


def main():
    torch.set_num_threads(1)
    if sionna.__version__ != SIONNA_VERSION:
        sys.exit(f"compare_sionna: sionna {sionna.__version__} found, {SIONNA_VERSION} expected")

    rng = np.random.default_rng(5)
    points = grid()
    counts = dict(n=0, mode=0, index=0, interleaver=0, crc=0, codeword=0, frozen=0, model=0)
    counts.update(prefrozen=0, short_pattern=0, extra_end=0, reliability=0)
    for n in (32, 64, 128, 256, 512):
        order, _ = sionna_ranking(0, n, sort=False)
        if tuple(int(q) for q in order) != hc.reliability(n):
            counts["reliability"] += 1
    level_differ = []
    rows = []
    for a, e in points:
        code = hc.code_for(a, e)
        encoder, mode = sionna_encoder(a, e)
        if encoder.n_polar != code.n:
            counts["n"] += 1
            rows.append(f"{a:3d} {e:4d} N {code.n} against {encoder.n_polar}")
            continue
        if mode != code.mode:
            counts["mode"] += 1
            rows.append(f"{a:3d} {e:4d} mode {hc.MODE_NAMES[code.mode]} against {mode}")
            continue

        index = np.array(hc.subblock_pattern(code.n))[hc.select_index(code)]
        if not np.array_equal(index, encoder._ind_rate_matching.astype(int)):
            counts["index"] += 1
        if not np.array_equal(np.array(hc.interleaver(code.k)), encoder._ind_input_int):
            counts["interleaver"] += 1

        blocked = hc.prefrozen(code)
        if blocked != sionna_prefrozen(code):
            counts["prefrozen"] += 1
            punctured = frozenset(hc.subblock_pattern(code.n)[: code.n - code.e])
            short = 32 * -(-(code.n - code.e) // 32)
            if punctured != frozenset(hc.subblock_pattern(short)[: code.n - code.e]):
                counts["short_pattern"] += 1
            if blocked - sionna_prefrozen(code) - punctured:
                counts["extra_end"] += 1

        ours = spec_frozen(code)
        theirs = frozenset(int(q) for q in encoder.frozen_pos)
        if frozen_from(code, sionna_prefrozen(code)) != theirs:
            counts["model"] += 1
        if ours != theirs:
            counts["frozen"] += 1
            wider = sorted(ours - theirs)
            narrower = sorted(theirs - ours)
            rows.append(
                f"{a:3d} {e:4d} N {code.n} {hc.MODE_NAMES[code.mode]:<11} "
                f"frozen here only {wider} in sionna only {narrower}"
            )
            if e % hc.CCE_LLRS == 0 and e // hc.CCE_LLRS in hc.LEVELS:
                level_differ.append((a, e))
            continue

        # same code, so the codewords must agree once sionna's plain CRC is used
        a_bits = rng.integers(0, 2, a)
        with torch.no_grad():
            word = encoder(torch.tensor(a_bits[None, :], dtype=torch.float32)).numpy()[0].astype(int)
            parity = encoder.enc_crc(torch.tensor(a_bits[None, :], dtype=torch.float32)).numpy()[0].astype(int)
        c = nrCRCEncode(a_bits, "24C")[:, 0].astype(int)
        if not np.array_equal(parity, c):
            counts["crc"] += 1
        expected = hc.rate_match(hc.polar_transform(hc.place(c, code)), code)
        if not np.array_equal(word, expected):
            counts["codeword"] += 1

    levels_seen = sorted({e // hc.CCE_LLRS for _, e in points if e % hc.CCE_LLRS == 0})
    print(f"sionna-no-rt {sionna.__version__}, torch {torch.__version__}")
    print(f"points compared: {len(points)} (A {hc.A_MIN} to {hc.A_MAX}, E {E_MIN} to {E_MAX})")
    print(f"levels inside sionna's downlink range: {[lv for lv in hc.LEVELS if lv in levels_seen]}")
    for row in rows:
        print("  " + row)
    print(f"reliability sequence differs (N 32 to 512): {counts['reliability']}")
    print(f"N differs: {counts['n']}")
    print(f"mode differs: {counts['mode']}")
    print(f"rate-matching index differs: {counts['index']}")
    print(f"input interleaver differs: {counts['interleaver']}")
    print(f"plain CRC24C differs: {counts['crc']}")
    print(f"codeword differs where the frozen sets agree: {counts['codeword']}")
    print(f"pre-frozen set differs: {counts['prefrozen']}")
    print(f"  punctured positions differ (interleaver of length 32 ceil((N-E)/32)): {counts['short_pattern']}")
    print(f"  extra freezing ends one position lower: {counts['extra_end']}")
    print(f"frozen set differs: {counts['frozen']}")
    print(f"sionna frozen set not reproduced by the reading of its set-up: {counts['model']}")
    print(f"level codes with a different frozen set: {level_differ}")

    failures = sum(
        counts[key] for key in ("reliability", "n", "mode", "index", "interleaver", "crc", "codeword", "model")
    )
    if failures:
        print(f"compare_sionna: FAIL, {failures} unexplained differences")
        return 1
    print("compare_sionna: PASS, every difference comes from the two departures of sionna's set-up")
    return 0


if __name__ == "__main__":
    sys.exit(main())
