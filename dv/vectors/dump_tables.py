import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ht_code as hc


def table_line(a, level):
    code = hc.code_params(a, level)
    frozen = (1 << hc.NMAX) - 1
    for position in hc.info_positions(code):
        frozen &= ~(1 << position)
    roles = ",".join(str(p) for p in hc.interleaver(code.k))
    return f"{a} {level} {code.n_log} {code.mode} {hc.crc_init(a):06x} {frozen:0{hc.NMAX // 4}x} {roles}"


def table_lines():
    return [
        table_line(a, level)
        for a in range(hc.A_MIN, hc.A_MAX + 1)
        for level in hc.LEVELS
        if hc.code_valid(a, level)
    ]


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: dump_tables.py OUT")
    out = Path(sys.argv[1])
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(table_lines()) + "\n")


if __name__ == "__main__":
    main()
