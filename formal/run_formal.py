#!/usr/bin/env python3
"""Run the SymbiYosys proofs and the structural bus checks; exit non-zero unless all pass."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"
KNOWN = ROOT / "dv" / "tests" / "known_issues.txt"

# package sizes for each proof, as substitutions of rtl/ht_pkg.sv
PACKAGES = {
    "full": [],
    "small": [
        ("parameter int CAND_MAX = 48;", "parameter int CAND_MAX = 8;"),
        ("parameter int A_MAX = 96;", "parameter int A_MAX = 24;"),
        ("localparam int RING_IDX_W = 16;", "localparam int RING_IDX_W = 8;"),
    ],
    "decode": [
        ("parameter int NMAX = 512;", "parameter int NMAX = 32;"),
        ("parameter int PE = 64;", "parameter int PE = 8;"),
        ("parameter int CAND_MAX = 48;", "parameter int CAND_MAX = 8;"),
        ("parameter int A_MAX = 96;", "parameter int A_MAX = 24;"),
    ],
    "decode64": [
        ("parameter int NMAX = 512;", "parameter int NMAX = 64;"),
        ("parameter int PE = 64;", "parameter int PE = 8;"),
        ("parameter int CAND_MAX = 48;", "parameter int CAND_MAX = 8;"),
        ("parameter int A_MAX = 96;", "parameter int A_MAX = 24;"),
    ],
}

# name, sby file, task, package
PROOFS = [
    # the longest runs first, so that they start before the machine fills
    ("decode.pass", "decode.sby", "pass", "decode"),
    ("decode.reach", "decode.sby", "reach", "decode"),
    ("decode64.pass", "decode.sby", "pass", "decode64"),
    ("rank.order", "rank.sby", "order", "full"),
    ("order.lasts", "order.sby", "lasts", "small"),
    ("order.ends", "order.sby", "ends", "small"),
    ("rdm.owed", "rdm_bound.sby", "owed", "full"),
    ("rdm.slots", "rdm_bound.sby", "slots", "full"),
    ("rdm.beats", "rdm_bound.sby", "beats", "full"),
    ("rdm.sum", "rdm_bound.sby", "sum", "full"),
    ("wrm.record", "wrm_bound.sby", "record", "small"),
    ("rdm.queues", "rdm_bound.sby", "queues", "full"),
    ("regs", "regs.sby", None, "full"),
    ("rdm", "rdm.sby", "prove", "full"),
    ("rdm.reach", "rdm.sby", "reach", "full"),
    ("rdm.gap", "rdm_bound.sby", "gap", "full"),
    ("rdm.gap_reach", "rdm_bound.sby", "reach", "full"),
    ("wrm", "wrm.sby", None, "small"),
    ("wrm.gap", "wrm_bound.sby", "gap", "small"),
    ("wrm.gap_reach", "wrm_bound.sby", "reach", "small"),
    ("order.gate", "order.sby", "gate", "small"),
    ("order.jobs", "order.sby", "jobs", "small"),
    ("order.chain", "order.sby", "chain", "small"),
    ("order.held", "order.sby", "held", "small"),
    ("order.marks", "order.sby", "marks", "small"),
    ("order.port", "order.sby", "port", "small"),
    ("order.count", "order.sby", "count", "small"),
    ("order.done", "order.sby", "done", "small"),
    ("order.records", "order.sby", "records", "small"),
    ("order.reach", "order.sby", "reach", "small"),
    ("retire", "retire.sby", "prove", "small"),
    ("retire.reach", "retire.sby", "reach", "small"),
    ("candidate.adaptive", "candidate.sby", "adaptive", "small"),
    ("candidate.base", "candidate.sby", "base", "small"),
    ("candidate.reach", "candidate.sby", "reach", "small"),
    ("pass.adaptive", "pass.sby", "adaptive", "decode"),
    ("pass.base", "pass.sby", "base", "decode"),
    ("pass.reach", "pass.sby", "reach", "decode"),
    ("decode.step", "decode.sby", "step", "decode"),
    ("decode.info", "decode.sby", "info", "decode"),
    ("decode64.step", "decode.sby", "step", "decode64"),
    ("decode64.info", "decode.sby", "info", "decode64"),
    ("rank.hold", "rank.sby", "hold", "full"),
    ("rank.reach", "rank.sby", "reach", "full"),
]

# no valid output may follow a ready input within the cycle, and reset gates every
# valid and ready output
# files lists the sources a module needs besides the package
STRUCTURE = {
    "ht_bus_rdm": {
        "readies": ["i_axi_arready"],
        "valids": ["o_axi_arvalid"],
        "gated": ["o_axi_arvalid", "o_axi_rready"],
    },
    "ht_bus_wrm": {
        "files": ["ht_regfile.sv"],
        "readies": ["i_axi_awready", "i_axi_wready"],
        "valids": ["o_axi_awvalid", "o_axi_wvalid"],
        "gated": ["o_axi_awvalid", "o_axi_wvalid", "o_axi_bready"],
    },
    "ht_bus_regs": {
        "readies": ["i_axil_bready", "i_axil_rready"],
        "valids": ["o_axil_bvalid", "o_axil_rvalid"],
        "gated": ["o_axil_awready", "o_axil_wready", "o_axil_arready", "o_axil_bvalid",
                  "o_axil_rvalid", "o_irq"],
    },
}


def make_package(build, name):
    text = (ROOT / "rtl" / "ht_pkg.sv").read_text()
    for old, new in PACKAGES[name]:
        if text.count(old) != 1:
            raise SystemExit(f"package line not found once: {old}")
        text = text.replace(old, new)
    path = build / f"ht_pkg_{name}.sv"
    path.write_text(text)
    return path


def sby_option(sby, task, key):
    value = None
    for line in (FORMAL / sby).read_text().splitlines():
        match = re.match(rf"^(?:(\w+):\s*)?{key}\s+(\S+)", line)
        if match and match.group(1) in (None, task):
            value = match.group(2)
    return value


def run_proof(build, proof, timeout):
    name, sby, task, package = proof
    workdir = build / name
    env = dict(os.environ, HT_ROOT=str(ROOT), HT_FORMAL_PKG=str(build / f"ht_pkg_{package}.sv"),
               TMPDIR="/tmp")
    cmd = ["sby", "-f", "-d", str(workdir), str(FORMAL / sby)] + ([task] if task else [])
    start = time.time()
    try:
        proc = subprocess.run(cmd, env=env, capture_output=True, text=True, timeout=timeout)
        log = proc.stdout + proc.stderr
    except subprocess.TimeoutExpired:
        return name, "TIMEOUT", time.time() - start
    (build / f"{name}.log").write_text(log)
    status = "ERROR"
    status_file = workdir / "status"
    if status_file.exists():
        words = status_file.read_text().split()
        status = words[0] if words else "ERROR"
    if status == "PASS" and proc.returncode != 0:
        status = "ERROR"
    return name, status, time.time() - start


def run_structure(build):
    results = []
    for module, ports in STRUCTURE.items():
        lines = [
            f"read_slang --top {module} " + " ".join(
                f"{ROOT}/rtl/{name}" for name in ["ht_pkg.sv"] + ports.get("files", [])
                + [f"{module}.sv"]),
            f"hierarchy -top {module}", "proc", "flatten", "memory_map", "opt_clean",
            "delete t:$*dff* t:$*dlatch*",
        ]
        for port in ports["readies"] + ports["valids"] + ports["gated"] + ["i_rst_n"]:
            lines.append(f"select -assert-count 1 w:{port}")
        for ready in ports["readies"]:
            for valid in ports["valids"]:
                lines.append(f"select -assert-none w:{ready} %co* w:{valid} %i")
        for port in ports["gated"]:
            lines.append(f"select -assert-any w:i_rst_n %co* w:{port} %i")
        script = build / f"structure_{module}.ys"
        script.write_text("\n".join(lines) + "\n")
        proc = subprocess.run(["yosys", "-q", "-l", str(build / f"structure_{module}.log"), "-s",
                               str(script)], env=dict(os.environ, TMPDIR="/tmp"),
                              capture_output=True, text=True)
        results.append((f"structure.{module}", "PASS" if proc.returncode == 0 else "FAIL", 0.0))
    return results


def known_issues():
    listed = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            key, _, reason = line.split("#", 1)[0].strip().partition(" ")
            if key.startswith("formal."):
                listed[key[len("formal."):]] = reason.strip()
    return listed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", metavar="REGEX",
                        help="run only the checks whose name matches, the structural ones excluded")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    for package in PACKAGES:
        make_package(build, package)

    proofs = PROOFS
    results = []
    if args.only:
        proofs = [p for p in PROOFS if re.search(args.only, p[0])]
        if not proofs:
            raise SystemExit(f"no check matches {args.only}")
    else:
        results = run_structure(build)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results += list(pool.map(lambda p: run_proof(build, p, args.timeout), proofs))

    listed = known_issues()
    failed = 0
    print(f"{'check':28} {'mode':6} {'depth':>5} {'result':8} {'seconds':>7}")
    for name, status, seconds in results:
        proof = next((p for p in PROOFS if p[0] == name), None)
        mode = sby_option(proof[1], proof[2], "mode") if proof else "yosys"
        depth = sby_option(proof[1], proof[2], "depth") if proof else "-"
        note = ""
        if status == "PASS" and name in listed:
            note = "passes but is listed as a known issue"
        if status != "PASS":
            if name in listed:
                note = "known issue"
            else:
                failed += 1
        print(f"{name:28} {mode:6} {depth:>5} {status:8} {seconds:7.0f} {note}")
    if failed:
        print(f"{failed} formal check(s) did not pass, logs in {build}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
