#!/usr/bin/env python3
"""Reports undriven and multiply driven bits of a flattened Yosys JSON netlist."""
import json
import sys
from collections import Counter


def dont_care(cell, port):
    """x on a multiplexer data input or on the clock of an asynchronous memory read"""
    if cell["type"] in ("$mux", "$pmux", "$bmux") and port in ("A", "B"):
        return True
    if cell["type"].startswith("$memrd") and port == "CLK":
        return not int(str(cell["parameters"].get("CLK_ENABLE", "0")), 2)
    return False


def main(path):
    design = json.load(open(path))
    tops = [m for m in design["modules"].values() if m.get("attributes", {}).get("top")]
    if len(tops) != 1:
        print(f"{path}: expected one top module, found {len(tops)}")
        return 1
    top = tops[0]
    drivers = Counter()
    users = set()
    undefined = []
    for port_name, port in top["ports"].items():
        bits = [b for b in port["bits"] if isinstance(b, int)]
        if "x" in port["bits"]:
            undefined.append(f"output port {port_name}")
        if port["direction"] == "input":
            drivers.update(bits)
        else:
            users.update(bits)
    for name, cell in top["cells"].items():
        directions = cell.get("port_directions")
        if directions is None:
            print(f"{path}: cell {name} of type {cell['type']} has no port directions")
            return 1
        for port, bits in cell["connections"].items():
            if directions[port] != "output" and "x" in bits and not dont_care(cell, port):
                undefined.append(f"{name}.{port} ({cell['type']})")
            bits = [b for b in bits if isinstance(b, int)]
            if directions[port] == "output":
                drivers.update(bits)
            else:
                users.update(bits)
    names = {}
    for name, net in top["netnames"].items():
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int):
                names.setdefault(bit, f"{name}[{index}]")
    undriven = sorted(names.get(b, str(b)) for b in users if drivers[b] == 0)
    multiple = sorted(names.get(b, str(b)) for b, n in drivers.items() if n > 1)
    for label, bits in (("undriven", undriven), ("multiply driven", multiple),
                        ("undefined (undriven or x) inputs of", sorted(undefined))):
        if bits:
            print(f"{path}: {len(bits)} {label}, for example:")
            for bit in bits[:20]:
                print(f"  {bit}")
    if undriven or multiple or undefined:
        return 1
    print(f"{path}: no undriven or multiply driven bits")
    return 0


if __name__ == "__main__":
    sys.exit(max(main(p) for p in sys.argv[1:]))
