#!/usr/bin/env python3
"""Use of every clock gate over a VCD of the RTL: the clock edges that each gate lets through, and
those in which a flop behind it takes a new value. The flops of each gate are found in the
flattened Yosys netlist of make elab by the gate output on their clock pin."""
import argparse
import json
import re
import sys
from collections import defaultdict

FLOP_TYPES = ("$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce", "$aldff",
              "$aldffe", "$dffsr", "$dffsre")


def gate_flops(path):
    """gate path -> {flop net name: flop bit count}"""
    design = json.load(open(path))
    top = next(m for m in design["modules"].values() if m.get("attributes", {}).get("top"))
    gates = {}
    for name, cell in top["cells"].items():
        if cell["type"] == "OPENROAD_CLKGATE":
            gates[cell["connections"]["GCK"][0]] = name.rsplit(".", 1)[0]
    # every flop bit is named by the narrowest net that holds it, so that a net never spans two gates
    names = {}
    for name, net in top["netnames"].items():
        if "$" in name:
            continue
        rank = (len(net["bits"]), -len(name))
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int) and (bit not in names or rank < names[bit][0]):
                names[bit] = (rank, name, index)
    names = {bit: (name, index) for bit, (rank, name, index) in names.items()}
    flops = defaultdict(lambda: defaultdict(int))
    unnamed = defaultdict(int)
    for cell in top["cells"].values():
        if cell["type"] not in FLOP_TYPES:
            continue
        gate = gates.get(cell["connections"]["CLK"][0])
        if gate is None:
            continue
        for bit in cell["connections"]["Q"]:
            if bit in names:
                name, index = names[bit]
                flops[gate][name] |= 1 << index
            else:
                unnamed[gate] += 1
    for gate in gates.values():
        flops.setdefault(gate, defaultdict(int))
    return flops, unnamed


def vcd_scan(path, prefix, wanted):
    """ids of the wanted names, the elements of unpacked arrays under the name of the array, and the
    file positioned at the first value change"""
    ids = {}
    elements = defaultdict(list)
    scope = []
    handle = open(path, "r", buffering=1 << 22)
    for line in handle:
        line = line.lstrip()
        if line.startswith("$scope"):
            scope.append(line.split()[2])
        elif line.startswith("$upscope"):
            scope.pop()
        elif line.startswith("$var"):
            parts = line.split()
            full = ".".join(scope + [parts[4]])
            if full.startswith(prefix):
                full = full[len(prefix):]
                if full in wanted:
                    ids.setdefault(full, parts[3])
                array = re.match(r"(.*)\[\d+\]$", full)
                if array and array.group(1) in wanted:
                    elements[array.group(1)].append(parts[3])
        elif line.startswith("$enddefinitions"):
            break
    return ids, elements, handle


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--json", required=True, help="flattened netlist of make elab")
    parser.add_argument("--vcd", required=True)
    parser.add_argument("--prefix", default="ht_tb.u_dut.")
    args = parser.parse_args()

    flops, unnamed = gate_flops(args.json)
    wanted = {"i_clk"} | {f"{gate}.o_gclk" for gate in flops}
    for gate, nets in flops.items():
        wanted.update(nets)
    params = {f"{gate}.FLOPS" for gate in flops}
    ids, elements, handle = vcd_scan(args.vcd, args.prefix, wanted | params)
    missing = sorted(w for w in wanted if w not in ids and w not in elements)
    if missing:
        print(f"{len(missing)} signals not in the VCD, for example:")
        for name in missing[:20]:
            print(f"  {name}")
        return 1

    clock_of = {ids[f"{gate}.o_gclk"]: gate for gate in flops}
    clock_of[ids["i_clk"]] = None
    param_of = defaultdict(list)
    for param in params:
        if param in ids:
            param_of[ids[param]].append(param.rsplit(".", 1)[0])
    declared = {}
    flop_of = defaultdict(list)
    for gate, nets in flops.items():
        for net, mask in nets.items():
            if net in ids:
                flop_of[ids[net]].append((gate, mask))
            else:
                for code in elements[net]:
                    flop_of[code].append((gate, -1))
    value = {}
    enabled = defaultdict(int)
    changed = defaultdict(int)
    toggled = defaultdict(int)
    stray = defaultdict(int)
    rose = set()
    touched = set()
    first = None
    last = None

    def close():
        for gate in rose:
            enabled[gate] += 1
        for gate in touched:
            if gate in rose:
                changed[gate] += 1
            else:
                stray[gate] += 1

    for line in handle:
        head = line[0]
        if head == "#":
            if first is not None:
                close()
            rose.clear()
            touched.clear()
            last = int(line[1:])
            if first is None:
                first = last
            continue
        if head in "01xz":
            code = line[1:].rstrip("\n")
            bits = head
        elif head == "b":
            bits, code = line[1:].split()
        else:
            continue
        if code in clock_of:
            if bits == "1" and value.get(code) == "0":
                rose.add(clock_of[code])
        elif code in flop_of:
            old = value.get(code)
            if old is not None and old != bits:
                if "x" in old or "x" in bits:
                    touched.update(gate for gate, mask in flop_of[code])
                else:
                    diff = int(old, 2) ^ int(bits, 2)
                    for gate, mask in flop_of[code]:
                        if diff & mask:
                            touched.add(gate)
                            toggled[gate] += bin(diff & mask).count("1")
        else:
            if code in param_of and "x" not in bits:
                for gate in param_of[code]:
                    declared[gate] = int(bits, 2)
            continue
        value[code] = bits
    close()

    rows = []
    for gate, nets in flops.items():
        count = declared.get(gate, sum(bin(m).count("1") for m in nets.values()) + unnamed[gate])
        rows.append((count * (enabled[gate] - changed[gate]), gate, count))
        if gate not in declared:
            print(f"{gate}: no FLOPS in the VCD, {count} flops of the netlist taken")
    rows.sort(reverse=True)
    # flop edges: flops times the edges a gate let through, or the edges in which one of its flops
    # took a new value; toggles count the flops that took a new value, edge by edge
    print(f"window {first} to {last}, {enabled[None]} clock edges")
    print("gate flops enabled changed wasted_flop_edges toggles")
    for waste, gate, count in rows:
        print(f"{gate} {count} {enabled[gate]} {changed[gate]} {waste} {toggled[gate]}")

    groups = defaultdict(lambda: [0, 0, 0, 0, 0])
    for waste, gate, count in rows:
        group = groups[re.sub(r"\[\d+\]", "[]", gate)]
        group[0] += 1
        group[1] += count
        group[2] += count * enabled[gate]
        group[3] += count * changed[gate]
        group[4] += toggled[gate]
    print()
    print("group gates flops enabled_flop_edges changed_flop_edges toggles")
    for name, group in sorted(groups.items(), key=lambda item: -item[1][2]):
        print(name, *group)
    print("all", *[sum(group[i] for group in groups.values()) for i in range(5)])

    strays = sorted(gate for gate in stray if gate is not None)
    if strays:
        print(f"{len(strays)} gates with flops that changed on an edge the gate did not let through:")
        for gate in strays[:20]:
            print(f"  {gate} {stray[gate]}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
