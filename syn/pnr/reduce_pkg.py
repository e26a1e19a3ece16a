#!/usr/bin/env python3
"""Write a copy of rtl/ht_pkg.sv with the reduced sizes used for layout, and a file list that reads it."""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# LIST stays at 8, so the sort, the CRC checks and the path lanes keep their widths. ht_frozen
# takes the positions below NMAX from the 512-entry reliability sequence, in sequence order.
# NMAX 128 is the smallest size that still takes a level-1 code (N = 128 for every K from 36 at
# E = 108), and PE 8 keeps the 16 bank rows of the reduced size.
SIZES = {
    "reduced": [
        ("parameter int PE = 64;", "parameter int PE = 16;"),
        ("parameter int NMAX = 512;", "parameter int NMAX = 256;"),
    ],
    "small": [
        ("parameter int PE = 64;", "parameter int PE = 8;"),
        ("parameter int NMAX = 512;", "parameter int NMAX = 128;"),
    ],
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--size", required=True, choices=sorted(SIZES))
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--files", type=Path, required=True)
    args = parser.parse_args()

    text = (ROOT / "rtl" / "ht_pkg.sv").read_text()
    for old, new in SIZES[args.size]:
        if text.count(old) != 1:
            print(f"package line not found once: {old}")
            return 1
        text = text.replace(old, new)
    files = [str(args.out.resolve())]
    for line in (ROOT / "rtl" / "ht.f").read_text().split():
        if line != "rtl/ht_pkg.sv":
            files.append(str(ROOT / line))

    # rewritten only on a change, so that make sees an unchanged netlist as up to date
    for path, content in ((args.out, text), (args.files, "\n".join(files) + "\n")):
        path.parent.mkdir(parents=True, exist_ok=True)
        if not path.is_file() or path.read_text() != content:
            path.write_text(content)
    return 0


if __name__ == "__main__":
    sys.exit(main())
