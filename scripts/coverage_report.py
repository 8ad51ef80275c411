#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from collections import defaultdict

TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    """Coverage points of a Verilator data file, summed over instances."""
    points = defaultdict(int)
    with open(path, errors="replace") as stream:
        for line in stream:
            found = POINT.match(line.rstrip("\n"))
            if not found:
                continue
            fields = {}
            for item in found.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            key = (fields.get("f", ""), fields.get("l", ""), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""))
            points[key] += int(found.group(2))
    return points


def read_list(path):
    entries = []
    with open(path) as stream:
        for line in stream:
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                entries.append((name, reason.strip()))
    return entries


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Summarize merged Verilator coverage of the RTL.")
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--known-missed", help="cover points known to be missed, each with its reason")
    args = parser.parse_args()

    points = read_points(args.data)
    exclusions = read_list(args.exclusions)
    problems = []
    for pattern, reason in exclusions:
        if not reason:
            problems.append(f"exclusion {pattern} has no reason")

    # LINES AND BRANCHES PER UNIT
    totals = defaultdict(lambda: [0, 0, 0, 0])  # line hit, line total, branch hit, branch total
    excluded = set()
    for (name, _, _, kind, _), count in points.items():
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        if any(fnmatch.fnmatch(name, pattern) for pattern, _ in exclusions):
            excluded.add(name)
            continue
        unit = name.split("/")[1]
        offset = 0 if kind == "line" else 2
        for key in (unit, "all"):
            totals[key][offset] += count > 0
            totals[key][offset + 1] += 1
    if totals["all"][1] == 0:
        problems.append("no line point of the RTL was found")

    print(f"{'unit':10} {'lines':>16} {'branches':>16}")
    for unit in sorted(key for key in totals if key != "all") + ["all"]:
        line_hit, line_total, branch_hit, branch_total = totals[unit]
        print(f"{unit:10} {line_hit:5}/{line_total:5} {percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:5}/{branch_total:5} {percent(branch_hit, branch_total):5.1f}%")
    line_hit, line_total, branch_hit, branch_total = totals["all"]
    for label, hit, total in (("lines", line_hit, line_total), ("branches", branch_hit, branch_total)):
        if percent(hit, total) < TARGET:
            problems.append(f"{label} {percent(hit, total):.1f}% of the RTL, below {TARGET:.0f}%")
    print(f"excluded files: {len(excluded)}")

    # COVER POINTS
    listed = read_list(args.cover_points)
    known = dict(read_list(args.known_missed)) if args.known_missed else {}
    for name, reason in known.items():
        if not reason:
            problems.append(f"known missed cover point {name} has no reason")
        if name not in {listed_name for listed_name, _ in listed}:
            problems.append(f"known missed cover point {name} is not in the list")
    known_lines = []
    hits = defaultdict(int)
    for (name, _, _, kind, comment), count in points.items():
        if kind == "user":
            hits[comment.split(".")[-1]] += count
    print(f"{'cover point':32} {'hits':>8}")
    for name, _ in listed:
        if name not in hits:
            problems.append(f"cover point {name} is not in the coverage data")
            print(f"{name:32} {'missing':>8}")
            continue
        note = ", listed as known missed" if name in known and hits[name] > 0 else ""
        print(f"{name:32} {hits[name]:8}{note}")
        if hits[name] == 0 and name in known:
            known_lines.append(f"KNOWN  cover point {name} was never hit: {known[name]}")
        elif hits[name] == 0:
            problems.append(f"cover point {name} was never hit")
    for name in sorted(set(hits) - {name for name, _ in listed}):
        problems.append(f"cover point {name} is not in the list")

    for line in known_lines:
        print(line)
    for problem in problems:
        print(f"FAIL   {problem}")
    print(f"coverage: {'FAIL' if problems else 'PASS'}, lines {percent(line_hit, line_total):.1f}%, "
          f"branches {percent(branch_hit, branch_total):.1f}%, target {TARGET:.0f}%")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
