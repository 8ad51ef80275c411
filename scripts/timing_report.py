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
BLOCK = "kok_vpu"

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
# Every stat file holds one flattened module. Its section gives the cell
# total, one line per cell type (a unit black box of the top level has no
# area) and the chip area.
def parse_stat(path):
    text = read(path)
    sections = re.split(r"^=== (.+) ===$", text, flags=re.M)
    bodies = dict(zip(sections[1::2], sections[2::2]))
    bodies.pop("design hierarchy", None)
    if len(bodies) != 1:
        raise ReportError(f"{path} holds {len(bodies)} modules, not one")
    name, body = next(iter(bodies.items()))
    total = re.search(r"^\s+(\d+)\s+\S+\s+cells$", body, re.M)
    area = re.search(r"^\s+Chip area for module '\\?(\S+)': ([\d.]+)$", body, re.M)
    if not total or not area or area.group(1) != name:
        raise ReportError(f"{path} has no cell total or chip area for {name}")
    types = {}
    for count, cell_type in re.findall(r"^\s+(\d+)\s+\S+\s+(\S+)$", body, re.M):
        types[cell_type] = int(count)
    return name, int(total.group(1)), float(area.group(2)), types


def cell_table(stats, top):
    if top not in stats:
        raise ReportError(f"no cell report for {top}")
    if top != BLOCK:
        _, cells, area, _ = stats[top]
        return [(top, 1, cells, area)]
    _, top_cells, top_area, types = stats[BLOCK]
    rows = []
    boxes = 0
    for unit in UNITS:
        instances = types.get(unit, 0)
        if instances == 0:
            raise ReportError(f"{unit} is not instantiated in the top netlist")
        boxes += instances
        if unit not in stats:
            rows.append((unit, instances, None, None))
            continue
        _, cells, area, _ = stats[unit]
        rows.append((unit, instances, instances * cells, instances * area))
    rows.append(("top level", 1, top_cells - boxes, top_area))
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


SUMMARY_KEYS = (
    "clock_period",
    "worst_slack",
    "total_negative_slack",
    "registers",
    "worst_slack_from_registers",
    "worst_slack_fast",
    "worst_hold_slack_slow",
    "total_negative_hold_slack_slow",
    "worst_hold_slack_fast",
    "total_negative_hold_slack_fast",
)


def parse_summary(text):
    summary = {"missing_netlist": []}
    for line in text.splitlines():
        key, _, value = line.partition(" ")
        if key == "missing_netlist":
            summary[key].append(value)
        else:
            summary[key] = value
    for key in SUMMARY_KEYS:
        if key not in summary:
            raise ReportError(f"timing summary has no {key} line")
    for key, value in summary.items():
        if key == "missing_netlist":
            continue
        if key not in SUMMARY_KEYS or not re.fullmatch(r"-?[\d.]+", value):
            raise ReportError(f"timing summary line not understood: {key} {value}")
    return summary


# FAILING PATHS
# Bits of one bus, and the flops that yosys names after them, are folded
# into one named path with a count of endpoints.
def bus_name(pin):
    name = re.sub(r"\\", "", pin)
    name = re.sub(r"\$_[A-Z0-9_]+_", "", name)
    name = re.sub(r"\[\d+\]", "[*]", name)
    return re.sub(r"\$\d+", "", name)


def parse_failing(text):
    paths = {}
    for line in text.splitlines():
        fields = line.split()
        if len(fields) != 3 or not re.fullmatch(r"-?[\d.]+", fields[0]):
            raise ReportError(f"failing path line not understood: {line}")
        slack = float(fields[0])
        key = (bus_name(fields[1]), bus_name(fields[2]))
        worst, count = paths.get(key, (slack, 0))
        paths[key] = (min(worst, slack), count + 1)
    return sorted((worst, count, start, end) for (start, end), (worst, count) in paths.items())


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
        description="Cells and setup paths per unit from the make synth reports"
    )
    parser.add_argument("--stat", action="append", default=[], type=pathlib.Path)
    parser.add_argument("--timing", required=True, type=pathlib.Path)
    parser.add_argument("--top", default=BLOCK)
    arguments = parser.parse_args()

    problems = []
    try:
        stats = {}
        for path in arguments.stat:
            if not path.is_file():
                problems.append(f"no cell report {path}")
                continue
            stat = parse_stat(path)
            stats[stat[0]] = stat
        cells = cell_table(stats, arguments.top)
        summary = parse_summary(read(arguments.timing / "summary.rpt"))
        problems += [f"no netlist {path}, linked as a black box"
                     for path in summary["missing_netlist"]]
        setup_warnings = [line for line in read(arguments.timing / "check_setup.rpt").splitlines()
                          if line.strip()]
        failing = parse_failing(read(arguments.timing / "failing.rpt"))
        failing_hold = parse_failing(read(arguments.timing / "failing_hold.rpt"))
        groups = {}
        for group in (UNITS if arguments.top == BLOCK else []) + ["top"]:
            groups[group] = parse_unit_report(read(arguments.timing / f"unit_{group}.rpt"), group)
            if not groups[group][1]:
                problems.append(f"no timed endpoint in {group}")
        outputs = []
        if arguments.top != BLOCK:
            outputs = parse_boundary(read(arguments.timing / "boundary.rpt"))
    except ReportError as error:
        print(f"timing_report: {error}", file=sys.stderr)
        return 1

    print("Cells")
    print(f"  {'unit':<14} {'instances':>9} {'cells':>9} {'area um2':>10}")
    total_cells = 0
    total_area = 0.0
    for unit, instances, count, area in cells:
        if count is None:
            print(f"  {unit:<14} {instances:>9} {'missing':>9} {'missing':>10}")
            continue
        total_cells += count
        total_area += area
        print(f"  {unit:<14} {instances:>9} {count:>9} {area:>10.0f}")
    if len(cells) > 1:
        print(f"  {'total':<14} {'':>9} {total_cells:>9} {total_area:>10.0f}")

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
    print("Hold before placement, ideal clock")
    print(f"  {'corner':<14} {'worst ps':>9} {'tns ps':>10}")
    for corner in ("slow", "fast"):
        print(f"  {corner:<14} {summary['worst_hold_slack_' + corner]:>9} "
              f"{float(summary['total_negative_hold_slack_' + corner]):>10.1f}")
    print(f"  setup worst slack at the fast corner {summary['worst_slack_fast']} ps")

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

    print()
    if failing:
        print("FAILING SETUP PATHS (worst slack in ps, endpoints, start -> end)")
        for worst, count, start, end in failing:
            print(f"  {worst:>8.1f} {count:>5}  {start} -> {end}")
    else:
        print("No failing setup paths")

    print()
    if failing_hold:
        print("FAILING HOLD PATHS, either corner (worst slack in ps, endpoints, start -> end)")
        for worst, count, start, end in failing_hold:
            print(f"  {worst:>8.1f} {count:>5}  {start} -> {end}")
    else:
        print("No failing hold paths")

    if problems:
        print()
        print("INCOMPLETE")
        for problem in problems:
            print(f"  {problem}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
