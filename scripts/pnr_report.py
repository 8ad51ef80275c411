#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(
    r"corner (\w+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$")
COUNT_LINE = re.compile(r"(unrouted_nets|cells) (\d+)$")
AREA_LINE = re.compile(r"area (\S+)$")
WALL_LINE = re.compile(r"\s*Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)$")
MEMORY_LINE = re.compile(r"\s*Maximum resident set size \(kbytes\): (\d+)$")
STATUS_LINE = re.compile(r"\s*Exit status: (\d+)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


# CORNER REPORT
def read_corners(path):
    figures = {"corners": {}}
    for line in read_text(path):
        if match := CORNER_LINE.match(line):
            figures["corners"][match[1]] = [float(value) for value in match.groups()[1:]]
        elif match := COUNT_LINE.match(line):
            figures[match[1]] = int(match[2])
        elif match := AREA_LINE.match(line):
            figures["area"] = float(match[1])
        else:
            raise ReportError(f"{path}: unparsed line '{line}'")
    for corner in CORNERS:
        if corner not in figures["corners"]:
            raise ReportError(f"{path}: no {corner} corner")
    for key in ("unrouted_nets", "cells", "area"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} line")
    return figures


# ROUTER METRICS
def read_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    metrics = json.loads(path.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError(f"{path}: no detailed route DRC count")
    return int(metrics["detailedroute__route__drc_errors"])


# RUN TIME AND MEMORY
def read_time(path):
    found = {}
    for line in read_text(path):
        for key, pattern in (("wall", WALL_LINE), ("memory", MEMORY_LINE), ("status", STATUS_LINE)):
            if match := pattern.match(line):
                found[key] = match[1]
    for key in ("wall", "memory", "status"):
        if key not in found:
            raise ReportError(f"{path}: no {key} line")
    if found["status"] != "0":
        raise ReportError(f"{path}: flow exited with status {found['status']}")
    seconds = 0.0
    for field in found["wall"].split(":"):
        seconds = seconds * 60 + float(field)
    return seconds, int(found["memory"]) / 2**20


def report(part_dir):
    part = part_dir.name
    reports = part_dir / "reports" / "asap7" / part / "base"
    logs = part_dir / "logs" / "asap7" / part / "base"
    figures = read_corners(reports / "6_corners.rpt")
    drc = read_drc(logs / "5_2_route.json")
    seconds, memory = read_time(part_dir / "time.txt")

    failures = []
    for corner, (setup_ws, _, hold_ws, _) in figures["corners"].items():
        if setup_ws < 0:
            failures.append(f"setup {corner}")
        if hold_ws < 0:
            failures.append(f"hold {corner}")
    if drc:
        failures.append("DRC")
    if figures["unrouted_nets"]:
        failures.append("unrouted")

    slacks = " ".join(
        f"{corner} setup {values[0]:.1f}/{values[1]:.1f} hold {values[2]:.1f}/{values[3]:.1f}"
        for corner, values in sorted(figures["corners"].items(), reverse=True))
    verdict = "FAIL " + ",".join(failures) if failures else "PASS"
    print(f"{part}: {verdict} | cells {figures['cells']} area {figures['area']:.1f} um2 | "
          f"{slacks} ps (worst/total) | drc {drc} unrouted {figures['unrouted_nets']} | "
          f"{seconds / 60:.1f} min {memory:.1f} GB")
    return not failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("parts", nargs="+", type=Path, help="layout folder of each part")
    arguments = parser.parse_args()
    passed = True
    for part_dir in arguments.parts:
        try:
            passed &= report(part_dir)
        except (ReportError, ValueError) as error:
            print(f"{part_dir.name}: FAIL {error}")
            passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
