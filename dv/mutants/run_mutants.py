#!/usr/bin/env python3
"""Applies each deliberate test bug of the table to a copy of rtl/ and runs its catching test."""
import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

RESULT = re.compile(r"^TEST (\S+) (PASS|FAIL)", re.M)
ROOT = Path(__file__).resolve().parents[2]
# the flags of the simulation builds in the Makefile. A copy is verilated with the same flags and
# paths as the build of make test, so every generated file that the fault leaves unchanged is
# identical to that build's and its object is taken from there instead of compiled again.
VERILATE = ("--main --exe --timing --assert -Wno-fatal --x-initial unique --x-assign unique "
            "-O2 --output-groups 8")
# the code run once at start-up is compiled without optimisation, which shortens every build and
# leaves the simulation speed as it is
MAKEFLAGS = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
PARAMS = {"default": "-GCACHE_EN=1 -GADAPTIVE_EN=1", "base": "-GCACHE_EN=0 -GADAPTIVE_EN=0"}


def test_args(test):
    """plusargs of a top-level test from the test list"""
    name = test.split(".", 1)[1]
    for line in (ROOT / "dv/tests/testlist.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == name:
            return " ".join(fields[1:])
    raise KeyError(test)


def run_timed(cmd, log, timeout=None):
    """exit code of a shell command (None at the time-out) and the processor seconds it and its
    children took; the output goes to log"""
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, shell=True, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        expired = threading.Event()

        def stop():
            expired.set()
            try:
                os.killpg(proc.pid, signal.SIGKILL)
            except ProcessLookupError:
                expired.clear()

        timer = threading.Timer(timeout, stop) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        if timer:
            timer.cancel()
            timer.join()
        proc.returncode = os.waitstatus_to_exitcode(status)
    code = None if expired.is_set() else proc.returncode
    return code, usage.ru_utime + usage.ru_stime


def prove(name, rtl, work):
    """eqy of the original against the copy, from the proof's template in dv/mutants/eqy"""
    template = ROOT / "dv/mutants/eqy" / f"{name}.eqy"
    if not template.exists():
        return f"no proof {template.name}, not proved", 0.0
    if not shutil.which("eqy"):
        return "eqy not found, not proved", 0.0
    stubs = ROOT / "syn/stubs.sv"
    gold = " ".join(str(ROOT / f) for f in rtl)
    gate = " ".join(str(work / f) for f in rtl)
    config = work / "equiv.eqy"
    config.write_text(template.read_text().format(gold=f"{gold} {stubs}", gate=f"{gate} {stubs}",
                                                  root=ROOT))
    code, seconds = run_timed(f"cd {work} && eqy -f equiv.eqy", work / "eqy.log", 1800)
    if code is None:
        return "eqy time-out, not proved", seconds
    if code == 0 and "Successfully proved designs equivalent" in (work / "eqy.log").read_text():
        return "proved equivalent", seconds
    return "not proved", seconds


def same_file(first, second):
    return first.is_file() and second.is_file() and first.read_bytes() == second.read_bytes()


def take_objects(reference, obj, prefix):
    """copies from the reference build each object whose dependency file lists only sources and
    headers identical to the copy's; returns how many were taken"""
    if not (reference / f"{prefix}.mk").exists():
        return 0
    # equal makefiles mean equal compiler flags, class lists and groups
    for name in (f"{prefix}.mk", f"{prefix}_classes.mk"):
        if not same_file(reference / name, obj / name):
            return 0
    # the taken objects get one time stamp later than every file verilator wrote, so make finds
    # them current and still compiles anything whose precompiled header it builds again
    stamp = time.time()
    taken = 0
    for depfile in sorted(reference.glob("*.d")):
        rule = depfile.read_text().replace("\\\n", " ")
        target, colon, sources = rule.partition(":")
        target = target.strip()
        # verilator's own dependency file names many targets by path; only objects are taken
        if not colon or not re.fullmatch(r"[\w.]+\.(o|gch)", target):
            continue
        if not (reference / target).is_file():
            continue
        local = [s for s in sources.split() if not s.startswith("/")]
        if not all(same_file(reference / s, obj / s) for s in local):
            continue
        for name in (target, depfile.name):
            shutil.copyfile(reference / name, obj / name)
            os.utime(obj / name, (stamp, stamp))
        taken += 1
    return taken


def run(row, build, objects):
    start = time.time()
    outcome, seconds = check(row, build, objects)
    return row["id"], outcome, seconds, time.time() - start


def check(row, build, objects):
    """outcome of one row and the processor seconds of its build, simulation or proof"""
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
            return "line gone", 0.0
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines))
    rtl = (ROOT / "rtl/ht.f").read_text().split()
    test = row["test"]
    if test.startswith("eqy:"):
        return prove(test.split(":", 1)[1], rtl, work)
    if test.startswith("eqydiff:"):
        outcome, seconds = prove(test.split(":", 1)[1], rtl, work)
        log = work / "eqy.log"
        # only a partition that eqy shows not equivalent is a kill, never an unknown result or a time-out
        if outcome != "proved equivalent" and log.exists() and "partitions not equivalent" in log.read_text():
            return "killed", seconds
        return outcome, seconds

    # the copy is verilated from its own folder, with dv/ linked in, so that the file names in
    # the generated code are those of the Makefile's build
    (work / "dv").symlink_to(ROOT / "dv")
    if test.startswith("unit."):
        unit = test.split(".", 1)[1]
        top, exe, params = f"tb_{unit}", "Vtb", ""
        sources = f"-f dv/unit/tb_{unit}.f"
        reference = objects / f"unit_{unit}"
        args = f"+TABLES={ROOT}/build/vectors/tables.txt"
    else:
        flavour = test.split(".", 1)[0]
        top, exe, params = "ht_tb", "Vht_tb", PARAMS[flavour]
        sources = "-f dv/tb/tb.f"
        reference = objects / f"sim_{flavour}"
        args = test_args(test).replace("build/", f"{ROOT}/build/")
    # the object folder sits two levels down, as the Makefile's do, since the makefile names
    # the source folder relative to it
    obj = work / "obj/sim"
    obj.mkdir(parents=True)
    verilate = (f"cd {work} && verilator {VERILATE} {params} -Mdir obj/sim -f rtl/ht.f "
                f"dv/ref/ht_ref_pkg.sv {sources} --top-module {top} -o {exe}")
    code, seconds = run_timed(verilate, work / "build.log")
    if code == 0:
        taken = take_objects(reference, obj, f"V{top}")
        with open(work / "build.log", "a") as log:
            log.write(f"{taken} objects taken from {reference}\n")
        code, compile_seconds = run_timed(f"make -C {obj} -f V{top}.mk -j 2 {MAKEFLAGS}",
                                          work / "compile.log")
        seconds += compile_seconds
    if code != 0:
        return "does not build", seconds
    sim = (f"cd {ROOT} && {obj}/{exe} +TEST={test.split('.', 1)[1]} {args} "
           "+verilator+rand+reset+2 +verilator+seed+7")
    code, sim_seconds = run_timed(sim, work / "sim.log", 1200)
    seconds += sim_seconds
    if code is None:
        return "wall-clock limit, no kill", seconds
    found = RESULT.findall((work / "sim.log").read_text(errors="replace"))
    if code == 0 and found and all(r == "PASS" for _, r in found):
        return "survived", seconds
    return "killed", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="+", metavar="ID", help="run only these rows")
    parser.add_argument("--objects", default=str(ROOT / "build"),
                        help="the build folder of make test, whose objects the copies may take")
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
    # proofs first, then the top-level builds, so the longest rows do not start last
    order = sorted(active, key=lambda r: (not r["test"].startswith(("eqy:", "eqydiff:")),
                                          r["test"].startswith("unit.")))
    objects = Path(args.objects).resolve()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        finished = {r[0]: r for r in pool.map(lambda r: run(r, build, objects), order)}
    results = [finished[r["id"]] for r in active]
    killed = proved = survived = listed = 0
    for mutant, outcome, seconds, wall in results:
        print(f"{mutant} processor {seconds:.0f} s, wall {wall:.0f} s")
    for mutant, outcome, _, _ in results:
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
