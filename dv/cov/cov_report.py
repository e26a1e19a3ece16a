#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from a merged Verilator coverage file."""
import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

FIELD = re.compile("\x01([^\x02]+)\x02([^\x01']*)")


def read_points(path):
    points = []
    for line in Path(path).read_text().splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line.rpartition("' ")
        points.append((dict(FIELD.findall(key)), int(count)))
    return points


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        if low:
            lines.update(range(int(low), int(high or low) + 1))
    return lines


def conditional_lines(path, which):
    """lines inside `ifdef/`ifndef SYNTHESIS up to the matching `else or `endif"""
    lines = set()
    depth = 0
    inside = False
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        word = text.strip()
        if inside:
            if word.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif word.startswith("`endif") or (word.startswith("`else") and depth == 0):
                if depth == 0:
                    inside = False
                    continue
                depth -= 1
            lines.add(number)
        elif re.match(rf"`{which}\s+SYNTHESIS\b", word):
            inside = True
            depth = 0
            lines.add(number)
    if inside:
        sys.exit(f"{path}: `{which} SYNTHESIS without its `endif")
    return lines


def read_exclusions(path, files):
    excluded = defaultdict(set)
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            sys.exit(f"{path}:{number}: expected pattern, region and reason separated by tabs")
        pattern, region, reason = fields
        matched = [f for f in files if fnmatch.fnmatch(f, pattern)]
        if not matched:
            sys.exit(f"{path}:{number}: {pattern} matches no RTL file")
        for name in matched:
            if region in ("ifdef SYNTHESIS", "ifndef SYNTHESIS"):
                lines = conditional_lines(name, region.split()[0])
            elif region.startswith("lines "):
                lines = parse_lines(region[6:])
            else:
                sys.exit(f"{path}:{number}: unknown region '{region}'")
            excluded[name] |= lines
        rules.append((pattern, region, reason))
    return excluded, rules


def cover_points(testplan):
    text = Path(testplan).read_text()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text, re.M | re.S)
    if not match:
        sys.exit(f"{testplan}: no Cover points section")
    names = []
    for row in re.findall(r"^   \* - (.*(?:\n     .*)*)", match.group(1), re.M):
        names += re.findall(r"``(c_\w+)``", row)
    if not names:
        sys.exit(f"{testplan}: no cover point in the Cover points table")
    return names


def load_known(path):
    known = {}
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclude", default="dv/cov/exclusions.txt")
    parser.add_argument("--testplan", default="doc/testplan.rst")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--rtl", default="rtl/ht.f")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--missed", help="file for the uncovered lines and branches")
    args = parser.parse_args()

    files = [f for f in Path(args.rtl).read_text().split() if f.endswith(".sv")]
    excluded, rules = read_exclusions(args.exclude, files)
    points = read_points(args.data)

    # every instance of a source position counts once, hit when any instance ran it
    lines = defaultdict(int)
    branches = defaultdict(int)
    user = defaultdict(int)
    dropped = 0
    for key, count in points:
        name = key.get("f", "")
        kind = key.get("t")
        if kind == "user":
            user[key.get("o")] += count
            continue
        if name not in files:
            continue
        line = int(key["l"])
        if line in excluded[name]:
            dropped += 1
            continue
        if kind == "line":
            for number in parse_lines(key.get("S", key["l"])):
                if number not in excluded[name]:
                    lines[(name, number)] += count
        elif kind == "branch":
            branches[(name, line, key["n"], key.get("o"))] += count
    if not lines or not branches:
        sys.exit(f"{args.data}: no line or branch points of the RTL")

    failed = False
    print("exclusions:")
    for pattern, region, reason in rules:
        print(f"  {pattern} {region}: {reason}")
    print(f"  {dropped} points excluded")

    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        per_file[name][0] += 1
        per_file[name][1] += count > 0
    for (name, *_), count in branches.items():
        per_file[name][2] += 1
        per_file[name][3] += count > 0
    print(f"{'file':28} {'lines':>14} {'branches':>14}")
    for name in sorted(per_file):
        total, hit, btotal, bhit = per_file[name]
        print(f"{name:28} {hit:6}/{total:<6} {bhit:6}/{btotal:<6}")
    for what, table in (("lines", lines), ("branches", branches)):
        hit = sum(1 for count in table.values() if count > 0)
        figure = 100.0 * hit / len(table)
        verdict = "met" if figure >= args.target else "MISSED"
        print(f"COVERAGE {what} {figure:.1f}% ({hit} of {len(table)}), target {args.target:.0f}% {verdict}")
        failed |= figure < args.target

    if args.missed:
        with open(args.missed, "w") as out:
            for (name, number), count in sorted(lines.items()):
                if count == 0:
                    out.write(f"line {name}:{number}\n")
            for (name, number, column, arm), count in sorted(branches.items()):
                if count == 0:
                    out.write(f"branch {name}:{number}:{column} {arm}\n")

    known = load_known(args.known)
    for name in cover_points(args.testplan):
        listed = known.get(f"cover.{name}")
        if name not in user:
            print(f"COVER {name} FAIL: not in the coverage data")
            failed = True
        elif user[name] > 0:
            print(f"COVER {name} hit {user[name]}" + (" (still listed as a known issue)" if listed else ""))
        elif listed:
            print(f"COVER {name} KNOWN: not hit ({listed})")
        else:
            print(f"COVER {name} FAIL: not hit")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
