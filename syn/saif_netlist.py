#!/usr/bin/env python3
"""Rewrite the RTL activity of a Verilator SAIF in terms of the synthesized netlist.

The netlist is flat, so OpenSTA's read_saif finds only top-level ports by net name. The output
and clock pin of every flop, the output of every clock gate and the read data of every macro are
therefore written as pins of their own cell instance, with the toggle count of the RTL signal of
the same name.
"""

import argparse
import re
import sys
from collections import Counter

CELL_RE = re.compile(r"^\s+(\w+)\s+(\\\S+|\w+)\s*\($")
PIN_RE = re.compile(r"\.(\w+)\((.*)\)")
NET_RE = re.compile(r"^\s*\((\S+) \(T0 (\d+)\) \(T1 (\d+)\).*\(TC (\d+)\)\)\s*$")
OPEN_RE = re.compile(r"^SAIF open at cycle (\d+) time (\d+),")
CLOSE_RE = re.compile(r"^SAIF close at cycle (\d+) time (\d+), .*, (\d+) cycles, (\d+) errors$")
# the RAM wrapper reads from a macro in synthesis and from flops in simulation
RAM_RE = re.compile(r"\.g_ram_256x\d+\.rdata\[")
INDEX_RE = re.compile(r"^(.*?)((?:\[\d+\])+)$")
PORT_RE = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")

# cell pins taken from the RTL, by cell name prefix; a flop's clock pin gets the toggles of its
# gated clock net
OUTPUT_PINS = {"DFF": ["Q", "CLK"], "ICG": ["GCLK"], "fakeram": None}


def plain(name):
    name = name.strip()
    return name[1:] if name.startswith("\\") else name


def read_rtl_saif(path, scope):
    """Activity of every RTL bit below scope, keyed by flattened name, and the file duration."""
    activity = {}
    stack = []
    kinds = []
    duration = None
    depth = None
    with open(path) as saif:
        for line in saif:
            match = NET_RE.match(line)
            if match:
                if depth is not None and len(stack) >= depth:
                    name = ".".join(stack[depth:] + [match.group(1).replace("\\", "")])
                    activity[name] = (int(match.group(3)), int(match.group(4)))
                continue
            text = line.strip()
            if text.startswith("(INSTANCE "):
                stack.append(text.split()[1])
                kinds.append("instance")
                if depth is None and "/".join(stack) == scope:
                    depth = len(stack)
            elif text == "(NET":
                kinds.append("net")
            elif text.startswith("(DURATION "):
                duration = int(text.split()[1].rstrip(")"))
            elif text == ")":
                if kinds and kinds.pop() == "instance":
                    stack.pop()
                    if depth is not None and len(stack) < depth:
                        depth = None
    return activity, duration


def read_netlist(path, top):
    """Cells whose outputs are annotated, and the top-level input ports."""
    cells = []
    inputs = []
    in_top = False
    cell = None
    with open(path) as netlist:
        for line in netlist:
            if cell is not None:
                for pin, net in PIN_RE.findall(line):
                    net = net.strip()
                    if net.startswith("{"):
                        bits = net.strip("{} ").split(",")
                        for index, bit in enumerate(reversed(bits)):
                            cell[2][f"{pin}[{index}]"] = plain(bit)
                    else:
                        cell[2][pin] = plain(net)
                if line.strip() == ");":
                    cells.append(cell)
                    cell = None
                continue
            if line.startswith("module "):
                in_top = line.split()[1].split("(")[0] == top
                continue
            if not in_top:
                continue
            port = PORT_RE.match(line)
            if port:
                if port.group(1) == "input":
                    name = plain(port.group(4))
                    if port.group(2) is None:
                        inputs.append(name)
                    else:
                        high, low = int(port.group(2)), int(port.group(3))
                        step = 1 if high >= low else -1
                        inputs += [f"{name}[{i}]" for i in range(low, high + step, step)]
                continue
            header = CELL_RE.match(line)
            if header and any(header.group(1).startswith(p) for p in OUTPUT_PINS):
                cell = (header.group(1), plain(header.group(2)), {})
    return cells, inputs


class RtlNames:
    """Widths of the RTL registers, to spot state registers that synthesis re-encoded and to find
    the bit of an unpacked array that synthesis flattened into one vector."""

    def __init__(self, activity):
        self.width = Counter()
        self.sizes = {}
        for name in activity:
            match = INDEX_RE.match(name)
            if not match:
                continue
            indices = [int(i) for i in re.findall(r"\d+", match.group(2))]
            if len(indices) == 1:
                self.width[match.group(1)] += 1
                continue
            sizes = self.sizes.setdefault(match.group(1), [0] * len(indices))
            if len(sizes) == len(indices):
                for position, index in enumerate(indices):
                    sizes[position] = max(sizes[position], index + 1)

    def flattened(self, name):
        """RTL bit of name[k], with element [0] of every unpacked dimension at the top."""
        match = INDEX_RE.match(name)
        if not match or match.group(1) not in self.sizes:
            return None
        indices = [int(i) for i in re.findall(r"\d+", match.group(2))]
        if len(indices) != 1:
            return None
        sizes = self.sizes[match.group(1)]
        rest, bit = divmod(indices[0], sizes[-1])
        position = [bit]
        for size in reversed(sizes[:-1]):
            rest, index = divmod(rest, size)
            position.insert(0, size - 1 - index)
        if rest:
            return None
        return match.group(1) + "".join(f"[{i}]" for i in position)


