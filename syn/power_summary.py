#!/usr/bin/env python3
"""Power per corner, annotation coverage and energy per job from the make power reports."""

import argparse
import re
import sys

GROUPS = ["Sequential", "Combinational", "Clock", "Macro", "Pad", "Total"]
ROW_RE = re.compile(r"^(\w+)\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+\S+%$")
MAP_RE = re.compile(r"^(.+): (\d+) matched, (\d+) without RTL activity$")
ANNOTATION_RE = re.compile(r"^(\w+)\s+(\d+)$")


def fail(message):
    sys.exit(f"power summary: {message}")


def read_report(path):
    with open(path) as report:
        lines = report.read().splitlines()
    if not lines:
        fail(f"{path} is empty")
    corners = {}
    annotation = {}
    corner = None
    for line in lines[1:]:
        if line.startswith("corner "):
            corner = line.split()[1]
            corners[corner] = {}
            continue
        match = ROW_RE.match(line)
        if match and corner is not None and match.group(1) in GROUPS:
            values = [float(v) for v in match.group(2, 3, 4, 5)]
            corners[corner][match.group(1)] = dict(zip(["internal", "switching", "leakage", "total"], values))
            continue
        match = ANNOTATION_RE.match(line)
        if match:
            annotation[match.group(1)] = int(match.group(2))
    for corner, groups in corners.items():
        missing = [g for g in GROUPS if g not in groups]
        if missing:
            fail(f"corner {corner} of {path} has no row for {', '.join(missing)}")
    if not corners:
        fail(f"no report_power table in {path}")
    if "unannotated" not in annotation:
        fail(f"no report_activity_annotation counts in {path}")
    gates = [line for line in lines if line.startswith("mean over ")]
    return lines[0], corners, annotation, gates


def read_map(path):
    matched = {}
    job_cycles = None
    with open(path) as mapping:
        lines = mapping.read().splitlines()
        for line in lines:
            match = MAP_RE.match(line.strip())
            if match:
                matched[match.group(1)] = (int(match.group(2)), int(match.group(3)))
            elif line.startswith("job cycles "):
                job_cycles = int(line.split()[2])
    if job_cycles is None or not matched:
        fail(f"no job cycles or matched counts in {path}")
    return lines, job_cycles


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--map", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--period", required=True, type=float, help="clock period in ps")
    args = parser.parse_args()

    title, corners, annotation, gates = read_report(args.report)
    mapping, job_cycles = read_map(args.map)
    job_time = job_cycles * args.period * 1e-12

    print(title)
    print(f"job of {job_cycles} cycles, {job_time * 1e6:.2f} us at {args.period:.0f} ps\n")
    print("| corner | group | internal (mW) | switching (mW) | leakage (mW) | total (mW) |")
    print("|---|---|---|---|---|---|")
    for corner, groups in corners.items():
        for group in GROUPS:
            power = groups[group]
            print(f"| {corner} | {group.lower()} | {power['internal'] * 1e3:.3f} |"
                  f" {power['switching'] * 1e3:.3f} | {power['leakage'] * 1e3:.3f} |"
                  f" {power['total'] * 1e3:.3f} |")
    print()
    for corner, groups in corners.items():
        total = groups["Total"]["total"]
        print(f"corner {corner}: {total * 1e3:.2f} mW, {total * job_time * 1e9:.1f} nJ per job")

    pins = sum(annotation.values())
    from_file = pins - annotation["unannotated"]
    print(f"\npins annotated from the activity file: {from_file} of {pins}"
          f" ({100.0 * from_file / pins:.2f}%), the rest propagated by OpenSTA")
    print("\n".join(line for line in mapping if not line.startswith("job cycles")))
    for line in gates:
        print(f"clock gates, activity per cycle, {line}")

    names = list(corners)
    totals = " / ".join(f"{corners[c]['Total']['total'] * 1e3:.2f}" for c in names)
    energies = " / ".join(f"{corners[c]['Total']['total'] * job_time * 1e9:.1f}" for c in names)
    print()
    print(f"| power of the full design before placement over the {job_cycles}-cycle job,"
          f" {' / '.join(names)} | reported, not targeted | {totals} mW | `make power` |")
    print(f"| energy of that job, {' / '.join(names)} | reported, not targeted | {energies} nJ |"
          f" `make power` |")
    return 0


if __name__ == "__main__":
    sys.exit(main())
