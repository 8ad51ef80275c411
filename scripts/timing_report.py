#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

UNITS = [
    "kok_sequencer",
    "kok_rename",
    "kok_rob",
    "kok_issue",
    "kok_lane",
    "kok_xlu",
    "kok_vlsu",
    "kok_lbuf",
]


# An output that a flop drives directly, or through one short level of
# logic, arrives within this time of the clock edge at the slow corner.
LATE_OUTPUT_PS = 150.0


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


# CELL COUNTS
def parse_stat(text):
    sections = re.split(r"^=== (.+) ===$", text, flags=re.M)
    modules = {}
    hierarchy = None
    for name, body in zip(sections[1::2], sections[2::2]):
        if name == "design hierarchy":
            hierarchy = body
            continue
        cells = re.search(r"^\s+(\d+)\s+([\d.Ee+-]+)\s+cells$", body, re.M)
        submodules = re.findall(r"^\s+(\d+)\s+\S+\s+  (\S+)$", body, re.M)
        modules[name] = {
            "cells": int(cells.group(1)) if cells else None,
            "area": float(cells.group(2)) if cells else None,
            "submodules": {module: int(count) for count, module in submodules},
        }
    # A flat netlist has one module and no hierarchy section.
    if hierarchy is None and len(modules) == 1:
        only = next(iter(modules.values()))
        if only["cells"] is None:
            raise ReportError("cell report has no cell total")
        return modules, only["cells"], only["area"]
    if hierarchy is None:
        raise ReportError("cell report has no design hierarchy section")
    total = re.search(r"^\s+(\d+)\s+([\d.Ee+-]+)\s+cells$", hierarchy, re.M)
    if not total:
        raise ReportError("design hierarchy section has no cell total")
    return modules, int(total.group(1)), float(total.group(2))


def unit_of(module):
    return module.split("$")[0]


def cell_table(modules, total, total_area, top):
    if top not in modules:
        raise ReportError(f"cell report has no section for {top}")
    # A unit synthesized alone is reported as one row.
    if top != "kok_vpu":
        return [(top, 1, total, total_area), ("total", "", total, total_area)]
    rows = []
    counted = 0
    for unit in UNITS:
        members = [name for name in modules if unit_of(name) == unit]
        if not members:
            raise ReportError(f"cell report has no module for {unit}")
        instances = 0
        cells = 0
        area = 0.0
        for name in members:
            if modules[name]["cells"] is None:
                raise ReportError(f"cell report has no cell count for {name}")
            count = modules[top]["submodules"].get(name, 0)
            if count == 0:
                raise ReportError(f"{name} is not instantiated in {top}")
            instances += count
            cells += count * modules[name]["cells"]
            area += count * modules[name]["area"]
        counted += cells
        rows.append((unit, instances, cells, area))
    glue = modules[top]["cells"] or 0
    glue_area = modules[top]["area"] or 0.0
    counted += glue
    if counted != total:
        raise ReportError(f"unit cells sum to {counted}, the design total is {total}")
    rows.append(("top level", 1, glue, glue_area))
    rows.append(("total", "", total, total_area))
    return rows


# SETUP PATHS
def parse_unit_report(text, group):
    preamble = text.split("Startpoint: ", 1)[0]
    header = dict(re.findall(r"^([a-z_]+) (\S+)$", preamble, re.M))
    for key in ("unit", "instances", "endpoints", "violating_endpoints", "negative_slack"):
        if key not in header:
            raise ReportError(f"timing report of {group} has no {key} line")
    paths = []
    for block in re.split(r"^Startpoint: ", text, flags=re.M)[1:]:
        start = block.split()[0]
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", block, re.M)
        if not end or not slack:
            raise ReportError(f"timing report of {group} has a path without endpoint or slack")
        paths.append((float(slack.group(1)), start, end.group(1)))
    if int(header["endpoints"]) > 0 and not paths:
        raise ReportError(f"timing report of {group} has endpoints but no paths")
    return header, paths


def parse_summary(text):
    summary = {}
    for line in text.splitlines():
        key, _, value = line.partition(" ")
        summary[key] = value
    for key in ("clock_period", "worst_slack", "total_negative_slack", "registers",
                "worst_slack_from_registers"):
        if key not in summary:
            raise ReportError(f"timing summary has no {key} line")
    return summary