def recoded(cells, names):
    """Flop registers with more bits in the netlist than in the RTL, such as one-hot states."""
    width = Counter()
    for kind, instance, _ in cells:
        match = INDEX_RE.match(instance.split("$")[0]) if kind.startswith("DFF") else None
        if match and match.group(2).count("[") == 1:
            index = int(match.group(2)[1:-1])
            width[match.group(1)] = max(width[match.group(1)], index + 1)
    return {base for base, bits in width.items() if base in names.width and bits > names.width[base]}


def read_window(path):
    """Cycles and times at which the testbench opened the dump and ended the run."""
    window = {}
    with open(path) as log:
        for line in log:
            match = OPEN_RE.match(line)
            if match:
                window["open_cycle"], window["open_time"] = int(match.group(1)), int(match.group(2))
            match = CLOSE_RE.match(line)
            if match:
                window["close_cycle"], window["close_time"] = int(match.group(1)), int(match.group(2))
                window["job_cycles"], errors = int(match.group(3)), int(match.group(4))
                if errors:
                    sys.exit(f"{path}: {errors} testbench errors before the end of the job")
    if len(window) != 5:
        sys.exit(f"{path}: no SAIF open and close lines")
    return window


def saif_id(name):
    return re.sub(r"([^A-Za-z0-9_$\[\].])", r"\\\1", name)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl-saif", required=True)
    parser.add_argument("--scope", required=True, help="RTL scope of the design, / separated")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--log", required=True, help="simulation log with the SAIF window lines")
    parser.add_argument("--period", required=True, type=float, help="clock period in ps")
    parser.add_argument("--out", required=True)
    parser.add_argument("--unmatched", required=True)
    args = parser.parse_args()

    window = read_window(args.log)
    activity, duration = read_rtl_saif(args.rtl_saif, args.scope)
    if not activity:
        sys.exit(f"no nets below {args.scope} in {args.rtl_saif}")
    # Verilator 5.052 writes the time from zero, not from the $dumpvars call
    if duration not in (window["close_time"], window["close_time"] - window["open_time"]):
        sys.exit(f"DURATION {duration} of {args.rtl_saif} does not match the window in {args.log}")
    window_time = window["close_time"] - window["open_time"]
    window_cycles = window["close_cycle"] - window["open_cycle"]
    cells, inputs = read_netlist(args.netlist, args.top)
    if not cells:
        sys.exit(f"no flip-flop, clock gate or macro in module {args.top} of {args.netlist}")
    names = RtlNames(activity)
    skipped = recoded(cells, names)

    # times in the netlist file are picoseconds of the real clock
    sim_period = window_time / window_cycles
    scale = args.period / sim_period
    total = round(window_time * scale)

    def entry(pin, rtl_name):
        high, toggles = activity[rtl_name]
        high = min(round(high * scale), total)
        return f"({saif_id(pin)} (T0 {total - high}) (T1 {high}) (TC {toggles}))"

    matched = Counter()
    missed = Counter()
    clock_toggles = 0
    unmatched = []
    lines = []
    for kind, instance, pins in cells:
        prefix = next(p for p in OUTPUT_PINS if kind.startswith(p))
        outputs = OUTPUT_PINS[prefix] or [p for p in pins if p.startswith("rd_out")]
        found = []
        for pin in outputs:
            net = pins.get(pin)
            if net is None:
                continue
            group = f"{prefix} {pin.split('[')[0]}"
            candidates = [net]
            if prefix == "DFF" and pin == "Q":
                register = instance.split("$")[0]
                match = INDEX_RE.match(register)
                if match and match.group(1) in skipped:
                    missed["DFF Q, re-encoded by synthesis"] += 1
                    continue
                candidates += [register, names.flattened(register)]
            if prefix == "fakeram":
                candidates.append(RAM_RE.sub(".g_ram_flops.rdata_r[", net))
            name = next((c for c in candidates if c in activity), None)
            if name is None:
                unmatched.append(f"{instance}/{pin} {net}")
                missed[group] += 1
                continue
            found.append(entry(pin, name))
            matched[group] += 1
            if group == "DFF CLK":
                clock_toggles += activity[name][1]
        if found:
            lines.append(f"  (INSTANCE {saif_id(instance)}\n    (NET {' '.join(found)}))")
    port_lines = []
    for port in inputs:
        if port in activity:
            port_lines.append("    " + entry(port, port))
            matched["input port"] += 1
        else:
            missed["input port"] += 1
            unmatched.append(f"{port} (input port)")

    with open(args.out, "w") as out:
        out.write('(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n')
        out.write(f'(DESIGN "{args.top}")\n(DIVIDER / )\n(TIMESCALE 1 ps)\n(DURATION {total})\n')
        out.write(f"(INSTANCE {args.top}\n")
        if port_lines:
            out.write("  (NET\n" + "\n".join(port_lines) + ")\n")
        out.write("\n".join(lines) + ")\n)\n")
    with open(args.unmatched, "w") as out:
        out.write("\n".join(unmatched) + ("\n" if unmatched else ""))

    print(f"re-encoded registers left to OpenSTA: {', '.join(sorted(skipped)) or 'none'}")
    for group in sorted(set(matched) | set(missed)):
        print(f"{group}: {matched[group]} matched, {missed[group]} without RTL activity")
    if matched["DFF CLK"]:
        clocked = clock_toggles / 2 / window_cycles / matched["DFF CLK"]
        print(f"flops clocked per cycle, mean over the window: {100 * clocked:.2f}%")
    print(f"window of {window_cycles} cycles from cycle {window['open_cycle']}, scaled to {total} ps")
    print(f"job cycles {window['job_cycles']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
