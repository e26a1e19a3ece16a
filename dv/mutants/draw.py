#!/usr/bin/env python3
"""Draws RTL lines for deliberate test bugs and appends them to the mutant table.

The lines are drawn once with shuf from a fixed random source, half from control
logic and half from datapath logic, and each gets the first operator of the fixed
list that applies to it. Only the files given are drawn from, rows already in the
table are kept as they are and their lines are not drawn again, and new rows take
the next free numbers with no test and ci set to no.
"""
import argparse
import re
import subprocess
from pathlib import Path

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>])", "+"),
    ("true_to_false", r"1'b1", "1'b0"),
    ("false_to_true", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("bitand_to_bitor", r"(?<![&])&(?![&])", "|"),
    ("xor_to_xnor", r"\^", "~^"),
]
CONTROL = re.compile(r"\b(if|case|valid|ready|state|start|done|last|busy|count|full|empty|req)\b|_valid|_ready|_state")
SKIP = re.compile(r"^\s*(//|input|output|import|module|endmodule|parameter|localparam|typedef|assert|assume|cover"
                  r"|logic|wire|genvar|function|for\s*\(|\.|`|end|begin|else\s*begin|default:)")


def candidates(files):
    lines = []
    for path in files:
        text = Path(path).read_text().splitlines()
        in_assert = False
        for number, line in enumerate(text, 1):
            if "ifndef SYNTHESIS" in line:
                in_assert = True
            if in_assert:
                if "endif" in line:
                    in_assert = False
                continue
            if SKIP.match(line) or "property" in line or "i_rst_n" in line or not line.strip():
                continue
            if not any(re.search(p, line.split("//")[0]) for _, p, _ in OPERATORS):
                continue
            lines.append((path, number, line))
    return lines


def shuf(items, count, seed):
    source = f"<(yes {seed})"
    listing = "\n".join(f"{p}:{n}" for p, n, _ in items)
    out = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source={source}"],
                         input=listing, capture_output=True, text=True, check=True).stdout
    keys = out.split()
    index = {f"{p}:{n}": (p, n, line) for p, n, line in items}
    return [index[k] for k in keys]


def mutate(line):
    code, _, comment = line.partition("//")
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return name, new + (("//" + comment) if comment else "")
    raise ValueError(line)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="houting")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    # rows already in the table stay as they are, and their lines are not drawn again
    table = Path(args.table)
    header = "\t".join(["id", "file", "line", "kind", "operator", "old", "new", "test", "ci", "waiver"])
    rows = table.read_text().splitlines() if table.exists() else [header]
    taken = {(f[1], f[5]) for f in (r.split("\t") for r in rows[1:])}
    numbers = [int(r.split("\t", 1)[0][1:]) for r in rows[1:]]

    pool = [c for c in candidates(args.files) if (c[0], c[2].strip()) not in taken]
    control = [c for c in pool if CONTROL.search(c[2])]
    data = [c for c in pool if not CONTROL.search(c[2])]
    drawn = shuf(control, args.count // 2, args.seed) + shuf(data, args.count - args.count // 2, args.seed)

    start = max(numbers, default=0) + 1
    for offset, (path, number, line) in enumerate(drawn):
        operator, new = mutate(line)
        kind = "control" if (path, number, line) in control else "data"
        rows.append("\t".join([f"M{start + offset:02d}", path, str(number), kind, operator,
                               line.strip(), new.strip(), "-", "no", ""]))
    table.write_text("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
