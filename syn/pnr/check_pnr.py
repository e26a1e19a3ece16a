#!/usr/bin/env python3

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
BUDGET_TABLE = Path(__file__).resolve().parents[1] / "budgets.tcl"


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


def tcl_words(line):
    # words of one command, with bracketed and braced groups kept whole
    words, word, depth = [], "", 0
    for char in line:
        depth += (char in "[{") - (char in "]}")
        if char.isspace() and depth == 0:
            if word:
                words.append(word)
            word = ""
        else:
            word += char
    return words + [word] if word else words


def port_names(word, line):
    match = re.fullmatch(r"\[get_ports \{?([^{}]+)\}?\]", word)
    if not match:
        raise ReportError(f"unparsed port list in '{line}'")
    return match.group(1).split()


def port_name(bit):
    return re.sub(r"(\[\d+\])+$", "", bit)


def read_budget_table(path):
    # rows of port_budget: driver unit and port, receiver unit and port, driver's share; rows of
    # input_budget: receiver unit and port driven from outside the block, and its input delay
    if not path.is_file():
        raise ReportError(f"missing budget table {path}")
    forms = {
        "port_budget": ("port_budget", r"\w+", r"\w+(/\w+)*", r"\w+", r"\w+", r"\d*\.?\d+"),
        "input_budget": ("input_budget", r"\w+", r"\w+", r"\d*\.?\d+"),
    }
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        patterns = forms.get(words[0], ())
        if len(words) != len(patterns) or not all(
                re.fullmatch(pattern, word) for pattern, word in zip(patterns, words)):
            raise ReportError(f"{path.name} line {number}: unparsed line '{line}'")
        if words[0] == "port_budget":
            rows.append((*words[1:5], float(words[5])))
        else:
            rows.append((None, None, words[1], words[2], float(words[3])))
    if not rows:
        raise ReportError(f"{path.name} holds no rows")
    return rows


def read_port_delays(path):
    # design, clock period and the maximum delays of every port bit in an SDC written by OpenSTA
    if not path.is_file():
        raise ReportError(f"missing constraints {path}")
    designs = []
    periods = []
    clock_ports = set()
    delays = {"set_input_delay": {}, "set_output_delay": {}}
    for line in path.read_text().replace("\\\n", " ").splitlines():
        words = tcl_words(line)
        if words[:1] == ["current_design"]:
            if len(words) != 2:
                raise ReportError(f"{path.name}: unparsed line '{line}'")
            designs.append(words[1])
            continue
        if not words or words[0] not in ("create_clock", *delays):
            continue
        options = {}
        values = []
        ports = []
        index = 1
        while index < len(words):
            word = words[index]
            if word in ("-name", "-period", "-waveform", "-clock", "-reference_pin"):
                if index + 1 == len(words):
                    raise ReportError(f"{path.name}: unparsed line '{line}'")
                options[word] = words[index + 1]
                index += 1
            elif word in ("-min", "-max", "-rise", "-fall", "-add", "-add_delay", "-clock_fall",
                          "-network_latency_included", "-source_latency_included"):
                options[word] = True
            elif word.startswith("[get_ports"):
                ports += port_names(word, line)
            elif re.fullmatch(r"-?\d+(\.\d*)?", word):
                values.append(float(word))
            else:
                raise ReportError(f"{path.name}: unparsed line '{line}'")
            index += 1
        if words[0] == "create_clock":
            if "-period" not in options or not ports:
                raise ReportError(f"{path.name}: clock without period or port in '{line}'")
            periods.append(float(options["-period"]))
            clock_ports.update(ports)
            continue
        if len(values) != 1 or not ports:
            raise ReportError(f"{path.name}: unparsed line '{line}'")
        for port in ports:
            port_values = delays[words[0]].setdefault(port, set())
            if "-min" not in options or "-max" in options:
                port_values.add(values[0])
    if len(designs) != 1:
        raise ReportError(f"{path.name} names {len(designs)} designs, not one")
    if len(periods) != 1:
        raise ReportError(f"{path.name} creates {len(periods)} clocks, not one")
    inputs = {port: values for port, values in delays["set_input_delay"].items()
              if port not in clock_ports}
    outputs = delays["set_output_delay"]
    if not inputs or not outputs:
        raise ReportError(f"{path.name} sets no input or output delay")
    return designs[0], periods[0], {"input": inputs, "output": outputs}


