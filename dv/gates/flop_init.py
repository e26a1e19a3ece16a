#!/usr/bin/env python3

import argparse
import random
import re
from pathlib import Path

# instances of ASAP7 flip-flops in a flat netlist, as "DFFHQNx1_ASAP7_75t_R name ("
INSTANCE = re.compile(r"^\s*(DFF\w+_ASAP7_75t_R)\s+(\\\S+\s|\w+)\s*\(", re.M)
BACKSLASH = "\\"


# escaped names end in a space
def reference(scope, name):
    if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name):
        return f"{scope}.{name}"
    return f"{scope}.\\{name.lstrip(BACKSLASH)} "


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("out", type=Path)
    parser.add_argument("--scope", default="ht_gates_tb.u_dut")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    flops = [name.strip() for _, name in INSTANCE.findall(args.netlist.read_text())]
    if not flops:
        raise SystemExit(f"no flip-flops found in {args.netlist}")
    rng = random.Random(args.seed)
    values = [rng.randrange(2) for _ in flops]

    # force each D input across the first rising edge, then hand it back to its driver
    lines = [f"// written by dv/gates/flop_init.py from {args.netlist.name}, seed {args.seed}"]
    lines.append("initial begin")
    for name, value in zip(flops, values):
        lines.append(f"  force {reference(args.scope, name)}.D = 1'b{value};")
    lines.append("  @(posedge clk);")
    lines.append("  #0.1;")
    for name in flops:
        lines.append(f"  release {reference(args.scope, name)}.D;")
    lines.append("end")
    args.out.write_text("\n".join(lines) + "\n")
    print(f"{len(flops)} flip-flops set at random, seed {args.seed}")


if __name__ == "__main__":
    main()
