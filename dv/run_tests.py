#!/usr/bin/env python3
"""Runs simulation tests and reports each one by its TEST line."""
import argparse
import os
import re
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

RESULT = re.compile(r"^TEST (\S+) (PASS|FAIL)(.*)$", re.M)


def load_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run_one(job):
    name, cmd, log, timeout = job
    start = time.time()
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

        timer = threading.Timer(timeout, stop)
        timer.start()
        # wait4 gives the processor time of the test and everything it started
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        timer.join()
        proc.returncode = code = os.waitstatus_to_exitcode(status)
    if expired.is_set():
        with open(log, "a") as out:
            out.write(f"\nwall-clock limit of {timeout} s reached\n")
        code = -1
    seconds = (usage.ru_utime + usage.ru_stime, time.time() - start)
    out = log.read_text(errors="replace")
    found = RESULT.findall(out)
    if code == 0 and len(found) == 1 and found[0][1] == "PASS":
        return name, True, "", seconds
    if found and found[-1][1] == "FAIL":
        return name, False, found[-1][2].strip(" :"), seconds
    return name, False, f"no PASS line, exit code {code}", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True, help="lines of NAME COMMAND")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    logs = Path(args.logs)
    logs.mkdir(parents=True, exist_ok=True)
    known = load_known(Path(args.known))
    jobs = []
    for line in Path(args.list).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, cmd = line.partition(" ")
            jobs.append((name, cmd, logs / f"{name}.log", args.timeout))
    if not jobs:
        print("no tests in the list")
        return 1

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_one, jobs))

    passed, failed, known_failed, fixed = [], [], [], []
    for name, ok, reason, _ in results:
        if ok:
            passed.append(name)
            if name in known:
                fixed.append(name)
        elif name in known:
            known_failed.append((name, reason))
        else:
            failed.append((name, reason))

    # The known-issues file also holds formal, mutant and cover entries, so only the entries of a
    # group that this list runs (default, base, ref, unit) are held to its names.
    names = {name for name, *_ in jobs}
    groups = {name.split(".", 1)[0] for name in names}
    for name in known:
        if name.split(".", 1)[0] in groups and name not in names:
            failed.append((name, f"listed in {args.known} but not in the test list"))

    for name in passed:
        print(f"PASS {name}")
    for name, reason in known_failed:
        print(f"KNOWN {name}: {reason} (listed: {known[name]})")
    for name, reason in failed:
        print(f"FAIL {name}: {reason}")
    for name in fixed:
        print(f"note: {name} passes but is still listed as a known issue")
    total = sum(seconds[0] for *_, seconds in results)
    print(f"processor seconds, {total:.0f} in all:")
    for name, *_, seconds in sorted(results, key=lambda r: -r[3][0]):
        print(f"  {name} {seconds[0]:.0f} (wall {seconds[1]:.0f})")
    print(f"{len(known_failed)} known issues failed as listed")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
