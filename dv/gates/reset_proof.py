#!/usr/bin/env python3

import argparse
import json
import re
import subprocess
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from flop_init import reference

FLOP = re.compile(r"DFFHQN?x\d+_ASAP7_75t_R")
STATE = re.compile(r"(DFF|SDF|ASYNC|DHL|DLL|ICG)\w*_ASAP7_75t_R")
MARKER = re.compile(r"^reset-proof (\d+) ([01])$")
RESULTS = {
    "SAT proof finished - no model found: SUCCESS!": True,
    "SAT proof finished - model found: FAIL!": False,
}


def fail(message):
    raise SystemExit(f"reset proof FAIL: {message}")


def yosys(commands, work, stem, timeout):
    script = work / f"{stem}.ys"
    log = work / f"{stem}.log"
    script.write_text("\n".join(commands) + "\n")
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(script)],
                                stdout=subprocess.DEVNULL, stderr=subprocess.PIPE,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        fail(f"yosys did not finish {script} within {timeout} s")
    if result.returncode:
        fail(f"yosys stopped on {script}: {result.stderr.strip()[-400:]}")
    return log.read_text()


def read_netlist(args, work):
    libraries = [f"read_liberty -lib {lib}" for lib in args.liberty]
    models = [f"read_verilog -lib {model}" for model in args.model]
    yosys(libraries + models + [
        f"read_verilog {args.netlist}",
        f"hierarchy -check -top {args.top}",
        f"select {args.top}",
        f"write_json -selected {work / 'netlist.json'}",
    ], work, "netlist", args.timeout)
    return json.loads((work / "netlist.json").read_text())["modules"][args.top]


# fan-in of one D pin up to flops, macros and ports, as a module of the same cells
def cone(index, d_bit, cells, driver, reset_bit):
    inputs, nets, body, seen = set(), set(), [], set()

    def net(bit):
        if bit in ("0", "1"):
            return f"1'b{bit}"
        if not isinstance(bit, int):
            fail(f"constant {bit} in the fan-in of flop {index}")
        if bit == reset_bit:
            return "i_rst_n"
        name = f"n{bit}"
        if bit in driver and driver[bit] is not None:
            nets.add(name)
            if driver[bit] not in seen:
                seen.add(driver[bit])
                stack.append(driver[bit])
        else:
            inputs.add(name)
        return name

    stack = []
    d_net = net(d_bit)
    while stack:
        name = stack.pop()
        cell = cells[name]
        if any(len(bits) != 1 for bits in cell["connections"].values()):
            fail(f"{name} has a bus pin")
        pins = ", ".join(f".{pin}({net(bits[0])})" for pin, bits in cell["connections"].items())
        body.append(f"  {cell['type']} c{len(body)} ({pins});")

    lines = [f"module reset_cone_{index} (input i_rst_n, output d"]
    lines += [f"  , input {name}" for name in sorted(inputs)]
    lines.append(");")
    lines += [f"  wire {name};" for name in sorted(nets)]
    lines += body
    lines += [f"  assign d = {d_net};", "endmodule"]
    return lines


def prove_chunk(args, work, first, cones):
    stem = f"proof_{first}"
    (work / f"{stem}.v").write_text("\n".join(line for lines in cones for line in lines) + "\n")
    commands = [f"read_liberty -ignore_miss_func {lib}" for lib in args.liberty]
    commands += [
        f"read_verilog {work / stem}.v",
        "hierarchy -check",
        "flatten -noscopeinfo",
        "check -assert reset_cone_*",
    ]
    for index in range(first, first + len(cones)):
        for value in (0, 1):
            commands.append(f"log reset-proof {index} {value}")
            commands.append(f"sat -set i_rst_n 0 -prove d {value} -timeout {args.sat_timeout} "
                            f"reset_cone_{index}")
    log = yosys(commands, work, stem, args.timeout)

    proven = {}
    pending = None
    for line in log.splitlines():
        line = line.strip()
        marker = MARKER.match(line)
        if marker:
            if pending:
                fail(f"no result for flop {pending[0]} = {pending[1]} in {stem}.log")
            pending = (int(marker.group(1)), int(marker.group(2)))
        elif line in RESULTS or "TIMEOUT" in line:
            if not pending or "TIMEOUT" in line:
                fail(f"unexpected line '{line}' after {pending} in {stem}.log")
            proven[pending] = RESULTS[line]
            pending = None
    expected = {(i, v) for i in range(first, first + len(cones)) for v in (0, 1)}
    if pending or set(proven) != expected:
        fail(f"{len(expected - set(proven))} results missing from {stem}.log")
    return proven


