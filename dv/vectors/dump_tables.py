import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ht_code as hc


def table_line(a, level, n_log_max=hc.N_LOG_MAX):
    code = hc.code_params(a, level, n_log_max)
    nmax = 1 << n_log_max
    frozen = (1 << nmax) - 1
    for position in hc.info_positions(code):
        frozen &= ~(1 << position)
    roles = ",".join(str(p) for p in hc.interleaver(code.k))
    return f"{a} {level} {code.n_log} {code.mode} {hc.crc_init(a):06x} {frozen:0{nmax // 4}x} {roles}"


def table_lines(n_log_max=hc.N_LOG_MAX):
    return [
        table_line(a, level, n_log_max)
        for a in range(hc.A_MIN, hc.A_MAX + 1)
        for level in hc.LEVELS
        if hc.code_valid(a, level)
    ]


# NMAX of a package copy with reduced sizes; the mother code is then limited to NMAX, as in the rtl
def package_n_log_max(path):
    found = re.findall(r"^\s*parameter int NMAX = (\d+);", path.read_text(), re.M)
    if len(found) != 1:
        sys.exit(f"{path} has no single NMAX line")
    nmax = int(found[0])
    if nmax & (nmax - 1) or not 1 << hc.N_LOG_MIN <= nmax <= hc.NMAX:
        sys.exit(f"{path}: NMAX {nmax} is not a power of two from {1 << hc.N_LOG_MIN} to {hc.NMAX}")
    return nmax.bit_length() - 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    parser.add_argument("--package", type=Path, help="package copy whose NMAX limits the codes")
    args = parser.parse_args()
    n_log_max = hc.N_LOG_MAX if args.package is None else package_n_log_max(args.package)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(table_lines(n_log_max)) + "\n")


if __name__ == "__main__":
    main()