def check_budgets(sdc, table, design=None):
    # Every port must carry the maximum delay that the defaults of half the period and the
    # rows of the table give it, and the two budgets of every row must cover the period.
    # write_sdc rounds to four decimals.
    sdc_design, period, delays = read_port_delays(sdc)
    rows = read_budget_table(table)
    failures = []
    if design is not None and design != sdc_design:
        failures.append(f"{sdc.name} is written for {sdc_design}, not {design}")

    # the last row of a port wins, as in the SDC
    wanted = {"input": {}, "output": {}}
    for driver, driver_port, receiver, receiver_port, share in rows:
        wanted["input"][(receiver, receiver_port)] = share * period
        if driver is not None and "/" not in driver_port:
            wanted["output"][(driver, driver_port)] = (1 - share) * period

    for driver, driver_port, receiver, receiver_port, share in rows:
        if driver is None:
            name = f"outside the block to {receiver} {receiver_port}"
        else:
            name = f"{driver} {driver_port} to {receiver} {receiver_port}"
        if not 0 < share < 1:
            failures.append(f"budget row {name} gives the driver {share} of the period")
            continue
        if driver is None:
            if receiver == sdc_design and not any(port_name(bit) == receiver_port
                                                  for bit in delays["input"]):
                failures.append(f"budget row {name}: {sdc_design} has no input {receiver_port}")
            continue
        # a block pin is timed whole in its parent, so the driver keeps the rest
        output = wanted["output"].get((driver, driver_port), (1 - share) * period)
        total = output + wanted["input"][(receiver, receiver_port)]
        if total < period - 5e-3:
            failures.append(f"budget row {name} adds up to {total:.1f} ps, less than the "
                            f"period {period} ps")
        if receiver == sdc_design and not any(port_name(bit) == receiver_port
                                              for bit in delays["input"]):
            failures.append(f"budget row {name}: {sdc_design} has no input {receiver_port}")
        if driver == sdc_design and "/" not in driver_port and not any(
                port_name(bit) == driver_port for bit in delays["output"]):
            failures.append(f"budget row {name}: {sdc_design} has no output {driver_port}")

    summary = {"input": {}, "output": {}}
    wrong = {}
    for kind in ("input", "output"):
        for bit, values in sorted(delays[kind].items()):
            port = port_name(bit)
            want = wanted[kind].get((sdc_design, port), period / 2)
            if not values:
                wrong.setdefault((kind, port, want), set()).add("none")
            for value in values:
                if abs(value - want) > 5e-3:
                    wrong.setdefault((kind, port, want), set()).add(f"{value}")
                summary[kind].setdefault(value, set()).add(port)
    for (kind, port, want), values in sorted(wrong.items()):
        if "none" in values:
            failures.append(f"a bit of {port} has a minimum {kind} delay but no maximum")
            values.discard("none")
        if values:
            failures.append(f"maximum {kind} delay of {port} is {', '.join(sorted(values))} "
                            f"ps, not {want:.1f} ps")
    return {"design": sdc_design, "period": period, "delays": summary}, failures


def budget_lines(budgets):
    lines = []
    for kind in ("input", "output"):
        for value, ports in sorted(budgets["delays"][kind].items(), reverse=True):
            listed = ", ".join(sorted(ports)) if len(ports) <= 4 else f"{len(ports)} ports"
            lines.append(f"maximum {kind} delay {value:.1f} ps: {listed}")
    return lines


def route_drc_count(path):
    # one "violation type" line per violation that the router left
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = path.read_text().splitlines()
    return sum(1 for line in lines if line.strip().startswith("violation type"))


def package_size(work, design):
    # a layout at a reduced size reads the copy of the package in its work folder, which make
    # names syn_<unit>_<size>
    path = work / "ht_pkg.sv"
    if not path.is_file():
        return "full"
    prefix = f"syn_{design}_"
    if not work.name.startswith(prefix):
        raise ReportError(f"{work} holds a package copy but its name gives no size")
    values = re.findall(r"^\s*parameter int (LIST|PE|NMAX) = (\d+);", path.read_text(), re.M)
    if len(values) != 3:
        raise ReportError(f"{path} has no LIST, PE and NMAX lines")
    sizes = ", ".join(f"{name} {value}" for name, value in values)
    return f"{work.name[len(prefix):]} ({sizes})"


