#!/usr/bin/env python3
"""Reports undriven and multiply driven bits of a flattened Yosys JSON netlist, and outputs
that must leave a register but do not."""
import json
import re
import sys
from collections import Counter

# output port and the one input that may gate its register
REGISTERED_OUTPUTS = {"o_irq": "i_rst_n"}
REGISTER = re.compile(r"^\$_?(a|al|s)?dff", re.I)
AND_GATES = ("$and", "$logic_and", "$_AND_")


def dont_care(cell, port):
    """x on a multiplexer data input or on the clock of an asynchronous memory read"""
    if cell["type"] in ("$mux", "$pmux", "$bmux") and port in ("A", "B"):
        return True
    if cell["type"].startswith("$memrd") and port == "CLK":
        return not int(str(cell["parameters"].get("CLK_ENABLE", "0")), 2)
    return False


def registered_output(top, port_name, gate_name):
    """the port bit must be a register output, or the AND of the gate input and one"""
    port = top["ports"].get(port_name)
    gate = top["ports"].get(gate_name)
    if port is None or gate is None or len(port["bits"]) != 1 or len(gate["bits"]) != 1:
        return f"{port_name} and {gate_name} must be one-bit ports of the top module"
    drivers = {}
    for name, cell in top["cells"].items():
        for pin, bits in cell["connections"].items():
            if cell["port_directions"][pin] == "output":
                drivers.update((bit, (name, cell)) for bit in bits)

    def source(bit):
        if bit == gate["bits"][0]:
            return gate_name
        if bit not in drivers:
            return f"constant {bit}" if isinstance(bit, str) else "an undriven net"
        return describe(*drivers[bit])

    def describe(name, cell):
        place = re.match(r"[^|:]+:\d+", cell.get("attributes", {}).get("src", ""))
        return f"{cell['type']} cell {name}" + (f" ({place.group(0)})" if place else "")

    def is_register(bit):
        return bit in drivers and REGISTER.match(drivers[bit][1]["type"]) is not None

    bit = port["bits"][0]
    if is_register(bit):
        return None
    if bit not in drivers:
        return f"{port_name} is driven by {source(bit)}"
    name, cell = drivers[bit]
    pins = cell["connections"]
    inputs = []
    if cell["type"] in AND_GATES:
        inputs = pins["A"] + pins["B"]
    elif cell["type"] == "$mux" and pins["A"] == ["0"]:
        inputs = pins["S"] + pins["B"]
    if len(inputs) == 2 and gate["bits"][0] in inputs:
        other = inputs[1 - inputs.index(gate["bits"][0])]
        if is_register(other):
            return None
    found = f" of {' and '.join(map(source, inputs))}" if inputs else ""
    return (f"{port_name} is driven by {describe(name, cell)}{found}, not by a register alone "
            f"or ANDed with {gate_name}")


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
    unregistered = [registered_output(top, port, gate) for port, gate in REGISTERED_OUTPUTS.items()]
    unregistered = [failure for failure in unregistered if failure]
    for failure in unregistered:
        print(f"{path}: {failure}")
    if undriven or multiple or undefined or unregistered:
        return 1
    print(f"{path}: no undriven or multiply driven bits, "
          f"{', '.join(REGISTERED_OUTPUTS)} from a register")
    return 0


if __name__ == "__main__":
    sys.exit(max(main(p) for p in sys.argv[1:]))
