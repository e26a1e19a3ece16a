#!/usr/bin/env python3

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path.name} has no {key}")
    return metrics[key]


def flow_count(text, label, path):
    # final report lines such as "setup violation count 0"
    found = re.findall(rf"^{label} (\d+)\s*$", text, re.M)
    if len(found) != 1:
        raise ReportError(f"{path.name} has no single '{label}' line")
    return int(found[0])


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    fields = {}
    slack = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ("setup", "hold") and len(words) == 4:
            check, corner, value, failing = words
            if value == "none":
                raise ReportError(f"{path.name}: no timed path for {check} at {corner}")
            slack[(check, corner)] = (float(value), int(failing))
        elif words[0] in ("design", "parasitics", "cells", "cell_area", "signal_nets", "unrouted_nets"):
            fields[words[0]] = " ".join(words[1:])
        else:
            raise ReportError(f"{path.name}: unparsed line '{line}'")
    for key in ("design", "parasitics", "cells", "cell_area", "signal_nets", "unrouted_nets"):
        if key not in fields:
            raise ReportError(f"{path.name} has no {key} line")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (check, corner) not in slack:
                raise ReportError(f"{path.name} has no {check} line for {corner}")
    return fields, slack


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--design", required=True)
    args = parser.parse_args()

    logs = args.work / "logs/asap7" / args.design / "base"
    reports = args.work / "reports/asap7" / args.design / "base"
    failures = []

    try:
        route_path = logs / "5_2_route.json"
        route = read_json(route_path)
        drc = int(metric(route, "detailedroute__route__drc_errors", route_path))

        final_path = logs / "6_report.json"
        final = read_json(final_path)
        cells = int(metric(final, "finish__design__instance__count", final_path))
        stdcells = int(metric(final, "finish__design__instance__count__stdcell", final_path))
        macros = int(metric(final, "finish__design__instance__count__macros", final_path))
        area = float(metric(final, "finish__design__instance__area", final_path))

        finish_path = reports / "6_finish.rpt"
        if not finish_path.is_file():
            raise ReportError(f"missing report {finish_path}")
        finish = finish_path.read_text()
        flow_setup = flow_count(finish, "setup violation count", finish_path)
        flow_hold = flow_count(finish, "hold violation count", finish_path)

        fields, slack = read_corners(args.work / "pnr_corners.txt")
    except (ReportError, ValueError, json.JSONDecodeError) as err:
        print(f"FAIL: {err}")
        return 1

    if fields["design"] != args.design:
        failures.append(f"corner report is for {fields['design']}")
    if not fields["parasitics"].startswith("extracted"):
        failures.append("no extracted parasitics for the corner timing")
    if int(fields["unrouted_nets"]) != 0:
        failures.append(f"{fields['unrouted_nets']} signal nets without a wire")
    if drc != 0:
        failures.append(f"{drc} router DRC violations")
    if flow_setup or flow_hold:
        failures.append(f"final report counts {flow_setup} setup and {flow_hold} hold violations")
    for (check, corner), (value, failing) in sorted(slack.items()):
        if value < 0 or failing:
            failures.append(f"{check} slack {value} ps at {corner}, {failing} failing endpoints")

    print(f"{args.design} layout, {fields['parasitics']} parasitics")
    print(f"{'logic cells, macros':36s} {fields['cells']}, {macros}")
    print(f"{'logic cell area (um2)':36s} {fields['cell_area']}")
    print(f"{'instances with tap and filler cells':36s} {cells} ({stdcells} standard cells)")
    print(f"{'instance area (um2)':36s} {area:.1f}")
    print(f"{'signal nets, unrouted':36s} {fields['signal_nets']}, {fields['unrouted_nets']}")
    print(f"{'router DRC violations':36s} {drc}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            value, failing = slack[(check, corner)]
            print(f"{f'worst {check} slack {corner} (ps)':36s} {value:.1f} ({failing} failing)")

    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
