#!/usr/bin/env python3
"""Runs simulation tests and reports each one by its TEST line."""
import argparse
import re
import subprocess
import sys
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
    try:
        proc = subprocess.run(cmd, shell=True, capture_output=True, text=True, timeout=timeout)
        out = proc.stdout + proc.stderr
        code = proc.returncode
    except subprocess.TimeoutExpired as exc:
        out = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        out += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
    log.write_text(out)
    found = RESULT.findall(out)
    if code == 0 and len(found) == 1 and found[0][1] == "PASS":
        return name, True, ""
    if found and found[-1][1] == "FAIL":
        return name, False, found[-1][2].strip(" :")
    return name, False, f"no PASS line, exit code {code}"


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
    for name, ok, reason in results:
        if ok:
            passed.append(name)
            if name in known:
                fixed.append(name)
        elif name in known:
            known_failed.append((name, reason))
        else:
            failed.append((name, reason))
    for name in passed:
        print(f"PASS {name}")
    for name, reason in known_failed:
        print(f"KNOWN {name}: {reason} (listed: {known[name]})")
    for name, reason in failed:
        print(f"FAIL {name}: {reason}")
    for name in fixed:
        print(f"note: {name} passes but is still listed as a known issue")
    print(f"{len(known_failed)} known issues failed as listed")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
