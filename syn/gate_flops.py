#!/usr/bin/env python3

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path


def clkgate_params(top, file_list, params, blocks):
    """Hierarchical path of every ht_clkgate below top, outside hard blocks, with its FLOPS value."""
    with tempfile.TemporaryDirectory() as tmp:
        ast_path = Path(tmp) / "ast.json"
        cmd = ["slang", "-q", "--top", top, "-f", str(file_list), "--ast-json", str(ast_path)]
        for param in params:
            cmd += ["-G", param]
        subprocess.run(cmd, check=True, cwd=file_list.parent.parent)
        ast = json.loads(ast_path.read_text())

    # slang writes a shared body once and refers to it by address afterwards
    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            body = node.get("body")
            if node.get("kind") == "Instance" and isinstance(body, dict):
                bodies[str(body.get("addr"))] = body
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for value in node:
                collect(value)

    collect(ast)

    gates = {}

    def walk(node, path):
        if isinstance(node, list):
            for value in node:
                walk(value, path)
            return
        if not isinstance(node, dict):
            return
        kind = node.get("kind")
        if kind == "Instance":
            body = node.get("body")
            if isinstance(body, str):
                body = bodies[body.split()[0]]
            name = f"{path}.{node['name']}"
            if body.get("name") in blocks:
                return
            if body.get("name") == "ht_clkgate":
                flops = [m for m in body.get("members", []) if m.get("name") == "FLOPS"]
                if len(flops) != 1:
                    raise SystemExit(f"no FLOPS value for {name}")
                gates[name.split(".", 2)[2]] = int(flops[0]["value"])
                return
            walk(body.get("members", []), name)
        elif kind == "GenerateBlock":
            if not node.get("isUninstantiated"):
                walk(node.get("members", []), f"{path}.{node['name']}")
        elif kind == "GenerateBlockArray":
            genvar = node["loopVariable"].split()[-1]
            for block in node.get("members", []):
                if block.get("kind") != "GenerateBlock" or block.get("isUninstantiated"):
                    continue
                index = [m["value"] for m in block["members"] if m.get("name") == genvar]
                walk(block["members"], f"{path}.{node['name']}[{index[0]}]")
        elif kind in ("Root", "CompilationUnit", None):
            for key, value in node.items():
                if key != "definitions":
                    walk(value, path)

    walk(ast, "")
    return gates


def netlist_gates(path):
    gates = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise SystemExit(f"{path}: unparsed line '{line}'")
        name = fields[0].replace("\\", "")
        match = re.match(r"^(.*)\.u_icg(\..*)?$", name)
        if not match:
            raise SystemExit(f"{path}: clock gate {name} is not inside ht_clkgate")
        gates[match.group(1)] = int(fields[1])
    return gates


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--files", type=Path, required=True)
    parser.add_argument("--gates", type=Path, required=True)
    parser.add_argument("-G", dest="params", action="append", default=[])
    parser.add_argument("--block", dest="blocks", action="append", default=[],
                        help="module laid out as a hard block, whose gates its own synthesis checks")
    args = parser.parse_args()

    if not args.gates.is_file():
        print(f"FAIL: missing {args.gates}")
        return 1
    expected = clkgate_params(args.top, args.files.resolve(), args.params, set(args.blocks))
    found = netlist_gates(args.gates)

    failures = 0
    print(f"{'clock gate':60s} {'FLOPS':>7s} {'netlist':>8s}")
    for name in sorted(set(expected) | set(found)):
        want = expected.get(name)
        got = found.get(name)
        mark = ""
        if want is None or got is None or want != got:
            failures += 1
            mark = "  differs"
        show_want = "-" if want is None else str(want)
        show_got = "-" if got is None else str(got)
        print(f"{name:60s} {show_want:>7s} {show_got:>8s}{mark}")
    total_want = sum(expected.values())
    total_got = sum(found.values())
    print(f"{'total, ' + str(len(found)) + ' gates in the netlist':60s} {total_want:7d} {total_got:8d}")
    if failures:
        print(f"FAIL: {failures} clock gates where FLOPS and the netlist differ")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