def check_block(work):
    # a hard block of a parent must have passed its own check, and its abstract must come from
    # its final layout
    designs = sorted(path.name for path in (work / "results/asap7").glob("*"))
    if len(designs) != 1:
        raise ReportError(f"block folder {work} holds {len(designs)} designs")
    design = designs[0]
    failures = []
    verdict_path = work / "pnr_check.txt"
    if not verdict_path.is_file():
        failures.append(f"block {design} has no check report {verdict_path}")
    elif verdict_path.read_text().split()[-1:] != ["PASS"]:
        failures.append(f"block {design} did not pass its own check")
    stage_path = work / "abstract_stage.txt"
    if not stage_path.is_file():
        raise ReportError(f"missing report {stage_path}")
    stage = stage_path.read_text().strip()
    if stage != "6_final":
        failures.append(f"abstract of block {design} written from {stage}, not 6_final")
    results = work / "results/asap7" / design / "base"
    for name in (f"{design}.lef", f"{design}_WC.lib", f"{design}_BC.lib"):
        if not (results / name).is_file():
            raise ReportError(f"missing abstract {results / name}")

    # the parent's power stripes and wires cross a block on M6 and M7
    layers = set(re.findall(r"^\s*LAYER M(\d+)\s*;", (results / f"{design}.lef").read_text(), re.M))
    above = sorted(f"M{layer}" for layer in layers if int(layer) > 5)
    if above:
        failures.append(f"abstract of block {design} occupies {', '.join(above)}")
    return failures


def check(work, design):
    logs = work / "logs/asap7" / design / "base"
    reports = work / "reports/asap7" / design / "base"

    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    drc = int(metric(route, "detailedroute__route__drc_errors", route_path))
    drc_listed = route_drc_count(reports / "5_route_drc.rpt")

    final_path = logs / "6_report.json"
    final = read_json(final_path)
    cells = int(metric(final, "finish__design__instance__count", final_path))
    stdcells = int(metric(final, "finish__design__instance__count__stdcell", final_path))
    macros = int(metric(final, "finish__design__instance__count__macros", final_path))
    area = float(metric(final, "finish__design__instance__area", final_path))
    utilization = float(metric(final, "finish__design__instance__utilization", final_path))

    finish_path = reports / "6_finish.rpt"
    if not finish_path.is_file():
        raise ReportError(f"missing report {finish_path}")
    finish = finish_path.read_text()
    flow_setup = flow_count(finish, "setup violation count", finish_path)
    flow_hold = flow_count(finish, "hold violation count", finish_path)

    fields, slack = read_corners(work / "pnr_corners.txt")
    budgets, failures = check_budgets(work / "results/asap7" / design / "base" / "6_final.sdc",
                                      BUDGET_TABLE, design)

    if fields["design"] != design:
        failures.append(f"corner report is for {fields['design']}")
    if not fields["parasitics"].startswith("extracted"):
        failures.append("no extracted parasitics for the corner timing")
    if int(fields["unrouted_nets"]) != 0:
        failures.append(f"{fields['unrouted_nets']} signal nets without a wire")
    if drc != 0:
        failures.append(f"{drc} router DRC violations")
    if drc_listed != drc:
        failures.append(f"5_route_drc.rpt lists {drc_listed} violations, the route metrics {drc}")
    if flow_setup or flow_hold:
        failures.append(f"final report counts {flow_setup} setup and {flow_hold} hold violations")
    for (check_type, corner), (value, failing) in sorted(slack.items()):
        if value < 0 or failing:
            failures.append(f"{check_type} slack {value} ps at {corner}, "
                            f"{failing} failing endpoints")

    # a parent lists the work folders of its blocks
    blocks_path = work / "blocks.txt"
    if blocks_path.is_file():
        for line in blocks_path.read_text().splitlines():
            failures += check_block(Path(line))

    figures = {
        "size": package_size(work, design),
        "fields": fields,
        "slack": slack,
        "budgets": budgets,
        "drc": drc,
        "cells": cells,
        "stdcells": stdcells,
        "macros": macros,
        "area": area,
        "utilization": utilization,
    }
    return figures, failures