# UNIT OUTPUTS
def parse_boundary(text):
    outputs = []
    for line in text.splitlines():
        fields = line.split()
        if len(fields) != 4 or fields[1] not in ("register", "port"):
            raise ReportError(f"boundary report line not understood: {line}")
        outputs.append((fields[0], fields[1], float(fields[2]), fields[3]))
    if not outputs:
        raise ReportError("boundary report lists no output")
    return outputs


def main():
    parser = argparse.ArgumentParser(
        description="Cell counts and worst setup paths per unit from make synth reports"
    )
    parser.add_argument("--stat", required=True, type=pathlib.Path)
    parser.add_argument("--timing", required=True, type=pathlib.Path)
    parser.add_argument("--top", default="kok_vpu")
    arguments = parser.parse_args()

    try:
        modules, total, total_area = parse_stat(read(arguments.stat))
        cells = cell_table(modules, total, total_area, arguments.top)
        summary = parse_summary(read(arguments.timing / "summary.rpt"))
        setup_warnings = [line for line in read(arguments.timing / "check_setup.rpt").splitlines()
                          if line.strip()]
        groups = {}
        for group in (UNITS if arguments.top == "kok_vpu" else []) + ["top"]:
            groups[group] = parse_unit_report(read(arguments.timing / f"unit_{group}.rpt"), group)
        outputs = []
        if arguments.top != "kok_vpu":
            outputs = parse_boundary(read(arguments.timing / "boundary.rpt"))
    except ReportError as error:
        print(f"timing_report: {error}", file=sys.stderr)
        return 1

    # The cell report gives areas to three significant digits.
    print("Cells")
    print(f"  {'unit':<14} {'instances':>9} {'cells':>9} {'area um2':>10}")
    for unit, instances, count, area in cells:
        print(f"  {unit:<14} {instances!s:>9} {count:>9} {float(f'{area:.3g}'):>10.0f}")

    print()
    print(f"Setup at the slow corner, clock period {float(summary['clock_period']):.0f} ps")
    print(f"  registers {summary['registers']}")
    print(f"  worst slack {summary['worst_slack']} ps")
    print(f"  total negative slack {summary['total_negative_slack']} ps")
    print(f"  worst slack of paths from registers {summary['worst_slack_from_registers']} ps")
    print(f"  {'unit':<14} {'endpoints':>9} {'failing':>8} {'tns ps':>10} {'worst ps':>9}")
    for group, (header, paths) in groups.items():
        worst = f"{paths[0][0]:.1f}" if paths else "-"
        print(
            f"  {group:<14} {header['endpoints']:>9} {header['violating_endpoints']:>8} "
            f"{float(header['negative_slack']):>10.1f} {worst:>9}"
        )

    print()
    print("Worst setup paths per unit")
    for group, (_, paths) in groups.items():
        print(f"  {group}")
        for slack, start, end in paths:
            print(f"    {slack:>8.1f}  {start} -> {end}")

    if outputs:
        late = [output for output in outputs if output[1] == "port" or output[2] > LATE_OUTPUT_PS]
        print()
        print(f"Outputs driven through logic, over {LATE_OUTPUT_PS:.0f} ps after the clock edge "
              "or straight from an input port (delay after the port)")
        if not late:
            print("  none")
        for signal, kind, delay, start in sorted(late, key=lambda output: -output[2]):
            print(f"  {signal:<32} {kind:<8} {delay:>7.1f}  {start}")

    print()
    if setup_warnings:
        print(f"Constraint warnings from check_setup ({len(setup_warnings)} lines)")
        for line in setup_warnings[:20]:
            print(f"  {line}")
    else:
        print("No constraint warnings from check_setup")

    failing = [(slack, group, start, end) for group, (_, paths) in groups.items()
               for slack, start, end in paths if slack < 0]
    print()
    if failing:
        print("FAILING SETUP PATHS")
        for slack, group, start, end in sorted(failing):
            print(f"  {slack:>8.1f}  {group:<14} {start} -> {end}")
    else:
        print("No failing setup paths")
    return 0


if __name__ == "__main__":
    sys.exit(main())
