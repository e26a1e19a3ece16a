#!/usr/bin/env python3
"""Applies each deliberate test bug of the table to a copy of rtl/ and runs its catching test."""
import argparse
import csv
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

RESULT = re.compile(r"^TEST (\S+) (PASS|FAIL)", re.M)
ROOT = Path(__file__).resolve().parents[2]
# the code run once at start-up is compiled without optimisation, which shortens every build and
# leaves the simulation speed as it is
VFLAGS = ("--binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique "
          "-O2 --build-jobs 2 -MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1'")
PARAMS = {"default": "-GCACHE_EN=1 -GADAPTIVE_EN=1", "base": "-GCACHE_EN=0 -GADAPTIVE_EN=0"}


def test_args(test):
    """plusargs of a top-level test from the test list"""
    name = test.split(".", 1)[1]
    for line in (ROOT / "dv/tests/testlist.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == name:
            return " ".join(fields[1:])
    raise KeyError(test)


def prove(name, rtl, work):
    """eqy of the original against the copy, from the proof's template in dv/mutants/eqy"""
    template = ROOT / "dv/mutants/eqy" / f"{name}.eqy"
    if not template.exists():
        return f"no proof {template.name}, not proved"
    if not shutil.which("eqy"):
        return "eqy not found, not proved"
    stubs = ROOT / "syn/stubs.sv"
    gold = " ".join(str(ROOT / f) for f in rtl)
    gate = " ".join(str(work / f) for f in rtl)
    config = work / "equiv.eqy"
    config.write_text(template.read_text().format(gold=f"{gold} {stubs}", gate=f"{gate} {stubs}",
                                                  root=ROOT))
    try:
        proc = subprocess.run(f"cd {work} && eqy -f equiv.eqy", shell=True, capture_output=True,
                              text=True, timeout=1800)
        out = proc.stdout + proc.stderr
    except subprocess.TimeoutExpired:
        return "eqy time-out, not proved"
    (work / "eqy.log").write_text(out)
    if proc.returncode == 0 and "Successfully proved designs equivalent" in out:
        return "proved equivalent"
    return "not proved"


def run(row, build):
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if lines[number - 1].strip() != row["old"]:
        # the line may have moved; take it only where its text is unique
        matches = [i for i, line in enumerate(lines, 1) if line.strip() == row["old"]]
        if len(matches) != 1:
            return row["id"], "line gone"
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines))
    rtl = (ROOT / "rtl/ht.f").read_text().split()
    test = row["test"]
    if test.startswith("eqy:"):
        return row["id"], prove(test.split(":", 1)[1], rtl, work)
    if test.startswith("eqydiff:"):
        outcome = prove(test.split(":", 1)[1], rtl, work)
        log = work / "eqy.log"
        # only a partition that eqy shows not equivalent is a kill, never an unknown result or a time-out
        if outcome != "proved equivalent" and log.exists() and "partitions not equivalent" in log.read_text():
            return row["id"], "killed"
        return row["id"], outcome
    files = " ".join(str(work / f) for f in rtl)
    ref = ROOT / "dv/ref/ht_ref_pkg.sv"
    if test.startswith("unit."):
        unit = test.split(".", 1)[1]
        top = f"tb_{unit}"
        extra = f"-f {ROOT}/dv/unit/tb_{unit}.f"
        params = ""
        args = f"+TABLES={ROOT}/build/vectors/tables.txt"
    else:
        top = "ht_tb"
        extra = f"-f {ROOT}/dv/tb/tb.f"
        params = PARAMS[test.split(".", 1)[0]]
        args = test_args(test).replace("build/", f"{ROOT}/build/")
    build_cmd = (f"cd {ROOT} && verilator {VFLAGS} {params} -Mdir {work}/obj {files} {ref} {extra} "
                 f"--top-module {top} -o Vsim")
    proc = subprocess.run(build_cmd, shell=True, capture_output=True, text=True)
    (work / "build.log").write_text(proc.stdout + proc.stderr)
    if proc.returncode != 0:
        return row["id"], "does not build"
    sim = f"cd {ROOT} && {work}/obj/Vsim +TEST={test.split('.', 1)[1]} {args} +verilator+rand+reset+2 +verilator+seed+7"
    try:
        proc = subprocess.run(sim, shell=True, capture_output=True, text=True, timeout=1200)
        out = proc.stdout + proc.stderr
    except subprocess.TimeoutExpired:
        return row["id"], "wall-clock limit, no kill"
    (work / "sim.log").write_text(out)
    found = RESULT.findall(out)
    if proc.returncode == 0 and found and all(r == "PASS" for _, r in found):
        return row["id"], "survived"
    return row["id"], "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="+", metavar="ID", help="run only these rows")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    with open(args.table, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    active = [r for r in rows if r["ci"] == "yes" and (not args.only or r["id"] in args.only)]
    waived = {r["id"]: r.get("waiver", "") for r in rows if r.get("waiver")}
    if len(waived) > 2:
        print(f"{len(waived)} waivers in the table, at most two are allowed")
        return 1
    known = {}
    known_path = ROOT / "dv/tests/known_issues.txt"
    if known_path.exists():
        for line in known_path.read_text().splitlines():
            name, _, reason = line.split("#", 1)[0].strip().partition(" ")
            if name.startswith("mutant."):
                known[name.split(".", 1)[1]] = reason.strip()
    print(f"{len(rows)} mutants in the table, {len(active)} in this run (deliberate test bugs)")
    if not active:
        print("no mutant rows are enabled")
        return 1
    with ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        results = list(pool.map(lambda r: run(r, build), active))
    killed = proved = survived = listed = 0
    for mutant, outcome in results:
        note = ""
        if outcome == "proved equivalent":
            proved += 1
            print(f"{mutant} {outcome}")
            if mutant in known:
                print(f"note: {mutant} is proved but still listed as a known issue")
            continue
        if outcome != "killed" and mutant in waived:
            note = f" (waived: {waived[mutant]})"
        elif outcome != "killed" and mutant in known:
            note = f" (known issue: {known[mutant]})"
        print(f"{mutant} {outcome}{note}")
        if outcome == "killed":
            killed += 1
        elif mutant in waived or mutant in known:
            listed += 1
        else:
            survived += 1
        if outcome == "killed" and mutant in known:
            print(f"note: {mutant} is killed but still listed as a known issue")
    print(f"mutants: {killed} killed, {proved} proved equivalent, {listed} not killed and listed, "
          f"{survived} not killed and not listed")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