# one yosys run per chunk, because every command slows down with the number of modules
def prove(args, work, flops, cones):
    proven = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        chunks = [pool.submit(prove_chunk, args, work, first, cones[first:first + args.chunk])
                  for first in range(0, len(cones), args.chunk)]
        for chunk in chunks:
            proven.update(chunk.result())
    values = {}
    for index in range(len(flops)):
        if proven[(index, 0)] and proven[(index, 1)]:
            fail(f"flop {flops[index][0]} proven both 0 and 1")
        for value in (0, 1):
            if proven[(index, value)]:
                values[index] = value
    return values


def write_include(args, flops, values, out):
    width = 8 * max(len(name) for name, _ in flops)
    lines = [f"// written by dv/gates/reset_proof.py from {args.netlist.name}"]
    lines.append(f"reg [{len(flops) - 1}:0] reset_resolved = 0;")
    lines.append("integer reset_resolved_count = 0;")
    lines.append("string reset_resolved_names = \"\";")
    lines.append("")
    lines.append(f"task automatic note_resolved(input integer index, input [{width - 1}:0] name);")
    lines.append("  begin")
    lines.append("    if (!reset_resolved[index]) begin")
    lines.append("      reset_resolved[index] = 1'b1;")
    lines.append("      reset_resolved_count = reset_resolved_count + 1;")
    lines.append("      reset_resolved_names = {reset_resolved_names, \" \", $sformatf(\"%0s\", name)};")
    lines.append("      $display(\"cycle %0d: %0s unknown in reset, set to its proven value\", cycle, name);")
    lines.append("    end")
    lines.append("  end")
    lines.append("endtask")
    lines.append("")
    lines.append("// force an unknown D to the value that one edge in reset gives from every state")
    lines.append("task hold_reset_flops;")
    lines.append("  begin")
    for index, value in values.items():
        name = flops[index][0]
        pin = f"{reference(args.scope, name)}.D"
        lines.append(f"    if (^{pin} === 1'bx) begin")
        lines.append(f"      force {pin} = 1'b{value};")
        lines.append(f"      note_resolved({index}, \"{name}\");")
        lines.append("    end")
    lines.append("  end")
    lines.append("endtask")
    lines.append("")
    lines.append("task release_reset_flops;")
    lines.append("  begin")
    for index in values:
        lines.append(f"    release {reference(args.scope, flops[index][0])}.D;")
    lines.append("  end")
    lines.append("endtask")
    lines.append("")
    lines.append("task automatic count_unknown_flops(output integer count);")
    lines.append("  begin")
    lines.append("    count = 0;")
    for name, pin in flops:
        lines.append(f"    if (^{reference(args.scope, name)}.{pin} === 1'bx) count = count + 1;")
    lines.append("  end")
    lines.append("endtask")
    out.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("out", type=Path, help="testbench include")
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--model", nargs="*", default=[])
    parser.add_argument("--top", default="ht_bus")
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--reset", default="i_rst_n")
    parser.add_argument("--scope", default="ht_gates_tb.u_dut")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--sat-timeout", type=int, default=60)
    parser.add_argument("--chunk", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    work = args.out.parent / "reset_proof"
    work.mkdir(parents=True, exist_ok=True)

    module = read_netlist(args, work)
    ports = module["ports"]
    clock_bit = ports[args.clock]["bits"][0]
    reset_bit = ports[args.reset]["bits"][0]
    cells = module["cells"]

    # state elements and macros cut the fan-in, their outputs are free in the proof
    driver = {}
    flops = []
    d_bits = []
    for name, cell in cells.items():
        kind = cell["type"]
        if STATE.fullmatch(kind) and not FLOP.fullmatch(kind):
            fail(f"{name} is a {kind}, only posedge flops with a D pin are handled")
        if "port_directions" not in cell:
            fail(f"no pin directions for {name} ({kind})")
        free = FLOP.fullmatch(kind) or not kind.endswith("_ASAP7_75t_R")
        for pin, direction in cell["port_directions"].items():
            if direction != "input":
                for bit in cell["connections"][pin]:
                    driver[bit] = None if free else name
        if FLOP.fullmatch(kind):
            if cell["connections"]["CLK"] != [clock_bit]:
                fail(f"flop {name} is not clocked by {args.clock}")
            output = "Q" if "Q" in cell["connections"] else "QN"
            flops.append((name, output))
            d_bits.append(cell["connections"]["D"][0])
    if not flops:
        fail(f"no flops in {args.netlist}")

    cones = [cone(index, bit, cells, driver, reset_bit) for index, bit in enumerate(d_bits)]
    values = prove(args, work, flops, cones)
    write_include(args, flops, values, args.out)
    (work / "values.txt").write_text("".join(f"{flops[index][0]} {value}\n"
                                             for index, value in values.items()))
    print(f"reset proof: {len(values)} of {len(flops)} flops take one value after an edge "
          f"in reset from every state, see {work / 'values.txt'}")


if __name__ == "__main__":
    main()