def print_unit(design, figures, failures):
    fields = figures["fields"]
    print(f"{design} layout, {figures['size']} size, {fields['parasitics']} parasitics")
    print(f"{'logic cells, macros':36s} {fields['cells']}, {figures['macros']}")
    print(f"{'logic cell area (um2)':36s} {fields['cell_area']}")
    print(f"{'instances with tap and filler cells':36s} {figures['cells']} "
          f"({figures['stdcells']} standard cells)")
    print(f"{'instance area (um2)':36s} {figures['area']:.1f}")
    print(f"{'utilization (%)':36s} {100 * figures['utilization']:.1f}")
    print(f"{'signal nets, unrouted':36s} {fields['signal_nets']}, {fields['unrouted_nets']}")
    print(f"{'router DRC violations':36s} {figures['drc']}")
    for line in budget_lines(figures["budgets"]):
        print(line)
    for corner in CORNERS:
        for check_type in ("setup", "hold"):
            value, failing = figures["slack"][(check_type, corner)]
            label = f"worst {check_type} slack {corner} (ps)"
            print(f"{label:36s} {value:.1f} ({failing} failing)")
    for failure in failures:
        print(f"FAIL: {failure}")


def print_table(build):
    # one row for every work folder whose floorplan exists; missing reports fail the row
    works = sorted({path.parents[4] for path in
                    build.glob("syn_*/results/asap7/*/base/2_1_floorplan.odb")})
    heads = ["unit", "size", "cells", "area um2", "util %", "setup WC", "hold WC", "setup BC",
             "hold BC", "DRC", "result"]
    rows = []
    failed = False
    for work in works:
        designs = sorted(path.name for path in (work / "results/asap7").glob("*"))
        if len(designs) != 1:
            print(f"FAIL: {work} holds {len(designs)} designs")
            failed = True
            continue
        design = designs[0]
        try:
            figures, failures = check(work, design)
        except (ReportError, ValueError, json.JSONDecodeError) as err:
            try:
                size = package_size(work, design)
            except ReportError:
                size = "-"
            rows.append([design, size] + ["-"] * 8 + [f"FAIL: {err}"])
            failed = True
            continue
        failed = failed or bool(failures)
        slack = figures["slack"]
        rows.append([design, figures["size"], figures["fields"]["cells"],
                     figures["fields"]["cell_area"], f"{100 * figures['utilization']:.1f}"]
                    + [f"{slack[(check_type, corner)][0]:.1f}"
                       for corner in CORNERS for check_type in ("setup", "hold")]
                    + [str(figures["drc"]), "FAIL" if failures else "PASS"])
    widths = [max(len(str(row[i])) for row in rows + [heads]) for i in range(len(heads))]
    for row in [heads] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    return 1 if failed or not rows else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path)
    parser.add_argument("--design")
    parser.add_argument("--table", type=Path, help="build folder, one row for each unit laid out")
    parser.add_argument("--budget-only", type=Path, metavar="SDC",
                        help="check only the port delays of one SDC written by the flow")
    parser.add_argument("--budgets", type=Path, default=BUDGET_TABLE,
                        help="budget table for --budget-only")
    args = parser.parse_args()

    if args.table is not None:
        return print_table(args.table)
    if args.budget_only is not None:
        try:
            budgets, failures = check_budgets(args.budget_only, args.budgets)
        except (ReportError, ValueError) as err:
            print(f"FAIL: {err}")
            return 1
        print(f"{budgets['design']} port delays at a period of {budgets['period']:.1f} ps")
        for line in budget_lines(budgets):
            print(line)
        for failure in failures:
            print(f"FAIL: {failure}")
        print("FAIL" if failures else "PASS")
        return 1 if failures else 0
    if args.work is None or args.design is None:
        parser.error("--work and --design, or --table")

    try:
        figures, failures = check(args.work, args.design)
    except (ReportError, ValueError, json.JSONDecodeError) as err:
        print(f"FAIL: {err}")
        return 1
    print_unit(args.design, figures, failures)
    if failures:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
